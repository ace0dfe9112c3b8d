# Error power mean width in chd_mimo (M30)

# Run with gold/ linked to the original tree and gate/ to the mutated copy.
# chd_mimo_sizes holds the equalizer at P = 16 and P = 32. Reading it at
# P = 128 takes 5 GB and three and a half minutes per side, too much for CI.
[gold]
read_slang -F gold/dv/macros/macros.f -F gold/rtl/chd_common.f -F gold/rtl/chd_mimo.f gold/dv/mutants/equiv/chd_mimo_sizes.sv --top chd_mimo_sizes --blackboxed-module chd_cfg_commit --blackboxed-module chd_mimo_filter_slice --blackboxed-module chd_mimo_filter_group --blackboxed-module chd_mimo_error_slice --blackboxed-module chd_mimo_gradient_slice --blackboxed-module chd_mimo_csa_tree --blackboxed-module chd_mimo_tap --blackboxed-module chd_mimo_filter_taps --blackboxed-module chd_mimo_filter_update --blackboxed-module chd_mimo_centroid --blackboxed-module chd_mimo_singularity --blackboxed-module chd_mimo_rows --blackboxed-module chd_delay_line

[gate]
read_slang -F gate/dv/macros/macros.f -F gate/rtl/chd_common.f -F gate/rtl/chd_mimo.f gate/dv/mutants/equiv/chd_mimo_sizes.sv --top chd_mimo_sizes --blackboxed-module chd_cfg_commit --blackboxed-module chd_mimo_filter_slice --blackboxed-module chd_mimo_filter_group --blackboxed-module chd_mimo_error_slice --blackboxed-module chd_mimo_gradient_slice --blackboxed-module chd_mimo_csa_tree --blackboxed-module chd_mimo_tap --blackboxed-module chd_mimo_filter_taps --blackboxed-module chd_mimo_filter_update --blackboxed-module chd_mimo_centroid --blackboxed-module chd_mimo_singularity --blackboxed-module chd_mimo_rows --blackboxed-module chd_delay_line

[script]
hierarchy -top chd_mimo_sizes
proc

# Stop unless the mean reaches the status alone
select -set mutated w:*power_mean*
select -set boxes t:chd_*
select -set boxed_out @boxes %co @boxes %d
select -assert-count 4 @mutated
select -assert-none @mutated %co* @boxes %i
select -assert-none @mutated %co* @boxed_out %i
select -assert-none @mutated %co* o:* %i o:*_status %d

# Free the submodule outputs

# Leave the symbol outputs out of the comparison, because they come straight
# from the filter slices and are free inputs as well.
delete -port w:*_symbol
expose -input @boxed_out
delete @boxes
delete =A:blackbox

# Remove the logic that fed the submodules only
setattr -unset keep w:*
opt_clean -purge
opt_mem
opt_clean -purge
memory
opt_clean -purge

# Drop the inputs that nothing reads any more
select -set read i:* t:* %ci1 %i
delete -port i:* @read %d
opt_clean -purge

# Prove each size in one partition, so that induction sees its error power state
[collect chd_mimo_sizes]
group *small*
group *large*

[strategy induction]
use sby
engine smtbmc yices
depth 2
