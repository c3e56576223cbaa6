# Sirsa-DEMOD

Sirsa-DEMOD is a 16-carrier PSK demodulator IP block in Verilog-2005. It takes
one complex baseband sample per clock at 425 MHz (12-bit I and Q, valid, ADC
saturation flag) and delivers 6-bit LLRs of every carrier on one 64-bit
AXI4-Stream master, ten LLRs per beat, with TDEST set to the carrier. It is
configured over APB4 and raises one level interrupt. The target is the ASAP7
reference flow.

## Block diagram

```
                 +-----------------------------------------------------------+
 sample bus ---->| mixer bank (16 NCOs) -> CIC bank (16 x 4 stages, R 2-128) |
                 |   -> input buffer -> shared filter engine                 |
                 |      (half-band, CIC compensator, RRC or search filter)   |
                 |   -> timing recovery (Farrow, Gardner) -> symbol queue    |
                 |   -> issue -> equalizer (8 taps T/2, CMA, DD-LMS)         |
                 |   -> frame sync (SOF correlator, flywheel) <-> header     |
                 |      decoder (BCH (36,18), Berlekamp-Massey, Chien)       |
                 |   -> carrier recovery (PLL, pilots, slip repair)          |
                 |   -> SNR estimator and demapper -> output buffer (16 KB)  |---> AXI4-Stream
 APB4 <--------->| register file, channel plan check, counters, interrupt    |---> irq
                 +-----------------------------------------------------------+
   NCO steering: frame sync retunes and carrier-recovery offloads -> mixer bank
```

## Repository

The repository is laid out as listed in the following table.

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/sir_demod.f` and `rtl/*/files.f` |
| `rtl/common/` | `sir_defs.vh`, RAM wrappers, FIFO, reset synchronizer, GF(2^6) functions, saturation and restart functions (`sir_functions.vh`) |
| `sw/sir_demod_regs.h` | register header, generated from `rtl/regfile/sir_regmap.vh` by `tools/gen_regs_h.py` |
| `doc/` | specification (`interface.rst` first), unit documents, test plan, design review |
| `dv/unit/` | unit testbenches, `dv/sva/` bound checkers |
| `dv/tb/`, `dv/model/` | C++ Verilator top-level testbench, channel generator and reference model |
| `dv/scripts/` | galois header vectors, theoretical BER curves, the multipath loss bound, the acquisition trial list |
| `dv/mutants/` | planted-fault table (deliberate test bugs) and its runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration, SDC, STA script, top-level netlist script, macro models |
| `tools/` | generators of the constant tables, per-unit area report of `make synth` |

## Build and test

The test command is `make lint elab test`. `.ci/run` installs the Debian
and Python packages it needs, ccache among them, and runs `make lint elab`.
It then builds every unit testbench once (`make unit-build`), starts `make
mutants` at the lowest priority, runs `make test coverage` on every core
beside it with the unit testbenches as built, then `make formal`. It prints
the wall time and the processor time of each stage and of the whole run,
and the top-level runner prints both for every test. The unit testbenches
are built with line, branch and cover-point coverage, and the top level
with the cover points of the bound checkers, so their one run gives both
the results and the coverage report. Each planted fault's copy takes the
tree's precompiled headers and objects through ccache, so it compiles only
the files its fault changes, and its run stops at the first failed check.

A run of `.ci/run` on a clean clone with an empty HOME on this 8-core
machine passed in 1,303 s (22 minutes) of wall time and 135 minutes of
processor time (7,659 s user, 443 s system): packages and Python 17 s,
lint and elaboration 29 s, unit builds 157 s, tests and coverage 931 s,
the planted faults 928 s beside them and the proofs 169 s. The run limited
to two cores (`taskset -c 0,1`) took 88 minutes on an earlier design and
has not been repeated. Verilator 5.052, Yosys
with `read_slang`, slang, SymbiYosys, eqy, ccache and Python 3 with galois,
NumPy and SciPy are required. The make targets are listed in the following table.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench, the model self-tests, then the top-level suite |
| `make unit-<name>` | one unit testbench (`mixer`, `cic`, `filter`, ...) |
| `make test-top` | the top-level suite, longest tests first and `TOP_JOBS` (2) at a time (`TOP_TESTS=<name>` for one test, `TOP_TESTS=long` for the long ones) |
| `make mutants` | 34 rows of planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`), 31 joined: M01, M26 and M27 are retired because their lines were rewritten, and M34 is joined as an equivalence proof by eqy (`dv/mutants/M34.eqy`). In the `.ci/run` on a clean clone, 28 joined rows were killed, M34 was proved equivalent, and the 2 waived rows M07 and M17 survived as their reasons say | all killed, at most 2 waived |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`), the longest, `acq_issue`, in 169 s in the `.ci/run` on a clean clone | all pass |
| `make coverage` | 99.2% of RTL lines (5,774 of 5,823) and 98.3% of branches (2,618 of 2,662) of the unit testbenches, 706 lines of constant tables excluded with reasons; 100 of 101 cover points of the unit and top-level runs reached, the other one (`c_acq_overflow_to_search`) listed as a known issue with its reason (`.ci/run` on a clean clone) | 90%, every cover point reached or listed |
| `make synth` | every unit synthesized on its own, then the block linked from the unit netlists and a mapped top level, area per unit and slow-corner timing of the whole block (`make synth-units`) |
| `make synth-unit-<unit>` | one unit (`regfile`, `mixer_bank`, `cic_bank`, ...) as the top, flattened, with the same config and SDC, its area and slow-corner timing |
| `make pnr` | every layout run of `syn/pnr/runs.mk` through the OpenROAD flow, then `make pnr-report` (Layout) |
| `make pnr-<run>`, `make pnr-report` | one layout run; the one-line summary of every run, which fails on a missing report, negative slack, a router violation or an unrouted net |
| `make sta-block` | the block assembled from the routed netlists and extractions of the layout runs, timed at WC and BC for setup, hold, recovery and removal; fails on a missing run result (`BLOCK_TOP=<module>` for one unit or run) |
| `make gate-x`, `make gate-x-units` | the synthesized netlist from unknown state in Icarus, control outputs known after reset; the same on the units that drive them |
| `make gate-sim` | unit netlists of `make synth` under their unit testbenches in Verilator with the ASAP7 cell models |

The following targets measure the requirements' figures over many trials or
symbols and run outside CI. `make test` keeps a short subset of each.

| Target | What it runs |
|---|---|
| `make acq-trials` | 200 seeded acquisition trials, QPSK at 4 dB, offsets up to 10% of the symbol rate |
| `make header-error-rate` | at least 3,000 headers at 4 dB in track |
| `make test-top TOP_TESTS="top_noise_only_search +sir_probe"` | 10^5 symbol periods of noise at 50 Msym/s with the correlator's probe counts behind the false-frame rate of `doc/acquisition.rst`, section 5.3 |
| `make cycle-slips` | 10^6 data symbols of 8PSK at 12 dB under the test plan's phase noise |
| `make noise-search-long` | 10^6 symbol periods of noise alone in search |
| `make probe-full-plan` | the 16-carrier full plan with the engine and queue probes |
| `make full-plan` | the 16-carrier full plan with every carrier's alone run (`make test` keeps `top_multi_full_plan_subset`, three alone runs) |
| `make leo-drift` | the whole low-orbit drift run (`make test` keeps `top_impair_leo_drift_short`) |
| `make impl-loss` | the implementation-loss target at six points (QPSK and 8PSK at roll-off 0.35 and 0.05, 8PSK at 125 and 250 LSB rms), six seeds and about 10^6 bits a point, pooled, failing when a point's loss or the upper end of its 95% interval exceeds 0.4 dB, about 2,700 s of processor time (`make test` keeps the four `top_impl_loss_*` tests as a smoke check) |

These targets run `LONG_JOBS` (3) tests at a time. A test runs at another
SOF threshold with `+sir_thresh=<value>` among the test names or
`SIR_THRESH=<value>` in the environment.

## Features

The following work and are tested (see Results):

- 16 NCO mixers with a 64-entry quarter-wave table and first-order
  correction, two steering add ports, saturation of the mixer product into
  the saturation flag, and a report of the steering clears each NCO took.
- 16 four-stage CIC decimators, R from 2 to 128, with pair arbitration that
  cannot overflow for an accepted plan.
- Shared filter engine: half-band, CIC compensator per class of R, RRC of
  127 taps at roll-off 0.05 and 63 taps at 0.10 to 0.35 with taps
  interpolated per carrier at restart, a search filter (a wide lowpass at
  roll-offs 0.10 to 0.35, the RRC of roll-off 0.35 at roll-off 0.05),
  per-carrier contexts in RAM, bursts of different carriers back to back
  without a bubble.
- Timing recovery with a cubic Farrow interpolator and a PI loop, exactly two
  samples per symbol, output level steps of -18 to +18 dB, so a carrier far
  below the level of the whole input and one that fills it alone both reach
  the equalizer near its unit. The detector is Gardner's at roll-off
  0.35 and a modulus-weighted detector at 0.05 to 0.20, which has no
  self-noise on a clean signal, with a loop gain set per roll-off so that
  the noise bandwidth is the same at every roll-off, two gears, and an
  integrator bounded at 488 ppm of the step. After a restart the level
  average weighs its first 64 samples by 1/8, and at roll-offs 0.05 to 0.20
  a pull-in gear runs for the next 160 on-time samples. Both start again
  when the carrier returns to search or enters reacquire.
- Mode events: the acquisition controller, behind the symbol queue, sends
  each mode change (search filter, timing gear, carrier-recovery gear, out
  of search) with the carrier's own symbol index plus 256. The timing unit
  applies it at that symbol and passes the filter choice on to the engine
  for the carrier's own burst four bursts later, and carrier recovery
  applies its two bits at the symbol whose tag carries that index, so no
  unit reads a per-carrier state whose timing depends on other carriers.
  Both units receive the events through one per-carrier pending-event
  module (`sir_mode_pending`).
- Symbol queue with a header wait bounded by a per-carrier budget, issue at
  one symbol every two clocks and one per carrier every 8 clocks, header
  barrier, and the per-carrier acquisition state machine. A header found in
  search stays pending, with no retune, until the next SOF confirms it
  within one symbol of where its length puts it. A later decoded header
  replaces it, and the replaced one is held beside it when its normalized
  metric is the larger, so either can be confirmed by its own SOF. The
  carrier is retuned by the confirming frame's own estimate. A free detection at least 32 symbols after an earlier one
  replaces it while the earlier header is still arriving, and each header
  end carries the symbol count of its own detection, so a replacing
  detection never takes the replaced one's header. A detection whose
  normalized metric (the quantity the threshold tests) is larger replaces a
  detection of the same carrier in its header or its confirmation window,
  so a weaker false SOF does not hide the true one, also across a level
  step. A new detection ends its carrier's running estimator job, so a
  carrier that detects often delays only its own jobs.
- 8-tap T/2 equalizer (CMA, decision-directed LMS with leakage) that holds
  its centre of energy at the centre tap by a leakage on its outer taps in
  lock and, past 1.125 taps, by shifting its taps and its window of input
  samples one symbol, so every output keeps its symbol (window offset -3 to
  +1 symbols at a constant look-ahead of 3 symbols, a shift past that range
  flagged in TUSER bit 29 on its frame and counted in `EQ_RANGE`). A shift
  that falls between a detection and the release of its header barrier
  waits for the release, so a header is equalized with one set of taps.
  Before the first barrier a shift moves the taps alone.
- Differential SOF correlator whose threshold scales with the energy of its
  window, flywheel and data-aided estimates, an estimator job engine
  scheduled by deadline, pipelined BCH (36,18) header decoder with
  inversionless Berlekamp-Massey and Chien search, carrier recovery with
  pilot blending, slip repair and a lock detector normalized by the signal
  level, SNR estimator and max-log demapper to 6-bit LLRs. In frame lock,
  track and hold a header with saturated symbols is lost as a saturated SOF
  is, and after a lost header the next SOF is taken at any legal frame end
  within one symbol while misses are coasted up to `MISS`.
- 16 KB output buffer with pages, per-frame descriptors, per-carrier credits
  and terminator beats, AXI4-Stream with TDEST, TUSER and TLAST. The second
  beat of an 8PSK symbol split across a frame's last two beats is held until
  its carrier can take a page, so a credit of one page truncates no frame
  while the stream takes every beat.
- APB4 register file with shadow and active settings, restart with the plan
  check (400 MS/s of filtered samples and 128 Msym/s of symbols), counters,
  a level interrupt, and per-carrier loop status (frequency offset,
  symbol-rate correction, noise variance, equalizer main tap, and the last
  header result with its correction count and whether it is pending or
  confirmed, a header decoded to the reserved modulation included) read as
  one snapshot. The `THRESH` field resets to 12.
  `sw/sir_demod_regs.h` gives the register map to software.

One carrier runs end to end from the sample bus to the AXI4-Stream at 1, 10
and 50 Msym/s in pi/2-BPSK, QPSK and 8PSK with and without pilots, at every
roll-off including 0.05 at 50 Msym/s. Two-ray multipath, low-orbit frequency
and clock drift, a symbol-clock error with strobe skips every few symbols, a
clipping burst in track, a carrier that vanishes in mid-frame and a weak
carrier next to one 20 dB stronger are handled. Sixteen carriers run at once
with every carrier's stream identical to its stream alone
(`top_multi_isolation`), under restarts, output stalls and a carrier held
outside the plan, and in the full 16-carrier plan near 400 MS/s
(`top_multi_full_plan`). The implementation-loss target is missed by 8PSK
below the nominal input level, and a stream with long frames at `THRESH` 0
is not confirmed, as listed under Known issues.

## Results

The figures below were measured in this repository with the make target named
in each row. A row that names no design was measured on the current design.
"The design before the last merges" is the design with the timing loop per
roll-off, the pending-header rule, the correlator's energy-scaled threshold,
the deadline-scheduled job engine and the plan check at 128 Msym/s, but
without the 127-tap filter at roll-off 0.05, the top-level cover points and
the frame synchronizer's rule that frame flags go only on data symbols.

| Check | Result | Target |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang clean, waivers in `rtl/lint_waivers.vlt` with reasons, none inline | clean |
| `make elab` | no latch, loop, undriven or multiply driven net | clean |
| `make unit` | 12 unit testbenches, 0 failed checks, no case listed as a known issue (`.ci/run` on a clean clone) | all pass |
| `make test-top` | 96 top-level tests in the `.ci/run` on a clean clone: 93 passed, 3 failed as listed known issues with their listed outcomes (`top_acq_trials_subset`, `top_r28_long_frames_low_thresh`, `top_header_wait_sample_gaps`) | all pass |
| `make impl-loss` (`top_impl_loss_target_qpsk`) | QPSK, roll-off 0.35, 500 LSB rms: loss 0.20 dB (95% interval 0.15 to 0.24 dB, one sigma 0.024 dB), BER 1.26e-3 at Es/N0 9.80 dB, 1,360 errors in 1,081,344 bits (528 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk`) | 8PSK, roll-off 0.35, 500 LSB rms: loss 0.33 dB (95% interval 0.29 to 0.38 dB, one sigma 0.024 dB), BER 1.43e-3 at Es/N0 14.78 dB, 1,578 errors in 1,102,848 bits (359 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_qpsk_rolloff_0p05`) | QPSK, roll-off 0.05, 500 LSB rms: loss 0.21 dB (95% interval 0.16 to 0.26 dB, one sigma 0.024 dB), BER 1.28e-3 at Es/N0 9.80 dB, 1,385 errors in 1,081,344 bits (528 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rolloff_0p05`) | 8PSK, roll-off 0.05, 500 LSB rms: loss 0.37 dB (95% interval 0.32 to 0.41 dB, one sigma 0.025 dB), BER 1.48e-3 at Es/N0 14.78 dB, 1,638 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: **missed**, the upper end of the interval is above 0.4 dB | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rms250`) | 8PSK, roll-off 0.35, 250 LSB rms: loss 0.66 dB (95% interval 0.62 to 0.70 dB, one sigma 0.022 dB), BER 1.99e-3 at Es/N0 14.78 dB, 2,198 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: **missed** | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rms125`) | 8PSK, roll-off 0.35, 125 LSB rms (one of sixteen equal carriers at 500 LSB in all): loss 0.65 dB (95% interval 0.60 to 0.69 dB, one sigma 0.022 dB), BER 1.96e-3 at Es/N0 14.78 dB, 2,165 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: **missed** | at most 0.4 dB, upper end of the 95% interval included |
| `make test-top TOP_TESTS="top_impl_loss_qpsk top_impl_loss_8psk top_impl_loss_qpsk_rolloff_0p05 top_impl_loss_8psk_rolloff_0p05"` | smoke check of `make test`, which does not measure the target: one seed each, failing only when the loss at the BER two standard deviations low exceeds 0.4 dB. QPSK at roll-off 0.35: loss -0.05 dB (79 errors in 83,968 bits, one sigma 0.09 dB); 8PSK at 0.35: 0.26 dB (130 errors in 98,304 bits, 0.10 dB); QPSK at 0.05: 0.12 dB (97 errors in 83,968 bits, 0.09 dB); 8PSK at 0.05: 0.38 dB (147 errors in 98,304 bits, 0.09 dB); all pass | no loss above 0.4 dB at two standard deviations low |
| `make header-error-rate` | 11 failures in 3,294 headers, 0.33%, 95% upper bound 0.55%, on an earlier design (the test plan gives an older run, 26 in 3,293). A run on this release's design did not finish | at most 1% |
| `make acq-trials` | 196 of 200 trials by the requirement's rule (header of frame 0 or 1 decoded to the sent word and seen at the ports, no wrong header): 97 of 100 at roll-off 0.05 (trials 0, 46 and 112, offsets +7.3% to +10%, first detected at the SOF of frame 2) and 99 of 100 at 0.35 (trial 103, -9.1%). Measured at `THRESH` 12 on an earlier design of this release with the search filter and first dwell at roll-off 0.05, before its frame-sync, header-decoder, output-buffer and level-step changes; not run on the current design | at least 190 |
| `make test-top TOP_TESTS="top_noise_only_search +sir_probe"` | 10^5 symbol periods of noise at 50 Msym/s and `THRESH` 12: no detection (99,845 periods armed, 256 above half the threshold), no frame, so fewer than 0.5 false frames per hour at 50 Msym/s at the 95% bound (`doc/acquisition.rst`, section 5.3). Measured on the design at the start of this release, before its merges | no frame in the run |
| `make cycle-slips` | 10^6 data symbols of 8PSK at 12 dB (124 frames): no frame flagged with a slip, no rotated run, slip counter 0, 45,418 bit errors in 3,047,424 bits within the bound of 56,646. Measured on the design before the level-step register | no uncorrected slip |
| `make noise-search-long` | 10^6 symbol periods of noise at `THRESH` 12: 5 detections, 5 failed headers, no frame, on an earlier design. With `SIR_THRESH=8` on the merged design before the frame-sync octave rules: 243 failed headers, 9 corrected, no frame, no checker fired, 8.5 M clocks | no frame |
| `make probe-full-plan` | engine 0.970 outputs per busy clock; input buffer deepest 52 of 128 entries (carrier 0), symbol queue deepest 22 of 128 (carrier 0), every carrier bit-exact shared and alone. Measured on the design before the frame-sync rules of this release | within the sizes |
| `make test-model` | loop models within the test plan's bounds, timing loop per roll-off and gear (excursion and jitter, section 4.1 of the test plan) | bounds of the test plan |
| `make unit-timing` | integrator excursion and timing jitter at roll-offs 0.05 to 0.35, 2 to 3 samples per symbol, clean and at 4 dB, within the model's bounds; gear change by mode event bit-exact at its symbol; pull-in from a restart to 0.131 UI rms at roll-off 0.05 and 0.087 UI at 0.20 by on-time sample 255, level steps settled by samples 100 and 80; level steps of -1 for inputs of 9,600 and 16,000 per rail and -2 for 20,000 bring the output into its window; the fast start repeated on a return to search and on entry to reacquire, bit-exact (7,360 checks) | bounds of the test plan |
| `make unit-equalizer` | 44 cases: scripted tap shifts each way and twice in a row, every output equal to the testbench's window model with its sequence continuous; drifts of one symbol each way with one shift and 0 symbol errors in 22,997 outputs; a drift of two symbols whose second shift passes the range flags 69 outputs and pulses `EQ_RANGE` once; a shift past the range at offset -3 flagged once; a shift requested between a detection and its barrier release made at the barrier pair; a replacing barrier that extends the deferral | no slipped symbol within the range |
| `make unit-mixer` | NCO spurs 94.2 dB below the carrier | at least 66 dB |
| `make unit-filter` | 0.988 engine outputs per busy clock at the plan limit, no idle clock between bursts of different carriers or filters; the search filter at roll-off 0.05 within 0.045 of the RRC of roll-off 0.35 (570,223 checks) | no switch bubble |
| `make unit-frame_sync` | every carrier of seven plans with a header at once: longest header wait 38.4 of 48 symbol periods with two carriers at 53 Msym/s on one lane, 32.6 at the worst plan that the plan check accepts, 11.1 with sixteen at 8 Msym/s; with fifteen carriers searching noise at `THRESH` 0 beside one streaming carrier, 31.1 for the streaming carrier (379 detections on carrier 0) | below 48 |
| `make unit-header` | 9,500 header vectors from galois, weights 0 to 6, all 325 R3 patterns, 19,032 checks | bit-exact |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`), the longest, `acq_issue`, in 351 s in the `.ci/run` on two cores, and in 754 s beside other runs with the issue checker's correction | all pass |
| `make coverage` | 99.2% of RTL lines (5,705 of 5,752) and 98.5% of branches (2,591 of 2,631) of the unit testbenches, 706 lines of constant tables excluded with reasons; 98 of 99 cover points of the unit and top-level runs reached, the other one (`c_acq_overflow_to_search`) listed as a known issue with its reason (`.ci/run` on two cores) | 90%, every cover point reached or listed |
| `make coverage TOP_COV=line` | 99.4% of lines (5,456 of 5,488) and 99.2% of branches (5,723 of 5,767) merged over the 12 unit testbenches and all 70 top-level tests of `make test`, 706 lines of constant tables excluded with reasons (`dv/coverage/exclusions.txt`); 96 of 97 cover points reached, 1 listed. Measured on the design before the header-end, correlator-split, shared mode-receiver and level-step register changes of this release | 90% |
| `make mutants` | 34 rows of planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`), 31 joined: M01, M26 and M27 are retired because their lines were rewritten, and M34 is joined as an equivalence proof by eqy (`dv/mutants/M34.eqy`). In the `.ci/run` on two cores, 28 joined rows were killed, M34 was proved equivalent, and the 2 waived rows M07 and M17 survived as their reasons say | all killed, at most 2 waived |
| `make synth ABC_AREA=1` | block linked from the twelve unit netlists, slow corner before placement, with the earlier port delays of 900 ps: 1,704,309 cells, no negative slack, worst slack +276.2 ps between registers, +511.1 ps from ports and +786.4 ps to ports, on the design at the start of this release's latest work (commit a507732), before its merges (Area and timing) | 425 MHz, no negative slack |
| `make pnr-<run>` | 54 runs. The port budgets changed in this release, so every run must be laid out again. With the new budgets `header_dec`, `reset_sync` and `tim_mu` have met every check; `mix_cmul` met with the earlier budgets on the design at commit a507732 (Layout) | every run clean |

## Area and timing

Every unit is synthesized on its own with `make synth-unit-<unit>`, the unit
as the top and flattened, from `syn/config.mk` and `syn/sir_demod.sdc`
(425 MHz, 2,353 ps, 50 ps uncertainty, and the port budgets given under
Layout). `make synth-units` then maps the top level around the units
(`syn/top.tcl`, which adds only the reset synchronizer), links the twelve
unit netlists under it and times the whole block with `syn/sta.tcl`, so the
paths between units are timed as in the full design. Timing is the slow
corner (SS, RVT) before placement with ideal clocks. Both targets fail on
negative slack, and on a timing report without its result line. Recovery
and removal checks on the asynchronous reset pins are not timed here,
because before placement the synchronized reset is one unbuffered net with
the fanout of the block. They are timed where the reset tree exists, in
each layout run and in `make sta-block` (Layout). The area script of ABC is
used (`ABC_AREA=1`), because the flow's speed script took over 30 minutes
per unit.

With the port budgets of this release, `make synth-unit-regfile
ABC_AREA=1` gave 100,677 cells (13,753 flip-flops, 7 macros, 13,488 um^2)
and no negative slack: +1,140.3 ps from ports to registers, +410.9 ps from
registers to ports and +1,116.4 ps between registers. The other units have
not been synthesized with these budgets.

The figures below are from `make synth ABC_AREA=1` with the earlier port
delays (900 ps on every port) on the design at commit a507732, before the
merges of this release's latest work (saturated and lost headers, level
steps both ways, the held 8PSK tail, the reserved header result, the search
filter at roll-off 0.05). The units were synthesized three at a time beside
test runs. The current design has not been synthesized as a whole.

### Area per unit

The cells, flip-flops, RAM macros and area of each unit are listed in the
following table. The area includes the macros.

| Unit | Cells | Flip-flops | Macros | Area (um^2) |
|---|---:|---:|---:|---:|
| `regfile` | 100,677 | 13,753 | 7 | 13,488 |
| `mixer_bank` | 204,044 | 7,094 | 0 | 23,644 |
| `cic_bank` | 212,444 | 31,177 | 0 | 28,982 |
| `filter_engine` | 448,650 | 36,865 | 86 | 73,106 |
| `timing` | 111,108 | 13,179 | 0 | 14,681 |
| `acq_ctrl` | 58,410 | 7,432 | 16 | 11,899 |
| `equalizer` | 215,779 | 14,299 | 28 | 27,886 |
| `frame_sync` | 221,162 | 26,518 | 16 | 33,567 |
| `header_dec` | 3,666 | 632 | 0 | 630 |
| `carrier_rec` | 55,039 | 7,153 | 0 | 7,407 |
| `demapper` | 27,882 | 3,174 | 0 | 3,668 |
| `out_buf` | 45,448 | 6,981 | 16 | 10,572 |
| total | 1,704,309 | 168,257 | 169 | 249,528 |

The units sum to 1.70 million cells, against the plan's early estimate of
250,000 to 400,000 (no area target is set). The count depends on the mapping
script: with the speed script the mixer bank came to 154,948 cells and
19,226 um^2 (before its frequency register, 512 flip-flops fewer) and the
output buffer to 42,341 cells. The largest contributions are the filter
engine with its 127-tap RRC filter, the multipliers of the mixer bank (96 of
them, 32 for the NCO's first-order correction) and of the equalizer, the
frame synchronizer's two-lane job engine, and the flip-flops of the sixteen
CIC lanes (four 40-bit integrators and combs per rail, and an 8-pair FIFO
per lane).

The constant tables and the per-carrier state held in flip-flops of the
register file, mixer bank, CIC bank, header decoder and output buffer were
reviewed. The register file's shadow settings (16 x 320 bits) sit in a RAM
behind `sir_ram_1r1w`, one row per carrier. The following stay in
flip-flops:

- the active settings, because every unit reads its carriers' fields in the
  same clock;
- the statistics counters (16 x 8 x 32 bits), because up to eleven event
  sources update them in one clock;
- the CIC pair FIFOs (16 x 8 x 68 bits), because all sixteen lanes can push
  a pair in the same clock;
- the output buffer's 64 frame descriptors (2.2 kbit), which are looked up
  by carrier in the read stage every clock;
- the NCO quarter-wave tables (64 x 15 bits, two per lane), which are
  constant logic.

### Timing

The linked block meets 425 MHz before placement with no negative slack on
its 192,017 data endpoints. The worst path between registers has +276.2 ps,
from the carrier key of the filter engine's half-band context store
(`u_ctx_hb.key_car_q`) to the count of the RRC context store
(`u_ctx_rrc.cnt_q`). Ports have +511.1 ps (port to register,
`m_axis_tready` to the output buffer's `range_q`) and +786.4 ps (register
to port, the output RAM's read data to `m_axis_tlast`).

The worst path ending in each unit is listed in the following table. `make
synth-units` writes the ten worst endpoints of every unit to
`synth-top/timing.rpt` in the build folder.

| Unit | Worst slack (ps) | Start point | End point |
|---|---:|---|---|
| `regfile` | +890 | port `psel` | `shadow_car_q[0]` |
| `mixer_bank` | +1,353 | port `smp_valid` | `sat_s0` |
| `cic_bank` | +1,307 | `u_regfile/rf_restart_car[0]` | `order_q[376]` |
| `filter_engine` | +276 | `u_ctx_hb.key_car_q[2]` | `u_ctx_rrc.cnt_q[1]` |
| `timing` | +774 | `u_filter_engine/fe_tag[0]` | `step_q[239]` |
| `acq_ctrl` | +466 | `u_regfile/rf_restart_car[0]` | `u_queue.u_ram_flags.rd_data[0]` |
| `equalizer` | +536 | `u_acq_ctrl/u_issue.car_i1[1]` | `u_fb_ram.rd_data[5]` |
| `frame_sync` | +781 | `u_corr.u_detect.c6_car[1]` | `u_corr.u_detect.c7_limit[38]` |
| `header_dec` | +1,390 | `u_chien.roots[1]` | `hd_out_bits[16]` |
| `carrier_rec` | +985 | `u_pipeline.z_i_s6[10]` | `u_loop.err_s7[10]` |
| `demapper` | +1,051 | `u_regfile/rf_restart_car[3]` | `nv_q[136]` |
| `out_buf` | +511 | port `m_axis_tready` | `range_q` |

In a unit's own run the ports carried the earlier 900 ps delays, so three
units failed there on paths that start at a port and end in a register:
acq_ctrl (-147.1 ps), the equalizer (-375.6 ps) and the timing unit
(-2.6 ps). In the linked block these paths start at flip-flops of the
neighbouring units and meet. The current budgets give such paths 250 ps
more (1,653 ps), which covers acq_ctrl and the timing unit but would leave
the equalizer's path about 126 ps short, by this arithmetic and not by a
run.

## Layout

The block is laid out unit by unit at the full count of 16 carriers, from
`syn/config.mk` and `syn/sir_demod.sdc`, because the linked block of about
1.4 million cells is far larger than a 24 GB layout machine takes. A unit
past about 50,000 cells is laid out as its submodules, and a repeated block
(one NCO, one complex multiplier, one CIC lane, one rail of the Farrow
interpolator, one part of eight products of the RRC filter's MAC, one lane
of the RRC filter's pre-add, one multiplier slot of the equalizer FIR, one
slot of the equalizer tap update) is laid out once. The two lanes of the
frame-sync estimator differ in their `LANE` parameter, so each is laid
out. The arbiters, schedulers, context files with forwarding and output
muxes keep their full 16-carrier width. Each run has a config
`syn/pnr/<run>.mk`, which includes `syn/config.mk`, names the top module of
the run and cuts child instances out of it (`syn/pnr/evert.tcl`). A cut
instance is laid out in a run of its own, and its pins become ports of the
run with the unit's port delays. An output of the run that is wired
straight to inputs or constants (a settings bus passed on to a cut instance,
or a pin of one cut instance wired to a pin of another) holds no logic of
the run, so it is removed, with any input left without a load, and the
connection is left to the level above. Without this rule the
filter engine's cut-out runs had up to 28,000 port bits, most of them three
copies of the 5,120-bit settings bus, and a die sized to its pins with the
cells packed into one corner did not route. The runs are mapped with the ABC
area script, as in `make synth`, and a die with thousands of ports is sized
by `syn/pnr/die_area.py` to fit its pins. The clock pin is placed first,
alone at the middle of the bottom edge, and no other pin is placed within
1.5 um of it on that edge (`syn/pnr/clock_pin.tcl`), because the router left
the clock pin of `fe_sched` too close to its neighbours on M4 when all pins
were one track apart.

Every run is timed at 425 MHz with 50 ps of clock uncertainty for setup and
hold, at the WC and BC corners, with the port budgets of the following
table. A path cut between two runs is timed in part by each, so the budgets
are set by two rules. The maximum output delay of the sending run and the
maximum input delay of the receiving run must sum to at least the period
less the uncertainty (2,303 ps), and the minimum input delay of the
receiving run must not exceed the uncertainty less the sending run's
minimum output delay, which is the earliest change that the sender's hold
check allows at its port. The budgets are stated once, in
`syn/sir_demod.sdc`.

| Budget | Value (ps) | Reason |
|---|---:|---|
| register to output port of the sending run | 600 | clock latency, clock to output and output buffers, with room for a multiplexer |
| net between two runs | 50 | no run contains it |
| maximum input delay | 650 | the two above |
| maximum output delay | 1,703 | period less uncertainty less 600 |
| minimum output delay | 0 | the port changes no earlier than 50 ps after the edge |
| minimum input delay | 50 | uncertainty less the minimum output delay |

A cut path therefore has 600 ps on the sending side and 1,653 ps on the
receiving side. The maximum delays sum to 2,353 ps, 50 ps more than the
rule needs, and the minimum input delay equals the earliest change that the
sender allows. A path from an input to an output of one run gets no time at
all and fails in its run, because it can be the middle of a chain of runs
whose parts would each meet. The block's own ports get the same budgets. In
a unit run the reset input is the synchronized reset, so recovery and
removal are timed against these budgets, and at the top level the
asynchronous reset is a false path.

Hold is repaired to 45 ps on global-route parasitics, because the extraction after detailed routing lowers
hold at BC by up to about 25 ps and the flow does not repair timing after
detailed routing. The limit on buffers inserted by timing repair is raised to
60% of the instances (`syn/pnr/repair.tcl`), because most
register-to-register paths with no logic between them need a hold buffer at
50 ps uncertainty, and to 100% in `fe_ctx_hb`, where every data pin of the
context macros holds 50 ps past the clock. Repair that stops at the limit is
started once more, because `fe_ctx_hb` needs more hold buffers than one call
of the repair may insert (10,546 in its clock-tree step, 8,024 of them in the
first call).

The runs are listed in the following table with their size after the flow's
synthesis (`make pnr-synth-<run>`) and the state of their layout. Sizes
marked * were taken on the current design, the others on the design before
the 127-tap filter.

| Run | Unit | Top module | Cut out | Cells | Layout |
|---|---|---|---|---:|---|
| `fe_ctx_hb` | `filter_engine` | `sir_fe_ctx` (`u_ctx_hb`) |  | 4,889 * | met (with the engine's own logic) |
| `fe_top` | `filter_engine` | `sir_filter_engine` | all nine children | 284 * | not laid out |
| `tim_top` | `timing` | `sir_timing` | `u_farrow_i`, `u_farrow_q`, `u_gain`, `u_loop`, `u_mu` | 46,274 * | held |
| `fs_corr` | `frame_sync` | `sir_fs_corr` | `u_window`, `u_detect` | 16,921 * | held |
| `fs_corr_window` | `frame_sync` | `sir_fs_corr_window` |  | 30,720 * | held |
| `fs_corr_detect` | `frame_sync` | `sir_fs_corr_detect` |  | 17,391 * | held |
| `acq_ctrl` | `acq_ctrl` | `sir_acq_ctrl` |  | 49,422 | held |
| `out_buf` | `out_buf` | `sir_out_buf` |  | 41,856 | not laid out |
| `eq_top` | `equalizer` | `sir_equalizer` | `u_fir`, `u_tapupd`, `u_error`, `u_centre` | 44,957 * | held |
| `fe_ctx_rrc` | `filter_engine` | `sir_fe_ctx` (`u_ctx_rrc`) |  | 30,470 * (with the engine's own logic) | running (with the engine's own logic) |
| `fe_ctx_comp` | `filter_engine` | `sir_fe_ctx` (`u_ctx_comp`) |  | 24,898 * (with the engine's own logic) | running (with the engine's own logic) |
| `fe_sched` | `filter_engine` | `sir_fe_sched` |  | 2,465 | met |
| `fe_comp` | `filter_engine` | `sir_fe_comp` |  | 27,040 | not laid out |
| `fe_halfband` | `filter_engine` | `sir_fe_halfband` |  | 16,712 | met |
| `fe_rrc` | `filter_engine` | `sir_fe_rrc` | `u_fold`, `u_mac` | 7,934 * | not laid out |
| `fe_rrc_fold` | `filter_engine` | `sir_fe_fold` (127 taps) | `u_window`, `*.u_pre` | 132 * | met |
| `fe_rrc_window` | `filter_engine` | `sir_fe_fold_window` (127 taps) |  | 22,088 * | not laid out |
| `fe_rrc_pre` | `filter_engine` | `sir_fe_fold_pre` (127 taps) |  | 15,140 * | met |
| `fe_rrc_mac` | `filter_engine` | `sir_fe_mac` (RRC instance) | `*.u_part` | 9,389 * | not laid out |
| `fe_mac_part` | `filter_engine` | `sir_fe_mac_part` |  | 31,381 * | stopped in detailed routing (first attempt) |
| `fe_coef` | `filter_engine` | `sir_fe_coef` |  | 20,777 | not laid out |
| `fe_inbuf` | `filter_engine` | `sir_fe_inbuf` |  | 6,263 | not laid out |
| `tim_loop` | `timing` | `sir_timing_loop` |  | 27,174 | held |
| `tim_farrow` | `timing` | `sir_timing_farrow` |  | 19,351 | met |
| `tim_gain` | `timing` | `sir_timing_gain` |  | 5,129 | met |
| `tim_mu` | `timing` | `sir_timing_mu` |  | 8,955 | met |
| `fs_top` | `frame_sync` | `sir_frame_sync` | `u_corr`, `u_est` | 25,945 * | held |
| `fs_lane` | `frame_sync` | `sir_fs_lane` (lane 0) | `u_jobs`, `u_derot` | 39,884 * | held |
| `fs_lane1` | `frame_sync` | `sir_fs_lane` (lane 1) | `u_jobs`, `u_derot` | not sized | held |
| `fs_jobs` | `frame_sync` | `sir_fs_jobs` (lane 0) |  | 18,351 | held |
| `fs_jobs1` | `frame_sync` | `sir_fs_jobs` (lane 1) |  | not sized | held |
| `fs_derot` | `frame_sync` | `sir_fs_derot` |  | 13,693 | met |
| `fs_est` | `frame_sync` | `sir_fs_est` | `g_lane*` | 18,986 * | held |
| `eq_fir` | `equalizer` | `sir_eq_fir` | `*.u_tap` | 4,443 * | met |
| `eq_fir_tap` | `equalizer` | `sir_eq_fir_tap` |  | 16,321 * | held |
| `eq_tapupd` | `equalizer` | `sir_eq_tapupd` | `*.u_slot` | 1,183 * | met |
| `eq_tapupd_slot` | `equalizer` | `sir_eq_tapupd_slot` |  | 16,140 * | held |
| `eq_error` | `equalizer` | `sir_eq_error` |  | 25,656 | held |
| `eq_centre` | `equalizer` | `sir_eq_centre` |  | 25,116 * | held |
| `cr_top` | `carrier_rec` | `sir_carrier_rec` | `u_blend`, `u_derotate` | 33,747 * | not laid out |
| `cr_blend` | `carrier_rec` | `sir_cr_blend` |  | 12,630 | not laid out |
| `cr_derotate` | `carrier_rec` | `sir_cr_derotate` |  | 15,390 | met |
| `rf_top` | `regfile` | `sir_regfile` | `u_plan`, `u_stats`, `u_loop` | 48,878 (before `u_loop` was cut out) | held |
| `rf_loop` | `regfile` | `sir_rf_loop` |  | not sized | held |
| `rf_stats` | `regfile` | `sir_rf_stats` |  | 30,527 | not laid out |
| `rf_plan` | `regfile` | `sir_rf_plan` |  | 13,397 * | met |
| `demapper` | `demapper` | `sir_demapper` |  | 27,842 | not laid out |
| `cic_top` | `cic_bank` | `sir_cic_bank` | `g_lane*` | 5,320 * | not laid out |
| `cic_lane` | `cic_bank` | `sir_cic` |  | 16,995 | not laid out |
| `mix_top` | `mixer_bank` | `sir_mixer_bank` | `g_lane*` | 3,553 * | met |
| `mix_nco` | `mixer_bank` | `sir_nco` |  | 6,364 | not laid out |
| `mix_cmul` | `mixer_bank` | `sir_cmul` |  | 10,889 | not laid out |
| `header_dec` | `header_dec` | `sir_header_dec` |  | 3,666 | met |
| `reset_sync` | `top level` | `sir_reset_sync` |  | 5 | met |

A run marked held belongs to the acquisition controller, the frame
synchronizer, the equalizer, the timing unit or the register file, whose RTL
is being changed in this release, and it is laid out on the changed design.
A run marked not laid out has not been started, because only two or three
runs fit in the memory of the machine beside the other builds. Each run gets
at most two attempts, and a run that misses gets one fix to its config, or
a change to its RTL, before the second.

The runs in the following table have finished, each from `make pnr-<run>`
with the hold margin of 45 ps and the earlier port delays (900 ps maximum on
every port, 250 ps minimum on inputs and 60 ps on outputs), which did not
keep the sums of the two rules above (slack in ps, cells after layout
without fill and tap cells). They must be laid out again with the current
budgets before `make sta-block` can use them.

| Run | Cells | WC setup | WC hold | BC setup | BC hold | Router violations | Result |
|---|---:|---:|---:|---:|---:|---:|---|
| `header_dec` | 5,992 | +1,109.9 | +62.1 | +1,261.4 | +41.5 | 0 | met |
| `tim_mu` | 9,110 | +808.5 | +104.8 | +1,169.3 | +42.0 | 0 | met |
| `fe_sched` | 8,176 | +49.7 | +85.3 | +296.9 | +37.0 | 0 | met |
| `fs_derot` | 18,522 | +150.9 | +66.5 | +341.4 | +38.9 | 0 | met |
| `mix_top` | 6,229 | +258.8 | +53.8 | +395.4 | +41.2 | 0 | met |
| `tim_gain` | 7,912 | +295.2 | +61.6 | +888.0 | +41.9 | 0 | met |
| `tim_farrow` | 20,622 | +469.2 | +79.1 | +998.8 | +38.4 | 0 | met |
| `fe_halfband` | 23,900 | +88.3 | +87.3 | +266.9 | +40.1 | 0 | met |
| `fe_rrc_pre` | 22,142 | +689.4 | +107.0 | +1,068.3 | +45.4 | 0 | met |
| `cr_derotate` | 15,517 | +949.6 | +79.4 | +1,194.9 | +39.3 | 0 | met |
| `fe_rrc_fold` | 319 | +268.3 | +120.9 | +396.5 | +41.3 | 0 | met |
| `eq_tapupd` | 2,586 | +134.2 | +69.0 | +307.7 | +46.9 | 0 | met |
| `eq_fir` | 4,957 | +1,003.1 | +112.8 | +1,224.3 | +41.3 | 0 | met |
| `reset_sync` | 18 | +1,195.9 | +165.6 | +1,306.1 | +50.7 | 0 | met |
| `rf_plan` | 18,268 | +803.7 | +85.0 | +1,130.8 | +39.2 | 0 | met |
| `fe_ctx_hb` | 15,744 | +151.4 | +65.6 | +343.7 | +38.2 | 0 | met |

The four runs from `fe_rrc_fold` to `reset_sync` in the table above were
laid out from the design at the start of this release's work, and the top
modules of those runs are unchanged since. `rf_plan` met on its first
attempt and `fe_ctx_hb` on its second, both on the current design. The first run of `reset_sync` stopped at
the floorplan, because its config sets the die by size while the shared
config also sets a utilization, and it met once the utilization was cleared
in its config.

The runs in the following table were laid out again with the current
budgets (`make pnr-<run>`, slack in ps). The setup slack of `header_dec` at
WC is now set by its registered outputs, which have 600 ps.

| Run | Cells | WC setup | WC hold | BC setup | BC hold | Router violations | Result |
|---|---:|---:|---:|---:|---:|---:|---|
| `header_dec` | 6,414 | +292.4 | +124.0 | +453.9 | +40.7 | 0 | met |
| `reset_sync` | 18 | +392.9 | +142.6 | +503.1 | +42.4 | 0 | met |
| `tim_mu` | 9,483 | +361.3 | +143.0 | +480.7 | +40.2 | 0 | met |

`make sta-block BLOCK_TOP=sir_header_dec` timed that run alone from its
routed netlist and extraction and gave the same setup and hold slack, with
recovery +1,463.3 ps and removal +146.5 ps at WC, and +1,568.1 ps and
+66.4 ps at BC. `make sta-block BLOCK_TOP=sir_timing_mu` gave the same
setup and hold slack as the run, which has no flip-flop with a reset.
Timed alone, `sir_reset_sync` fails in `make sta-block`, because its reset
input is a false path and no recovery check is left.

The first run of `fe_sched` (8,196 cells) had two router violations, metal
spacing on M4 at the die edge between the clock pin and its neighbours of
the 5,120-bit settings bus, and it met with the clock pin placed alone.

The first layout of `mix_top` (6,312 cells), before the clock-pin rule, had
two router violations of the same kind as the first run of `fe_sched`, and it
met with the clock pin placed alone. The first layout of `tim_gain` (7,931
cells) missed setup by 157 ps at WC on a combinational path from the input
`out_car_s13` through the gain selection to the output `gain_i_s13`. The
level-step output is now registered, so the timing unit's output leaves one
clock later, and the second layout met.

The first layout of `fs_derot` (18,307 cells) missed setup by 4.5 ps at WC
on a combinational path from the input `iss_slot_q` through an adder to the
output `st_rd_addr`, which got only the 503 ps left by the earlier 900 ps input and
output delays and the 50 ps uncertainty. The derotator now sums each slot's
store address one clock ahead, from the slot registers, so the address
leaves through a multiplexer only, and the second layout met.

`make pnr-fs_jobs` had no setup violation after global routing and was
stopped in detailed routing when the machine ran out of memory (the router
at about 7 GB beside other runs), so it has no result. An earlier run of
`make pnr-cic_top` was stopped in detailed placement and has no result
either.

`make pnr-fe_ctx_hb` has 1,500 port bits and 5,084 cells after synthesis
(20,733 before the feedthrough rule). A run on a slightly earlier design
(1,498 port bits, 5,041 cells) had no overflow in global routing and met
hold at 45 ps after the clock-tree step, but detailed routing had 1,104
violations after its first iteration and the run did not finish. The first
run on the current design stopped in the clock-tree step. Repair inserted
9,356 hold buffers (8,130 in its first call), and detailed placement then
failed on seven cells, six of them input buffers, because the 15 context
macros with their halos take 3,145 of the 5,975 um^2 of core at 40%
utilization. The second run has the core at 30% utilization
(`syn/pnr/fe_ctx_hb.mk`, 7,958 um^2), and it met. Its clock-tree step
inserted 8,513 hold buffers and ended with hold met at 45 ps, and its
global route had no overflow. Detailed routing took 1 h 56 min on 2 cores
at a peak of 5.4 GB, from 3,502 violations after its first iteration
through 727, 533 and 12 to none after its fifth.

The first run of `make pnr-fe_ctx_rrc` has 8,238 port bits and 30,470
cells after synthesis, in a core of 19,418 um^2 sized from its cells. The
macros of the RRC context file need hold buffers on every data pin, as in
`fe_ctx_hb`, and its clock-tree step inserted 34,612 of them (24,810 in its
first call), which took the run to 74,089 cells, with hold met at 45 ps and
+325.9 ps of setup slack. Its global route did not converge. After 5, 10,
15 and 20 extra iterations 1,956, 1,758, 1,781 and 1,862 global-routing
cells still overflowed, mostly with the context buses between the RRC filter's
ports and the macros, and the run was stopped in that step. The second run
has the core at 25% utilization and places the cells at a density of 0.35
(`syn/pnr/fe_ctx_rrc.mk`), to leave room for the hold buffers. At the
last update of this section it was in the clock-tree step. At about 74,000
cells its detailed router can need more memory than the machine has beside
other runs. The first run of `make pnr-fe_mac_part` (31,381 cells after
synthesis) ended its global route with +298.0 ps of clock slack and was
stopped in detailed routing after about an hour with no progress at the
lowest priority, so it has no result. The first run of `fe_ctx_comp` was
in the clock-tree step.
The config of `fe_ctx_comp` sets a core utilization of 30% for the same
reason as in `fe_ctx_hb`.

With the earlier hold margin of 20 ps, `make pnr-header_dec` ended at
-2.9 ps hold at BC. Before their split, the RRC filter's fold had 60,963 cells and
the equalizer tap update 70,511. The fold is now split into its delay line
(`sir_fe_fold_window`) and one pre-add per lane (`sir_fe_fold_pre`), and the
tap update into its four slots (`sir_eq_tapupd_slot`). The correlator
(`fs_corr`, 51,805 cells) is split into its front, its lag window
(`sir_fs_corr_window`) and its detector (`sir_fs_corr_detect`), which sum
to about 65,000 cells because logic is no longer optimised across the cuts.
A run needs up to about 15 GB and up to several hours on 2 cores, so `make
pnr` is not run in CI.

### Timing of the assembled block

`make sta-block` times the block as a whole from the layout runs. The RTL
is elaborated with its hierarchy (`syn/block.py`), and every instance that a
run lays out takes that run's routed netlist. A run that cuts instances
out becomes a wrapper around its own netlist, with the cut instances and the
nets that the feedthrough rule left to the level above. The routed netlists
are linked under the top level, each run's extraction is read under every
instance that the run stands for, and `syn/sta_block.tcl` times the block
with propagated clocks at WC and BC for setup, hold, recovery and removal.
The reset tree is timed from the synchronizer's flip-flop through the nets
of the top level to the buffered reset tree inside every run. The nets of
the top level between the runs are not laid out, so they carry pin loads
only and no buffers, and the clock reaches every run's clock pin at the
same time. `make sta-block BLOCK_TOP=<module>` times one unit or run in the
same way.

The target fails on a missing routed netlist or extraction, on an instance
laid out by no run or by several, on a run port that matches no pin, on
instances of one run that elaborate differently, on a check without a
constrained path, and on negative slack. It cannot pass until every run has
been laid out again with the current budgets and has met, and on the
current build folder it stops before timing with the results of the runs
missing. Where several runs lay out one module with other parameters (the
three context files of the filter engine, and the two lanes of the
frame-sync estimator with their job slots), each run names the instance
paths it stands for in its config (`SIR_PNR_INSTANCE`). The parameters that
a run's top was laid out with are not compared with those of its
instances, because the frontend names and orders cells differently in
another elaboration. The pins of every instance of a run are compared with
the ports of its netlist, and instances of one run are compared with each
other.

### Gate level

The whole block netlist is too large for the simulators here: Icarus was
stopped at 15.6 GB while it still elaborated it, and Verilator took over 5
minutes and 2 GB on an 81,000-cell unit before any C++ was compiled. `make
gate-x` is therefore run on the units that drive the control outputs (`make
gate-x-units`), and `make gate-sim` runs unit netlists under their unit
testbenches, with `syn/models/sir_asap7_seq.v` for the sequential cells
because Verilator does not schedule the PDK's flip-flop primitives as
registers. On the netlists of the design before the changes of this
release, the header decoder passed its 19,032 checks and carrier recovery
its 36, and from unknown state the register file had PREADY, PSLVERR and irq
known from the second clock. The output buffer's TLAST was unknown from
reset until the first read of its data RAM. TLAST is now held low while
TVALID is low, and on the current design (`make synth-unit-out_buf
ABC_AREA=1`, 41,703 cells) `make gate-x-out_buf` printed TVALID and TLAST
known from the first clock to the end of its 79 clocks.

## Known issues

The failing tests run in every `make test` and are listed in
`dv/tests/known_issues.txt`, each with the outcome its failure must show
and its reason, together with the cover points that no test of `make test`
reaches and the weaknesses that no test shows. A listed test that fails in
any other way fails the run. In short:

- `top_acq_trials_subset` passes 2 of its 3 trials. Trial 0 (+10% at
  50 Msym/s, roll-off 0.05) detects no SOF before that of frame 2, although
  the search filter at roll-off 0.05 (the RRC of roll-off 0.35) takes over
  288 symbols before the SOF of frame 1. `make acq-trials` passed 196 of
  200 (97 of 100 at roll-off 0.05, 99 of 100 at 0.35) on an earlier design
  of this release, before its frame-sync, header-decoder, output-buffer and
  level-step changes, and has not been run on the current design.
- The implementation-loss target is missed by 8PSK at 125 and 250 LSB rms
  (0.65 and 0.66 dB) and, by the upper end of its 95% interval, by 8PSK at
  roll-off 0.05 (0.37 dB, up to 0.41 dB), in `make impl-loss` on the design
  at commit a507732. The equalizer's leakage acts at a fixed rate while its
  LMS step grows with the input power, so its gain falls short of its unit
  at lower levels (0.82 of it at 150 LSB rms). With `EQ_LEAK` at 14 instead
  of the test plan's 12, three seeds of 30 frames each gave 0.09 to 0.18 dB
  at 250 LSB rms on a copy of the tree. The setting was not changed,
  because the multipath and noise tests have not been run with it.
- At `THRESH` 0 the stream with long frames is never confirmed
  (`top_r28_long_frames_low_thresh`), and the cause is not traced.
  `top_multi_full_plan_thresh8` and `top_multi_full_plan_thresh6` (long)
  have not been run on this design.
- The frame delivered in reacquire after a short outage with its data half
  a symbol off was not reproduced (27 seeds at 150 to 500 LSB rms and 20 to
  30 dB, `top_impair_reacquire_short_outage`, and the 110 runs of
  `top_impair_reacquire_timing_jump`, `top_impair_reacquire_levels` and
  `top_impair_reacquire_sweep`, with the timing moved by up to 0.75 symbol
  on the return, 150 to 1,000 LSB rms and roll-offs 0.35 and 0.05). The
  warm-up and pull-in now restart on entry to reacquire, and no rule keeps
  a frame sampled off its symbol timing from being delivered.
- After a lost header in lock the flywheel coasts on the last decoded
  length, so when the lost frame was longer, a coasted header lies in its
  data and can decode by chance to a false frame length. In reacquire a
  header with saturated symbols is still decoded, as in search and
  acquire.
- The header-wait budget counts pairs written, so whether a wait ends by
  its release can depend on the timing of the carrier's samples
  (`top_header_wait_sample_gaps`), and the frame synchronizer and the
  acquisition controller can then disagree on a confirming frame. The
  issue proof (`acq_issue`) ends a wait after 48 pairs written, not by
  the budget, so the budget is checked in simulation only.
- An equalizer tap shift made at the write-back of pair B - 35, B being the
  barrier pair, is not deferred, so header symbols 0 and 1 of that frame
  can be equalized with the taps before the shift. Before a carrier's first
  barrier a shift moves the taps alone, so an output symbol in search can
  be dropped or repeated.
- `HDR_STATUS` tells a reserved-modulation failure from other failures by
  the age of the carrier's last decoder result, so a failure without a
  result of its own within 31 clocks of a dropped reserved-modulation
  result reads `RESULT` 3 instead of 2. No test produces this case.
- The timing detector's gain varies by at most 1.11 times over 24 dB of
  level (`make unit-timing`). The Gardner column sits 6% below the former
  gain at the nominal level to keep the model's excursion bound at roll-off
  0.35.
- `make header-error-rate`, `make cycle-slips`, `make probe-full-plan`,
  `make noise-search-long`, the noise-only probe and `make coverage
  TOP_COV=line` were measured on earlier designs, as their rows say, and
  `make impl-loss` on the design at commit a507732.
- `.ci/run` limited to two cores took 88 minutes of wall time and 140
  minutes of processor time on an earlier design, against about an hour and
  120 minutes, and has not been run on two cores since.
- The current design has not been synthesized as a whole. `make synth
  ABC_AREA=1` met 425 MHz before placement on the design at commit a507732
  with the earlier port delays. With the current budgets the equalizer's
  worst path from its inputs (-375.6 ps in its own run with the earlier
  delays) would be about 126 ps short, by arithmetic and not by a run.
- The port budgets changed in this release, so every layout run must be
  laid out again. `header_dec`, `reset_sync` and `tim_mu` have met with the
  new budgets. `make sta-block` cannot pass until every run has met.
- The top level `sir_demod.v` has 665 lines that are neither blank nor
  comments, past the house limit of about 600. They are the wire
  declarations and port maps of its 13 instances, with three assigns and
  no other logic, so the file was left whole.
- The whole netlist is too large for gate-level simulation here, so
  `make gate-sim` and `make gate-x-units` run on unit netlists.
