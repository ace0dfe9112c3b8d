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
  setting, the timing term and a root-raised-cosine matched filter centred on
  the carrier, first by a blind band-edge power search and then from the
  fine frequency loop.
- Frequency-domain Godard timing recovery on det M with rate preload,
  whole-sample slips and a gearbox.
- 2x2 butterfly equalizer with 15 T/2-spaced taps, CMA updates once per
  beat (a 16QAM link tracks with its own smaller step,
  `MIMO_CONTROL.mu_qam_shift`, after the CMA step), RDE for 16QAM when
  `SEQ_CONTROL.rde_enable` is set, an error power per output for the CMA
  exit, and singularity re-seeding about the X taps' centroid.
- Feed-forward coarse and loop fine frequency offset correction with a
  P-phase NCO in polar form, Viterbi-Viterbi (QPSK) and two-stage blind phase
  search (16QAM) carrier recovery with log-depth unwrapping.
- Training-word frame search at all P alignments, swap and quadrant
  resolution, feed-forward pilot cycle-slip correction by a four-state
  quadrant trellis over an eight-pilot window with changes placed at the
  sub-blocks that carrier recovery flags as marginal, optional differential
  decoding.
- Max-log Gray demapper with pilot noise estimation and a sign-exact LLR rule.
- AXI4-Lite register file with shadow commits at superframe boundaries,
  acquisition sequencer, interrupt, constellation histograms, pilot SNR, the
  Es/N0 at the ADC from the noise outside the signal band, and snapshot
  capture through a write-only AXI4 master.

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
| `make coverage` | Line and branch coverage and the cover points of every test in Verilator, one build per testbench and size (`doc/coverage.rst`) |
| `make synth` | Synthesis and timing of each unit at the slow corner (`SYNTH_SIZES=16` by default, `SYNTH_HIERARCHY=kept` keeps every module with its ports, which P = 128 needs) |
| `make gate`, `make gate-top` | After `make synth`, every unit's netlist leaves reset from unknown values with its control outputs known, and `top_regs` runs on chd_top around the unit netlists |
| `make pnr` | Layout unit by unit at P = 16, with an equivalence proof of each routed netlist (`syn/README.rst`) |
| `make perf` | The use cases at P = 128 as named runs `uc1` to `uc7` (`make perf RUNS="uc1 uc3"` runs some) |
| `make centre-sweep` | The reference model's centre search over 40 seeds at each offset, at P = 16, 32 and 128 |
| `make scan-sweep` | The reference model's centre search and CD scan on the cold links of use case 3 at P = 128, with the sequencer's grid and the earlier one |
| `make snr-split` | The reference model at P = 16 on use case 7's channel (100 ps/nm), splitting the gap between the pilot SNR and the emulator's Es/N0 into its parts |

CI (`.ci/run`) runs `make test` with `make lint` and `make elab` beside it,
then `make mutants-ci` and `make formal`, and prints the time of each. The
other targets, `make coverage` among them, run outside CI (see Known
issues). Layout runs unit by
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
| Use case 1 at P = 128, DP-16QAM full rate, ±2,400 ps/nm, ±2.5 GHz, 50 ps DGD, 1.5 dB PDL, 500 kHz | with RDE tracking (RTL before this release's CMA tracking): 14.10 and 14.11 dB at BER 2×10⁻², 1.39 and 1.40 dB from Gray 16QAM, 0.46 and 0.47 dB from the model, FAIL. With CMA tracking, `uc1_plus` only: 13.64 dB, 0.93 dB from Gray 16QAM and 0.03 dB from the model (tracking step as now, but acquisition at the tracking step as well). 2,039,808 symbols per sweep, no overflow, symbols conserved | within 1.0 dB of the closed form and 0.3 dB of the model | `make perf RUNS=uc1` |
| Use case 2 at P = 128, DP-QPSK, same channel | 6.61 dB plain (0.36 dB from Gray QPSK, 0.01 dB from the model), 7.69 dB differential (0.37 dB from the closed form 2p(1 − p), 0.01 dB from the model), PASS | as use case 1 | `make perf RUNS=uc2` |
| Use case 3 at P = 128, cold acquisition, 10 seeds, and return of signal | every seed locks after 11,966 to 12,650 beats, but BER after lock 2.7×10⁻² to 7.5×10⁻² at 13.71 dB (RDE tracking); after the return seed 32 relocks at 5.3×10⁻², seed 31 does not relock, FAIL | locked at BER 2×10⁻² within 20,000 beats | `make perf RUNS=uc3` |
| Use case 4 at P = 128, 50 seeded SOPs and 100 krad/s rotation | 43 of 50 SOPs ran, all locked after 2,395 to 3,049 beats with the outputs on different polarizations; with rotation the BER stays at 3.4×10⁻² to 4.1×10⁻² (127 slips), so the penalty is not measurable, FAIL, did not finish | 0.5 dB, no singular convergence | `make perf RUNS=uc4` |
| Use case 5 at P = 128, ±100 ppm at 87 % duty | 101 and 96 timing slips against 101.1 and 96.0 expected, no lost or repeated symbol by symbol identity, no overflow, PASS | no lost or repeated symbol | `make perf RUNS=uc5` |
| Use case 6 at P = 128, phase-noise bursts | at most 68 corrupted symbols per burst, but 10 of 12 quarter turns counted, and 4,998 corrupted symbols on output X in the 18 superframes after lock, FAIL | at most 128 per slip, every slip counted | `make perf RUNS=uc6` |
| Use case 7 at P = 128, monitor and capture | the two monitor parts alone, with the input SNR: scanned CD 42 and 33 ps/nm off; `MON_INPUT_SNR` -0.06 to -0.02 dB (seed 71) and -0.03 to +0.10 dB (seed 72) from the emulator; Es/N0 from `MON_SNR` 1.16 to 2.28 dB low (seed 71) and 2.78 to 5.24 dB low (seed 72, 19 slips after lock). The capture part was not run, so the verdict is FAIL. Earlier RTL: captures complete with the LLR output identical | SNR within 0.3 dB, CD within 100 ps/nm | `make perf RUNS=uc7` (`--shards monitor_plus`, `monitor_minus`) |
| Tests | 173 pass, 2 fail as listed known issues, of the 175 in `dv/tests.list` at the last whole run; the tests added since then are named in `doc/verification.rst` and pass in their own runs unless listed below | all pass | `make test` |
| Es/N0 at the ADC (`MON_INPUT_SNR`) at P = 16 and 32, use case 7's channel, 14, 17 and 20 dB | every window equal to the model bit for bit and within 0.11 dB of the emulator; in the chain at P = 16, medians -0.03, 0.00 and +0.02 dB | within 0.3 dB of the emulator | `make test`, `mon_input`, `mon_input_p32`, `top_mon_snr` |
| DP-QPSK, 10 dB, 100 ps/nm, 1 GHz offset, 500 kHz linewidth, full rate, band centring on | BER 1.17×10⁻³ against a reference bound of 1.60×10⁻³, frame lock after 3,691 ADC beats | within 0.3 dB of the reference model (the test's bound) | `make test`, `top_qpsk_fixed_cd` |
| The same at 87 % beat duty | BER 1.20×10⁻³, bound 1.56×10⁻³ | as above | `make test`, `top_qpsk_duty87` |
| DP-16QAM, 20 dB, same channel, CMA tracking | BER 2.5×10⁻⁴ (81 errors) with centring off and 2.1×10⁻⁴ (106 errors) with it on, against model bounds of 2.8×10⁻⁴ (90 errors) and 2.4×10⁻⁴ (125 errors), so both pass on the bound itself; CMA step 418 and 419 beats | as above | `make test`, `top_16qam_fixed_cd`, `top_16qam_centred` |
| DP-16QAM at 13.46 dB Es/N0, use case 1's channel with 100 ps/nm | BER 2.59×10⁻² against the model's 2.56×10⁻² (0.03 dB) | within 0.3 dB of the model | `make test`, `top_16qam_threshold` |
| DP-16QAM at P = 32, 17 dB, -2.4 GHz, -520 ps/nm, 50 ps DGD, 1.5 dB PDL | BER 6.73×10⁻³ (6,464 errors, 6,958 allowed) against the model's 5.57×10⁻³ and a bound of 6.98×10⁻³, frame lock after 3,202 ADC beats | within 0.3 dB of the model | `make test`, `top_16qam_offset_minus_p32` |
| The same with the SOP turning at 100 krad/s | BER 2.61×10⁻² against the model's 2.60×10⁻² (0.01 dB), no loss of lock and no re-seed after lock | within 0.3 dB of the model, no loss of lock | `make test`, `top_16qam_sop_rotation` |
| The same at 800 krad/s, the SOP turn per beat of use case 4 at P = 128 | BER 2.77×10⁻² against the model's 2.74×10⁻² (0.03 dB), 0.12 dB of effective SNR below the run at 100 krad/s, no loss of lock and no re-seed after lock | as above | `make test`, `top_16qam_sop_fast` |
| Latency from an ADC beat to the LLR beat holding its symbols | 187 and 188 cycles at full rate, 191 to 194 at 87 % duty at P = 128 (30 beats of slip look-ahead); 198 cycles at full rate and 207 to 209 at 87 % duty at P = 16 | at most 200 cycles plus the look-ahead beats (at P = 128) | `make perf` (`uc1`, `uc2` at full rate, `uc5` at 87 %), `make test` (`top_qpsk_fixed_cd`, `top_qpsk_ppm_plus`, `top_qpsk_ppm_minus` at P = 16) |
| Clock offset ±100 ppm at 87 % duty | no bit error, 16 and 15 timing slips, no lost or repeated symbol | no lost or repeated symbol | `make test`, `top_qpsk_ppm_plus`, `top_qpsk_ppm_minus` |
| Forced cycle slips (four phase jumps, one in a training word) | 8, 0, 32 and 15 corrupted symbols, all 10 quarter turns counted | at most 128 per slip, every slip counted | `make test`, `top_qpsk_cycle_slip` |
| Phase-noise bursts of use case 6 at P = 16 and 128 (DP-16QAM, 22 dB, 100 ps/nm, six bursts after lock, one in a training word) | at most 40 and 39 corrupted symbols per burst, all 12 quarter turns counted at both sizes, the training-word burst among them | at most 128 per slip, every slip counted | `make test`, `top_16qam_slip_bursts`, `top_16qam_slip_bursts_p128` |
| Full rate with the symbol clock 100 ppm fast (beyond the specified capacity) | gearbox overflows seen at ADC beats 21,504 and 31,558 (polled every 32 cycles), counted and flagged, frame lock again 1,627 and 801 beats later | overflow counted and flagged, re-acquisition | `make test`, `top_qpsk_overflow` |
| Soft reset in 16QAM traffic | relocks 3,855 beats after the reset, 232 bit errors against a bound of 3.7×10⁻⁴ (260 errors, 311 with the Poisson allowance) | within the reference bound | `make test`, `top_soft_reset_traffic` |
| Timing lock at -2.5 GHz, 200 ps/nm, 10 dB, offset not given | centre path 0, -1, -2, -1, locked 680 band edges after loop enable, no slip | within 1,000 band edges | `make test`, `tr_chain_cd` |
| Slip excursions of one to four pilots at 6.3 dB (frame synchronizer alone) | 82 of 82 injected slips counted at P = 16 and 128, 80 at P = 32 (one single-pilot excursion missed on a misread pilot), at most 19, 41 and 30 corrupted symbols per slip | at most 128 per slip, every slip counted | `make test`, `fsync_burst`, `fsync_burst_p32`, `fsync_burst_p128`, `fsync_burst_count` |
| Spurious marginal flags at the noise rate of carrier recovery, QPSK pilots at BER 2×10⁻², 40 superframes | no slip at P = 16 and 32, 2 false slips at P = 128 (known issue) | no slip | `make test`, `fsync_false_slip_flags`, `fsync_false_slip_flags_p32`, `fsync_false_slip_flags_p128` |
| Band centre search at 6.3 dB, -2.5, 0 and +2.5 GHz | the model ends within half a bin of the carrier in 120 of 120 searches at each size; the design ends within half a bin of the carrier at P = 16, 32 and 128 at 2,400 ps/nm; the model's search takes 692, 725 and 1,641 valid beats on average and at most 968, 1,012 and 2,656 (1,113, 1,163 and 3,053 cycles at 87 % duty) | within half a bin | `make centre-sweep`, `make test` (`cdc_search_*`) |
| Marginal unwrap flags at 6.3 dB | all 42 abrupt steps flagged at P = 16 and 128, about half in the sub-block after the step; 1.6×10⁻³ and 2.7×10⁻³ spurious flags per sub-block in noise | spurious rate at most 1/256 | `make test`, `cpr_marginal`, `cpr_marginal_noise` (and `_p128`) |
| Capture under 60 % AXI4 backpressure | every capture complete, LLR output identical to a run without capture | complete, LLR output bit-identical | `make test`, `top_capture_backpressure` |
| Formal proofs | 9 proof tasks pass, all unbounded (the capture progress property against a slave that answers within 4 cycles), and their 8 simulation twins | every proof passes | `make formal` |
| Deliberate test bugs | 31 in the table. In the last full run of the 30 before M33: 26 killed, M22 and M30 proved equivalent by eqy (M30 at P = 16 and 32), M02 and M03 waived as equivalent. M33 (no weakening of a pilot beside a lone marginal flag) killed by `fsync_false_slip_flags` in a run of its own (`python3 dv/mutants/run_mutants.py --only M33`) | every one killed or proved, at most two waived | `make mutants-ci` |
| Synthesis at P = 16, slow corner, 1,739 ps | every unit flat on the RTL at the start of this release: chd_ctl +2 ps (11,291 cells), chd_tr +33 (100,155), chd_cdc +25 (846,312), chd_cpr +7 (964,628), chd_fe +46 (706,028), chd_fsync +24 (264,018), chd_foe +20 (124,154), chd_llr +6 (105,191), chd_mon +38 (4,904), and +6 (24,338) with the input SNR; chd_mimo misses by 113 ps (2,646,543 cells). The centre search settling, the marginal flag stage and the 16QAM CMA shift of this release have not been synthesized | no negative slack | `make synth` (`syn/README.rst`) |
| Layout at P = 16 | chd_ctl, chd_tr and chd_fsync laid out again from the RTL at the start of this release, and chd_mon, chd_llr and chd_foe from earlier RTL, each whole: every net routed, no DRC, setup and hold met at WC and BC, routed netlist equivalent. chd_fe (707,204 cells, 976,384 after repair) routed whole with no DRC and setup and hold met at both corners, but its equivalence proof was stopped without a result | every unit clean | `make pnr` (`syn/README.rst`) |
| Synthesis at P = 128, hierarchy kept | chd_ctl +141 ps, chd_mon +154 (-28 with the input SNR, 203,423 cells), chd_llr +8, chd_foe +4, chd_tr -7, chd_fsync -1, chd_fe -52 (inside modules); chd_mimo, chd_cdc and chd_cpr not synthesized | no negative slack | `make synth SYNTH_SIZES=128 SYNTH_HIERARCHY=kept` |
| Netlist checks at P = 16 | all ten unit netlists of the RTL at the start of this release leave reset from unknown values with every control output known; `top_regs` passes on chd_top around the ten netlists (612 register accesses, 629 checks), without the unit checkers and cover points, which bind to RTL internals | pass | `make gate`, `make gate-top` |
| CI run, clean clone, empty HOME | 19 minutes 12 s on 8 idle cores | well inside 120 minutes | `.ci/run` |

## Known issues

A test listed as `known` in `dv/tests.list` runs in CI and is reported, but
does not fail it. A surviving mutant whose row in `dv/mutants/mutants.tsv`
begins with `known:` is handled the same way.

| Item | Reason |
| --- | --- |
| Use cases at P = 128 | `make perf` measured every use case at P = 128 on the RTL before this release's centre search settling, marginal flag and CMA tracking changes (`doc/verification.rst`, Performance runs). Use cases 2 and 5 pass. Use case 1 failed with RDE tracking, and with CMA tracking only `uc1_plus` was rerun, which passes. Use case 3 locks within the bound but its BER after lock was over 2×10⁻², and one return of signal (seed 31) did not relock, because its 16QAM CMA step never left at an error power close to the threshold. The checker's two reports of a centre step of more than one bin were the specified jump to bin 0 when the search restarts, which the checker now accepts. On this release's RTL with the shorter CD scan, in a run by hand of seed 31 alone, the cold case locks after 10,307 beats and the return after 11,930, both with a BER over 2×10⁻² (`doc/verification.rst`, Findings). Use case 4 fails under rotation and 7 of its 50 SOPs did not run. Use case 6 misses a quarter turn inside the training word and has a decaying tail of errors after lock. Neither was seen in `top_16qam_slip_bursts` and `top_16qam_slip_bursts_p128`, the same bursts with 100 ps/nm. There the frame synchronizer locks at P = 128 only after superframe 64, where use case 6 puts its first burst, and in one P = 16 run carrier recovery followed the training-word burst without a slip, which the use case's count does not allow for (`doc/verification.rst`, Known issues). Use case 7's monitor SNR follows the loss of the chain and misses 0.3 dB. For seed 72 the reference model, started so that it locks at the design's beat, reads within 0.14 dB of the design, and its loss comes from the CD scan's 33 ps/nm error and the slow 16QAM convergence after lock (`doc/verification.rst`, Findings). Use cases 3, 4, 6 and 7 have not been rerun on this release's RTL |
| Input SNR | `MON_INPUT_SNR` takes the noise density between the signal's band edge and half the sample rate, so it assumes noise that is white up to half the sample rate, as the channel emulator makes it. A front end whose response or noise falls toward half the sample rate makes it read high, and it must then be calibrated against a known OSNR (`doc/mon.rst`, Input SNR). The pilot SNR `MON_SNR` keeps its definition and reads 1.2 to 1.8 dB below the emulator on use case 7's channel in the model at P = 16, because it includes the chain's own loss, of which only 0.2 to 0.4 dB could be computed from the receiver's state (`make snr-split`, `doc/mon.rst`, Gap between the pilot SNR and the channel) |
| RDE is off by default | The requirements ask for CMA in acquisition and then RDE for 16QAM. RDE is built and is switched on by `SEQ_CONTROL.rde_enable`, but its reset value is 0, because in tracking its ring decisions pull the equalizer gain down near the threshold SNR. On use case 1's channel at P = 128 with RDE the design needed 14.10 dB at BER 2×10⁻², 1.39 dB from the closed form (limit 1.0), and a model with RDE needed 14.08 dB. With CMA tracking at the tracking step that is now the reset value of `MIMO_CONTROL.mu_qam_shift` it needs 13.64 dB, 0.93 dB from the closed form and 0.03 dB from the model (`make perf`, `uc1_plus`, run before the 16QAM CMA step took `mu_cma_shift`). In a run of the model by hand on the file of `top_16qam_threshold`, RDE needed 1.04 dB more than CMA tracking, and RDE with its ring powers set to their mean under the decision at 12.3 dB (2.76, 10.10 and 18.86 times 256²) 0.06 dB less. Those powers depend on the SNR, which chd_mimo does not know, so RDE stays off |
| The model's loops changed | The reference model's timing loop had no loop delay and a fixed detector gain, and its front end applied its DC and orthogonalizer updates to the next beat, where the timing recovery and front end pages specify delays of 22 + T, L2 + 1 and L2 + 8 beats and a normalization by a power of two. Its timing phase jittered about half as much as the design's. The model now follows both pages, which made it worse and moved every bound that it sets. With it `top_soft_reset_traffic` passes and `top_16qam_fixed_cd` and `top_16qam_centred` pass on the bound itself. A comparison by hand, in which the model took the design's signal at each unit boundary in turn, leaves about 0.1 dB between design and model at 20 dB, in chd_foe with chd_cpr and in the rest of the timing jitter, and none in chd_mimo. Every test in `dv/tests.list` that the model bounds passes with it, the slip tests at P = 128 included, but the P = 128 use cases have not been run with the changed model |
| `fsync_false_slip_flags_p128` fails (known) | A pilot with a single marginal flag beside it is now weakened, so one spurious flag no longer gives a false one-pilot excursion, and the test passes at P = 16 and 32. At the P = 128 flag rate (2.7×10⁻³ per sub-block) two spurious flags in neighbouring pilot intervals still make a two-pilot excursion cheap, and one misread pilot gives 2 false slips over 40 superframes. A model sweep of 8 seeds gives this on 2 of them at that rate, and none at the P = 16 rate. The weakening misses a single-pilot excursion whose two slips share one flag with a probability of 0.15. `fsync_burst_p32` counts 80 of 82, because one rotated pilot reads the old quadrant. About half of the abrupt steps are flagged one sub-block late, so a correction can start up to 15 symbols after the step |
| Centring time at P = 128 | The band centre search settles on a longer integration after its first sign change, so at P = 128 the centring step takes up to about 2,700 beats (3,100 cycles at 87 % duty), which leaves less of the 20,000-beat acquisition bound to the later steps than the plan assumed. The CD scan now steps 200 ps/nm and refines 100 ps/nm either side, 38 points instead of 62, which takes 5,890 beats at full rate in the reference model instead of 9,610 (`make scan-sweep`). In a run by hand of use case 3's seed 31 at P = 128 the design's scan took 6,004 beats on both links. The use cases have not been rerun with `make perf`. The carrier recovery flag stage added for the marginal flags has not been synthesized |
| chd_mimo misses 575 MHz | `make synth` at P = 16 misses by 113 ps in the first filter multiply stage (`history_q` into the filter's first product register), with 2.65 million cells. It missed by 69 ps before the per-output error power was added. A restructure that summed the filter and gradient partial products in carry-save trees reached -15 ps in a per-slice estimate, but Verilator's lint of chd_mimo at P = 128 then needed more than 9 GB and the unit tests ran two to three times slower, so it was not kept. These were the two attempts at this clock |
| Layout incomplete | chd_mimo, chd_cpr and chd_cdc have not been tried in layout. chd_fe went through the whole flow with the cell limit raised (about 24 minutes of flow on 4 threads, up to 9.7 GB, `syn/README.rst`), which shows the flow can take a unit of 700,000 cells whole, but its equivalence proof and reset check were not finished. Hold repair may now insert up to half as many buffers as there are instances (`syn/hold_repair.tcl`), because chd_fsync missed hold at BC by 3.35 ps at the default limit; about a third of chd_fsync's routed cells are hold buffers. chd_tr was laid out before that setting. The minimum input delay counts from a register clock of the unit itself, and clock skew inside a unit (30 to 139 ps) can eat into the hold margin of an input |
| Synthesis at P = 128 is partial | With the hierarchy kept, chd_ctl, chd_llr and chd_foe meet 1,739 ps, chd_mon met it before the input SNR and now misses by 28 ps in a sum tree of the input SNR, chd_tr misses by 7 ps, chd_fsync by 1 ps and chd_fe by 52 ps (inside modules only, because over 4 million cells the estimate does not time paths across module ports). chd_mimo, chd_cdc and chd_cpr have no P = 128 result. These runs predate the centre search in chd_cdc, the per-output error power in chd_mimo and the slip trellis in chd_fsync |
| Synthesis of this release's changes | The netlists and layouts above come from the RTL at the start of this release. The settling walk of the centre search (chd_cdc), the pair-peak marginal flag stage (chd_cpr_unwrap) and the choice of the 16QAM tracking step (chd_mimo, a registered choice among three 4-bit shifts, outside the filter) have not been synthesized. Registers without reset that are only loaded with a constant become that constant in synthesis (24,633 bits in chd_cdc, 4,691 in chd_mimo), and the equivalence proof lets the RTL start in a matching state |
| Band centring | Whole bins only. The handover to the frequency loop moves the centre only when the carrier is more than three quarters of a bin away, a hysteresis of half a bin, so up to three quarters of a bin can remain. On use case 3's return channel of seed 31 at P = 128 (16QAM at 13.71 dB, 1.5 dB PDL, 50 ps DGD) the reference model's search ended 0.79 bins from the carrier, a run by hand, where the equalizer's error power did not differ from that at the nearer bin |
| Clock tone at P = 16 and 32 | With 16QAM at use case 3's 13.71 dB the clock tone in the 6 or 12 band-edge bins is too weak. At P = 32 the CD scan chose -760 ps/nm for 1,435 on seed 31's return, and with the dispersion fixed the rate preload was -0.0079 sample per beat and the loop slipped. Use case 3 can therefore be judged only at P = 128. The CD scan is tested at P = 16 to 128 only in `ctl`, against a synthetic metric, and in the chain only by `make perf` at P = 128. In runs by hand of the reference model at P = 16 its scan ended 130 to 2,010 ps/nm from the dispersion in all six scans of three DP-QPSK links at 12 and 20 dB, with either grid |
| Sizes | chd_cpr is about 0.96 million cells at P = 16, chd_mimo 2.65 million, and chd_fe 5.8 million at P = 128 with the hierarchy kept |
| chd_fsync look-ahead | 30 beats at P = 128 (173,907 flops of hold line), 61 at P = 16, against about three in the plan, because the eight-pilot trellis window and its decision pipeline need it |
| Dispersion coefficient regeneration | 51 to 58 cycles after a change, against N/32 in the plan. The sequencer waits on `coef_busy`, so only the CD scan time grows |
| Coverage is not in CI | `make coverage` builds each testbench once at P = 16 and 32 (a P = 128 test counts through its twin at a smaller size) and runs every test from that build. Its first near-whole run, on a machine shared by the team, gave data for 135 of its 138 tests: 98.5 % of lines and 96.2 % of branches over the RTL, every unit at 90 % or more except the branches of chd_fe (83.7 %, the saturation arms of its clamp functions, which no test drives), and 17 of 20 cover point bins. `top_capture_backpressure` did not build in Verilator (the compile failed and its log was lost), so the two capture stall bins have no hit, and the overflow bin stays a recorded miss because `top_qpsk_overflow` did not run. The report therefore fails, and coverage is not in CI. It needed about 8,400 s of processor time, about 18 minutes on 8 idle cores (`doc/coverage.rst`). The tests added late in this release have not run in Verilator |
| Mutant proofs at P = 128 | M30 (the width of the error-power mean in chd_mimo) is proved equivalent by eqy at P = 16 and 32 with every submodule of chd_mimo black-boxed. P = 128 is not in the proof, because reading chd_mimo at that size takes 5 GB and three and a half minutes for each side. There the cast is lossless by width alone (the total is 12 bits, the narrowed cast 14). M02 and M03 are waived as equivalent by reasoning. The rows M18 and M21 left the table when the slip trellis and the marginal flags replaced their lines |
| Lint of the whole top at P = 128 | Verilator needs more memory than the machine has for the whole top at P = 128, so `make lint` runs it on the top at P = 16 and on each unit at P = 128. slang covers the whole top at both sizes |
| CI time | `.ci/run` took 19 minutes 12 s on 8 idle cores. `make test` took 560 s (3,886 s of processor time, more than before because of the two P = 128 slip tests and the longer 16QAM runs), and `make lint` beside it 766 s, so lint, elab and test together took 814 s against the ten-minute aim. `make mutants-ci` took 84 s (with the M30 proof) and `make formal` 253 s. The Verilator lint of chd_cdc and of the top is the longest path, and options that skip Verilator's optional passes saved under 10 % (`doc/verification.rst`, Continuous integration). Coverage is not in that time |
| Corner cases at P = 128 | The two cases that depend on the beat size, a timing slip in the training word's block and a pilot straddling a block edge after slips, run in `make test` at P = 128 (`top_qpsk_slip_training_p128`, `top_qpsk_slip_pilot_edge_p128`). The overflow, singular start and reset-in-lock tests do not depend on the size and run at P = 16 in `make test`. Their P = 128 versions were run by hand only (`doc/verification.rst`, Corner cases at P = 128), and the overflow and reset-in-lock runs predate the longer centring step. The training-word placement at P = 128 was chosen from the model's slips on one seed, so a change of the timing loop can move the slips out of the word's block, which the test then reports as a failure |
| Netlist checks | `top_regs` passes on chd_top around the ten unit netlists at P = 16. It carries no datapath traffic, and no chain test has run on a netlist |
| Comment style | About 80 % of the comments of chd_fe, chd_fft, chd_llr, chd_mon, chd_tr, chd_foe, chd_ctl, chd_mimo, chd_top and the common files are bare labels (`dv/comment_labels.py`), and 70 % over all of `rtl/`. The chd_cdc, chd_cpr and chd_fsync files were brought toward the style only where they changed in this release |
