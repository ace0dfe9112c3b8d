# Noise scale divider low-half load enable (M22)

# Run with gold/ linked to the original tree and gate/ to the mutated copy.
# The parameters are those of the scale divider in chd_llr_noise, the one
# instance whose 32-bit divisor is subtracted in two halves.
[gold]
read_slang gold/rtl/chd_llr_divider.sv --top chd_llr_divider -G NumeratorWidth=20 -G DenominatorWidth=32 -G QuotientWidth=20

[gate]
read_slang gate/rtl/chd_llr_divider.sv --top chd_llr_divider -G NumeratorWidth=20 -G DenominatorWidth=32 -G QuotientWidth=20

[script]
hierarchy -top chd_llr_divider
proc

# Match neither the low half nor the nets computed from it, because the two
# copies load it in different cycles and agree only where it is used
[match chd_llr_divider]
gold-nomatch *low_difference_q
gold-nomatch *low_borrow_q
gold-nomatch *high_trial
gold-nomatch difference
gold-nomatch borrow
gold-nomatch take
gate-nomatch *low_difference_q
gate-nomatch *low_borrow_q
gate-nomatch *high_trial
gate-nomatch difference
gate-nomatch borrow
gate-nomatch take

# Prove the whole divider in one partition, so that induction sees its state
[collect chd_llr_divider]
group *

[strategy induction]
use sby
engine smtbmc yices
depth 4
