# Carrier recovery output CORDIC side input (M18)

# Run with gold/ linked to the original tree and gate/ to the mutated copy
[gold]
read_slang --keep-hierarchy gold/rtl/chd_pkg.sv gold/rtl/chd_cordic.sv gold/rtl/chd_cpr_delay.sv gold/rtl/chd_cpr_window.sv gold/rtl/chd_cpr_unwrap.sv gold/rtl/chd_cpr_bps_pkg.sv gold/rtl/chd_cpr_argmax.sv gold/rtl/chd_cpr_bps_score.sv gold/rtl/chd_cpr_bps.sv gold/rtl/chd_cpr_pol.sv --top chd_cpr_pol -G SymbolsPerBeat=16

[gate]
read_slang --keep-hierarchy gate/rtl/chd_pkg.sv gate/rtl/chd_cordic.sv gate/rtl/chd_cpr_delay.sv gate/rtl/chd_cpr_window.sv gate/rtl/chd_cpr_unwrap.sv gate/rtl/chd_cpr_bps_pkg.sv gate/rtl/chd_cpr_argmax.sv gate/rtl/chd_cpr_bps_score.sv gate/rtl/chd_cpr_bps.sv gate/rtl/chd_cpr_pol.sv --top chd_cpr_pol -G SymbolsPerBeat=16

# Box the same blocks on both sides, all but the output CORDICs
[script]
blackbox chd_cpr_bps* chd_cpr_argmax* chd_cpr_window* chd_cpr_unwrap* chd_cpr_delay*
blackbox chd_cordic$chd_cpr_pol.g_phasor* chd_cordic$chd_cpr_pol.g_angle*
hierarchy -top chd_cpr_pol -purge_lib
proc
flatten

# Remove the logic that reaches no output. Tie the bits of a partly used
# register that are left undriven to zero on both sides, so that no
# unknown value is compared.
opt_clean
setundef -undriven -zero

# Start both copies from the same all-zero state, so that induction can
# compare plain values; unknown start values make induction too slow here
setundef -zero -init

# Compare the outputs, not the side inputs themselves
[match chd_cpr_pol]
gold-nomatch *in_side
gate-nomatch *in_side

# Prove one output CORDIC at a time and the rest together
[collect chd_cpr_pol]
group /g_cartesian\[0\]\..*/
group /g_cartesian\[1\]\..*/
group /g_cartesian\[2\]\..*/
group /g_cartesian\[3\]\..*/
group /g_cartesian\[4\]\..*/
group /g_cartesian\[5\]\..*/
group /g_cartesian\[6\]\..*/
group /g_cartesian\[7\]\..*/
group /g_cartesian\[8\]\..*/
group /g_cartesian\[9\]\..*/
group /g_cartesian\[10\]\..*/
group /g_cartesian\[11\]\..*/
group /g_cartesian\[12\]\..*/
group /g_cartesian\[13\]\..*/
group /g_cartesian\[14\]\..*/
group /g_cartesian\[15\]\..*/
group /(?!g_cartesian\[).*/

[strategy induction]
use sby
engine smtbmc yices
depth 2
xprop off
