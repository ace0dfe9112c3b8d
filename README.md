# Changhua-DSP

Changhua-DSP is a dual-polarization coherent receiver DSP for 400G-class
pluggable optics. It takes four ADC lanes (XI, XQ, YI, YQ) at two samples per
symbol and delivers soft-decision LLRs for DP-QPSK and DP-16QAM to an external
FEC decoder. The block runs on one clock (575 MHz in the product) and is sized
by one parameter, `SymbolsPerBeat` (P), which is 128 in the product, 16 for
layout and 16 or 32 in most simulations.

```
            +--------+   +-----------------------+   +-------+   +---------+
 ADC lanes  |        |   |        chd_cdc        |   |       |   |         |
 ---------->| chd_fe |-->| FFT, H(k), IFFT (x4   |-->|chd_tr |-->|chd_mimo |--+
 4 x 2P x 8 |        |   | chd_fft), band edge   |   |       |   |  2x2    |  |
            +--------+   +-----------------------+   +-------+   +---------+  |
                              ^   tau, slip   |          |                    |
                              +---------------+----------+                    |
   +------------------------------------------------------------------------+
   |
   |  +---------+   +---------+   +-----------+   +---------+   LLR port
   +->| chd_foe |-->| chd_cpr |-->| chd_fsync |-->| chd_llr |------------->
      |  NCO    |<--|  phase  |   |  frame    |   | demapper|   P x 2 x 4 x 6
      +---------+   +---------+   +-----------+   +---------+

   chd_ctl: AXI4-Lite slave, registers, shadow commits, sequencer, interrupt
   chd_mon: SNR, histograms, snapshot capture through the AXI4 master
```

## Features

- Per-lane DC removal, gain and 8-tap I/Q skew filter, Gram-Schmidt
  orthogonalization, clip counters and input power for loss of signal.
- Overlap-save dispersion compensation with four fully parallel radix-2²
  FFTs, a quadratic-phase response generated in hardware from the ps/nm
  setting, the timing term, a root-raised-cosine matched filter and optional
  band centring on the carrier.
- Frequency-domain Godard timing recovery on det M with rate preload,
  whole-sample slips and a gearbox.
- 2x2 butterfly equalizer with 15 T/2-spaced taps, CMA and RDE updates once
  per beat, and singularity re-seeding about the X taps' centroid.
- Feed-forward coarse and loop fine frequency offset correction with a
  P-phase NCO in polar form, Viterbi-Viterbi (QPSK) and two-stage blind phase
  search (16QAM) carrier recovery with log-depth unwrapping.
- Training-word frame search at all P alignments, swap and quadrant
  resolution, feed-forward pilot cycle-slip correction over an eight-pilot
  window, optional differential decoding.
- Max-log Gray demapper with pilot noise estimation and a sign-exact LLR rule.
- AXI4-Lite register file with shadow commits at superframe boundaries,
  acquisition sequencer, interrupt, constellation histograms, pilot SNR and
  snapshot capture through a write-only AXI4 master.

The documents in `doc/` are the specification: `doc/interface.rst` (ports,
registers, resets), `doc/framing.rst` (superframe, sequences, mapping) and one
page per unit. `doc/verification.rst` is the test plan,
`doc/design_review.rst` lists the faults found in the plan with the tests that
cover them, and `doc/formal.rst` and `doc/coverage.rst` describe the proofs
and the coverage flow. The register header for software is `sw/chd_regs.h`,
generated from `doc/interface.rst` by `sw/gen_regs_header.py`.

## Build and test

The test command, which CI runs, is

```
make lint elab test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` on the whole top at P = 16 and on each unit at P = 128, slang on the top at P = 16 and 128, and the register header check |
| `make elab` | Synthesis elaboration of the whole design at P = 16 and P = 128, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Every test in `dv/tests.list` in the simulator, several at a time (`make test TESTS="mon fft_p16"` runs some) |
| `make mutants-ci` | The deliberate test bugs (`dv/mutants/mutants.tsv`) of the units listed in `dv/mutants/ci_units.txt`, each applied to a copy of the tree |
| `make mutants` | All of them |
| `make formal` | The formal proofs of `dv/formal/` and their simulation twins |
| `make coverage` | Line and branch coverage of every test in Verilator |
| `make synth` | Synthesis and timing of each unit at the slow corner (`SYNTH_SIZES=16` by default) |
| `make pnr` | Layout unit by unit at P = 16, with an equivalence proof of each routed netlist (`syn/README.rst`) |
| `make perf` | The P = 128 performance runs (`dv/perf/`) |

CI (`.ci/run`) runs `make mutants-ci`, `make formal` and then
`make lint elab test`. The other targets run outside CI. Layout runs unit by
unit at P = 16 (`SymbolsPerBeat = 16`) from the one config `syn/config.mk` and
the one SDC `syn/chd.sdc`, because every unit is past 40,000 cells even at that
size.

Everything that names the simulator, synthesis, layout or equivalence tools
is in `tools/`, whose `README.rst` gives their versions and which tool runs
each step.

## Measured results

Only figures that a make target produced are listed, each with its target.
Simulation figures are at P = 16 unless stated.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Tests | 141 pass, 3 fail as listed known issues (144 in `dv/tests.list`) | all pass | `make test` |
| DP-QPSK, 10 dB, 100 ps/nm, 1 GHz offset, 500 kHz linewidth, full rate | BER 1.17×10⁻³ against a reference bound of 1.46×10⁻³, frame lock after 3,182 ADC beats | within 0.3 dB of the reference model (the test's bound) | `make test`, `top_qpsk_fixed_cd` |
| The same at 87 % beat duty | BER 1.16×10⁻³, bound 1.53×10⁻³ | as above | `make test`, `top_qpsk_duty87` |
| DP-16QAM, 20 dB, same channel | BER 1.41×10⁻⁴, bound 6.19×10⁻⁴ | as above | `make test`, `top_16qam_fixed_cd` |
| Latency from an ADC beat to the LLR beat holding its symbols | 180 cycles at full rate, 186 to 188 at 87 % duty | at most 200 cycles plus the look-ahead beats (at P = 128) | `make test`, `top_qpsk_fixed_cd`, `top_qpsk_ppm_plus`, `top_qpsk_ppm_minus` |
| Clock offset ±100 ppm at 87 % duty | no bit error, 16 and 15 timing slips, no lost or repeated symbol | no lost or repeated symbol | `make test`, `top_qpsk_ppm_plus`, `top_qpsk_ppm_minus` |
| Forced cycle slips (four phase jumps, one in a training word) | 8, 0, 32 and 15 corrupted symbols, all 10 quarter turns counted | at most 128 per slip, every slip counted | `make test`, `top_qpsk_cycle_slip` |
| Capture under 60 % AXI4 backpressure | every capture complete, LLR output identical to a run without capture | complete, LLR output bit-identical | `make test`, `top_capture_backpressure` |
| Formal proofs | 9 proof tasks pass (8 unbounded, 1 bounded at depth 64), and their 8 simulation twins | every proof passes | `make formal` |
| Deliberate test bugs | 24 of 30 killed, 2 waived as equivalent, 4 survivors listed as known issues | every one killed, at most two waived | `make mutants-ci` |
| Synthesis at P = 16, slow corner, 1,739 ps | met by 1 to 46 ps for chd_fe, chd_cdc, chd_tr, chd_foe, chd_cpr, chd_fsync, chd_llr, chd_mon and chd_ctl; chd_mimo misses by 69 ps | no negative slack | `make synth` (each unit's last run of its synthesis step in this release) |
| Layout at P = 16 | chd_ctl, chd_llr and chd_foe routed, no DRC, met at both corners, equivalent; other units as in the known issues | every unit clean | `make pnr` (`syn/README.rst`) |
| CI run, clean clone, empty HOME | 17 minutes on 8 cores | well inside 120 minutes | `.ci/run` |

## Known issues

A test listed as `known` in `dv/tests.list` runs in CI and is reported, but
does not fail it. A surviving mutant whose row in `dv/mutants/mutants.tsv`
begins with `known:` is handled the same way.

| Item | Reason |
| --- | --- |
| Use-case targets at P = 128 are not met or not measured | `make perf` (use case 2's channel: 2,400 ps/nm, 50 ps DGD, 1.5 dB PDL, 2.5 GHz) stays in the clock step at six of eight SNR points, so the BER targets of use cases 1 and 2 are unmeasured. Use cases 3 (cold acquisition with the CD scan), 4 (SOP rotation, 50 seeded SOPs), 6 with noise bursts and the SNR and CD accuracy of use case 7 have no test yet. The P = 16 figures above do not stand in for them |
| `top_soft_reset_traffic` fails (known) | After a datapath soft reset in 16QAM the CMA step ends on the combined error power of both outputs once X has converged, so RDE can start on a half-converged Y and the relock is degraded (about 6 % bit errors with seed 1). The CMA exit condition of the sequencer needs a per-output criterion |
| `tr_chain_cd` and `tr_chain_cd_centre_late` fail (known) | At P = 16, 10 dB, 200 ps/nm and -2.5 GHz the timing loop locks only after 3,006 band edges, because the matched filter is centred on the carrier only once chd_foe's estimate exists, which comes after the clock step. With the offset known from the start (`tr_chain_cd_centre`) it locks in 625 |
| chd_mimo misses 575 MHz | `make synth` at P = 16 misses by 69 ps in the first filter multiply stage (2.65 million cells) |
| Layout incomplete | `make pnr` at P = 16: chd_ctl, chd_llr and chd_foe are routed with no DRC, met at both corners and proved equivalent. chd_mon, chd_fsync and chd_tr are routed and equivalent but miss hold (input ports with a 0 ps minimum input delay against the clock tree, and a few register paths) and, for chd_mon and chd_fsync, setup from input ports. chd_mimo, chd_cpr, chd_cdc and chd_fe are over the flow's 400,000-cell limit and are not laid out. See `syn/README.rst` |
| Synthesis margins are small and P = 128 is mostly unsynthesized | The units meet 1,739 ps at P = 16 by 1 to 46 ps in the synthesis estimate. Only chd_tr and chd_ctl were synthesized at P = 128 |
| Sizes | chd_cpr is about 0.96 million cells at P = 16, chd_mimo 2.65 million. The full P = 128 design is not synthesized |
| chd_fsync look-ahead | 16 beats at P = 128 (80,405 flops of hold line) against about three in the plan, because the eight-pilot slip window and the training-tail sums need it |
| Dispersion coefficient regeneration | 51 to 58 cycles after a change, against N/32 in the plan. The sequencer waits on `coef_busy`, so only the CD scan time grows |
| Band centring | Whole bins only, and the static delay term Dλ²Δf/c is not implemented |
| Coverage is not in CI | `make coverage` builds each test in Verilator, 1 to 20 minutes a build, so the whole suite does not fit CI. A partial run (30 tests) gave 85.0 % of lines and 72.4 % of branches. The chd_fsync and chd_llr testbenches do not build in Verilator, several carrier, compensator and timing tests give other results there, and no testbench has cover points yet. See `doc/coverage.rst` |
| Four mutants survive | M15, M18, M22 and M30 of `dv/mutants/mutants.tsv` need a new test or an equivalence proof. M02 and M03 are waived as equivalent by reasoning, each with its reason in the table |
| Formal progress proof | The capture progress property is bounded (depth 64) with a slave that never waits. The fair-slave version did not finish and is not in `make formal` |
| Lint of the whole top at P = 128 | Verilator needs more memory than the machine has for the whole top at P = 128, so `make lint` runs it on the top at P = 16 and on each unit at P = 128. slang covers the whole top at both sizes |
| CI time | CI took 17 minutes on 8 cores, against the ten-minute aim for lint, elab and test; Verilator lint of the largest units at P = 128 takes several minutes each, and a later machine may have only 2 cores |
| Not yet tested | A full-rate +100 ppm run with gearbox overflow and re-acquisition, a timing slip inside a training word, a pilot straddling a beat edge after a slip, both equalizer outputs locking to one polarization at the top level, the top-level test on a synthesized netlist, and reset-from-X of any netlist but chd_mon's and chd_ctl's |
| Comment style | About a third of the comments are bare labels, fewer than the house style asks for |
