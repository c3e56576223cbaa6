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
| `doc/` | specification (`interface.rst` first), unit documents, implementation report (`implementation.rst`), test plan, design review |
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
machine, beside a layout run, passed in 2,272 s (38 minutes) of wall time
and 187 minutes of processor time (10,893 s user, 336 s system): packages
and Python 18 s, lint and elaboration 32 s, unit builds 264 s, tests and
coverage 1,212 s, the planted faults 774 s beside them and the proofs
746 s. The same run on a
clean clone of commit 91b7b90 limited to two cores (`taskset -c 6,7`, with
other work on the other six) passed in 6,007 s (100 minutes) and 193
minutes of processor time: unit builds 481 s, tests and coverage 5,013 s,
the planted faults 3,759 s beside them and the proofs 463 s. Verilator 5.052, Yosys
with `read_slang`, slang, SymbiYosys, eqy, ccache and Python 3 with galois,
NumPy and SciPy are required. The make targets are listed in the following table.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench, the model self-tests, then the top-level suite |
| `make unit-<name>` | one unit testbench (`mixer`, `cic`, `filter`, ...) |
| `make test-top` | 123 top-level tests in the `.ci/run` on a clean clone of the merged design (2,315 s, 8 cores, beside a layout run): 117 passed, 6 failed as listed known issues with their listed outcomes (`top_acq_trials_subset`, `top_r28_long_frames_low_thresh`, `top_coast_same_length`, `top_eq_shift_near_header`, `top_loops_reacquire_timing_move_seeds`, `top_return_timing_move_miss0`) | all pass |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on its own copy of the tree, and the equivalence proof of a row that no test can kill |
| `make formal` | the SymbiYosys proofs of `doc/verification.rst` |
| `make coverage` | 99.2% of RTL lines (5,973 of 6,024) and 98.4% of branches (2,690 of 2,735) of the unit testbenches, 706 lines of constant tables excluded with reasons; 100 of 101 cover points of the unit and top-level runs reached, the other one (`c_acq_overflow_to_search`) listed as a known issue with its reason (`.ci/run` on a clean clone) | 90%, every cover point reached or listed |
| `make synth` | every unit synthesized on its own with the ABC area script, also after one has missed, then the block linked from the unit netlists and a mapped top level, area per unit and slow-corner timing of the whole block; fails unless every unit and the block met (`make synth-units` stops at the first miss) |
| `make synth-unit-<unit>` | one unit (`regfile`, `mixer_bank`, `cic_bank`, ...) as the top, flattened, with the same config and SDC, its area and slow-corner timing |
| `make pnr` | every layout run of `syn/pnr/runs.mk` through the OpenROAD flow, one after the other on every core, also after one has failed, then `make pnr-report`, which fails unless every run has a result and met (`doc/implementation.rst`, section 3) |
| `make pnr-<run>`, `make pnr-report` | one layout run; the one-line summary of every run, which fails on a missing report, negative slack, a router violation or an unrouted net |
| `make pnr-screen-<run>` | a run's synthesized netlist timed with its SDC and ideal clocks before layout, worst slack of each port path group and the paths from inputs to outputs |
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
(`top_multi_full_plan`). A stream with long frames at `THRESH` 0 is not
confirmed, as listed under Known issues.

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
| `make test-top` | 118 top-level tests in the `.ci/run` on a clean clone of the merged design: 113 passed, 5 failed as listed known issues with their listed outcomes (`top_acq_trials_subset`, `top_r28_long_frames_low_thresh`, `top_coast_same_length`, `top_eq_shift_near_header`, `top_loops_reacquire_timing_move_seeds`) | all pass |
| `make impl-loss` (`top_impl_loss_target_qpsk`) | QPSK, roll-off 0.35, 500 LSB rms: loss 0.17 dB (95% interval 0.12 to 0.21 dB, one sigma 0.024 dB), BER 1.21e-3 at Es/N0 9.80 dB, 1,313 errors in 1,081,344 bits (528 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk`) | 8PSK, roll-off 0.35, 500 LSB rms: loss 0.26 dB (95% interval 0.21 to 0.31 dB, one sigma 0.025 dB), BER 1.32e-3 at Es/N0 14.78 dB, 1,460 errors in 1,102,848 bits (359 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_qpsk_rolloff_0p05`) | QPSK, roll-off 0.05, 500 LSB rms: loss 0.17 dB (95% interval 0.12 to 0.22 dB, one sigma 0.024 dB), BER 1.22e-3 at Es/N0 9.80 dB, 1,320 errors in 1,081,344 bits (528 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rolloff_0p05`) | 8PSK, roll-off 0.05, 500 LSB rms: loss 0.26 dB (95% interval 0.21 to 0.31 dB, one sigma 0.025 dB), BER 1.33e-3 at Es/N0 14.78 dB, 1,468 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rms250`) | 8PSK, roll-off 0.35, 250 LSB rms: loss 0.26 dB (95% interval 0.21 to 0.31 dB, one sigma 0.025 dB), BER 1.32e-3 at Es/N0 14.78 dB, 1,464 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make impl-loss` (`top_impl_loss_target_8psk_rms125`) | 8PSK, roll-off 0.35, 125 LSB rms (one of sixteen equal carriers at 500 LSB in all): loss 0.25 dB (95% interval 0.20 to 0.29 dB, one sigma 0.025 dB), BER 1.31e-3 at Es/N0 14.78 dB, 1,445 errors in 1,105,920 bits (360 frames of 6 seeds), 1% offset, +100 ppm, 50 Msym/s: met | at most 0.4 dB, upper end of the 95% interval included |
| `make test-top TOP_TESTS="top_impl_loss_qpsk top_impl_loss_8psk top_impl_loss_qpsk_rolloff_0p05 top_impl_loss_8psk_rolloff_0p05"` | smoke check of `make test`, which does not measure the target: one seed each, failing only when the loss at the BER two standard deviations low exceeds 0.4 dB. QPSK at roll-off 0.35: loss -0.05 dB (79 errors in 83,968 bits, one sigma 0.09 dB); 8PSK at 0.35: 0.26 dB (130 errors in 98,304 bits, 0.10 dB); QPSK at 0.05: 0.12 dB (97 errors in 83,968 bits, 0.09 dB); 8PSK at 0.05: 0.38 dB (147 errors in 98,304 bits, 0.09 dB); all pass | no loss above 0.4 dB at two standard deviations low |
| `make header-error-rate` | 11 failures in 3,297 headers, 0.33%, 95% upper bound 0.55%, on the design at commit d3cc8c6, before the frame synchronizer's header port register | at most 1% |
| `make acq-trials` | 195 of 200 trials by the requirement's rule (header of frame 0 or 1 decoded to the sent word and seen at the ports, no wrong header), 97.5% (95% interval 94.3% to 99.2%): 96 of 100 at roll-off 0.05 (90.1% to 98.9%) and 99 of 100 at 0.35 (94.6% to 99.97%). Trials 0, 46 and 112 (roll-off 0.05, 21.8 to 50 Msym/s, offsets +7.3% to +10%) and 103 (roll-off 0.35, 28.9 Msym/s, -9.1%) show neither header and are confirmed from frame 2 on. Trial 180 (roll-off 0.05, 28.9 Msym/s, -0.9%) shows frame 0's header and is confirmed by frame 1, but `HDR_STATUS` also shows a header that was never sent (0x1c543), which is not delivered. 154 trials are confirmed by the second frame. Measured at `THRESH` 12 on the design at commit 7b8b1e2 with `LONG_JOBS=2` (3,277 s on a shared machine), with the same failing trials as on 15f6e2d. The merged design differs from it in coasted frames only, which acquisition does not reach, and was not measured | at least 190 |
| `make test-top TOP_TESTS="top_noise_only_search +sir_probe"` | 10^5 symbol periods of noise at 50 Msym/s and `THRESH` 12: no detection (99,845 periods armed, 256 above half the threshold), no frame, so fewer than 0.5 false frames per hour at 50 Msym/s at the 95% bound (`doc/acquisition.rst`, section 5.3). Measured on the design at the start of this release, before its merges | no frame in the run |
| `make cycle-slips` | 1,015,808 data symbols of 8PSK at 12 dB in 124 frames: no frame flagged with a slip, no rotated run, slip counter 0, 43,918 bit errors in 3,047,424 bits within the bound of 56,646. Measured on the design at commit 7b8b1e2 (903 s) | no uncorrected slip |
| `make noise-search-long` | 10^6 symbol periods of noise at `THRESH` 12: 2 detections, 2 failed headers, no decoded false header, no frame, on the design at commit 15f6e2d (828 s). With `SIR_THRESH=8` on the merged design before the frame-sync octave rules: 243 failed headers, 9 corrected, no frame, no checker fired, 8.5 M clocks | no frame |
| `make probe-full-plan` | engine 0.970 outputs per busy clock (634,083 in 653,812); input buffer deepest 52 of 128 entries (carrier 0), symbol queue deepest 22 of 128 (carrier 0), no overflow or truncation, every carrier's alone run a prefix of the shared run and 0 bit errors. Measured on the design at commit 15f6e2d with `LONG_JOBS=2` (624 s) | within the sizes |
| `make test-model` | loop models within the test plan's bounds, timing loop per roll-off and gear (excursion and jitter, section 4.1 of the test plan) | bounds of the test plan |
| `make unit-timing` | integrator excursion and timing jitter at roll-offs 0.05 to 0.35, 2 to 3 samples per symbol, clean and at 4 dB, within the model's bounds; gear change by mode event bit-exact at its symbol; pull-in from a restart to 0.131 UI rms at roll-off 0.05 and 0.087 UI at 0.20 by on-time sample 255, level steps settled by samples 100 and 80; level steps of -1 for inputs of 9,600 and 16,000 per rail and -2 for 20,000 bring the output into its window; the fast start repeated on a return to search and on entry to reacquire, bit-exact, the integrator and level raises held while a carrier is lost in reacquire (7,385 checks) | bounds of the test plan |
| `make unit-equalizer` | 46 cases, among them the LMS gain within 0.98 of its unit at input gains 0.5 to 1.8: scripted tap shifts each way and twice in a row, every output equal to the testbench's window model with its sequence continuous; drifts of one symbol each way with one shift and 0 symbol errors in 22,997 outputs; a drift of two symbols whose second shift passes the range flags 69 outputs and pulses `EQ_RANGE` once; a shift past the range at offset -3 flagged once; a shift requested between a detection and its barrier release made at the barrier pair; a replacing barrier that extends the deferral | no slipped symbol within the range |
| `make unit-mixer` | NCO spurs 94.2 dB below the carrier | at least 66 dB |
| `make unit-filter` | 0.988 engine outputs per busy clock at the plan limit, no idle clock between bursts of different carriers or filters; the search filter at roll-off 0.05 within 0.045 of the RRC of roll-off 0.35 (570,223 checks) | no switch bubble |
| `make unit-frame_sync` | every carrier of seven plans with a header at once: longest header wait 38.4 of 48 symbol periods with two carriers at 53 Msym/s on one lane, 32.6 at the worst plan that the plan check accepts, 11.1 with sixteen at 8 Msym/s; with fifteen carriers searching noise at `THRESH` 0 beside one streaming carrier, 31.1 for the streaming carrier (379 detections on carrier 0) | below 48 |
| `make unit-header` | 9,500 header vectors from galois, weights 0 to 6, all 325 R3 patterns, 19,032 checks | bit-exact |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`), the longest, `acq_issue`, in 455 s in the `.ci/run` on a clean clone | all pass |
| `make coverage` | 99.2% of RTL lines (5,954 of 6,005) and 98.3% of branches (2,674 of 2,719) of the unit testbenches, 706 lines of constant tables excluded with reasons; 100 of 101 cover points of the unit and top-level runs reached, the other one (`c_acq_overflow_to_search`) listed as a known issue with its reason (`.ci/run` on a clean clone) | 90%, every cover point reached or listed |
| `make coverage TOP_COV=line` | 99.4% of lines (5,456 of 5,488) and 99.2% of branches (5,723 of 5,767) merged over the 12 unit testbenches and all 70 top-level tests of `make test`, 706 lines of constant tables excluded with reasons (`dv/coverage/exclusions.txt`); 96 of 97 cover points reached, 1 listed. Measured on the design before the header-end, correlator-split, shared mode-receiver and level-step register changes of this release | 90% |
| `make mutants` | 34 rows of planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`), 31 joined: M01, M26 and M27 are retired because their lines were rewritten, and M34 is joined as an equivalence proof by eqy (`dv/mutants/M34.eqy`). In the `.ci/run` on a clean clone, 28 joined rows were killed, M34 was proved equivalent, and the 2 waived rows M07 and M17 survived as their reasons say | all killed, at most 2 waived |
| `make synth-unit-<unit>`, `make synth-link` | slow corner before placement with the current port budgets on commit 95a89b4: regfile +244.5 ps, mixer_bank +378.7, cic_bank +414.8, filter_engine +263.4, timing +118.7, acq_ctrl +404.1, equalizer +459.6, frame_sync +397.4, header_dec +463.3, carrier_rec +290.7, demapper +468.7 and out_buf +322.8 worst slack; the linked block met at +263.4 ps on 196,934 data endpoints (each step run on its own, not as one `make synth`; `doc/implementation.rst`, sections 1 and 2) | 425 MHz, no negative slack |
| `make pnr-<run>` | 54 runs. With the current budgets and the release RTL 14 met every check (`header_dec`, `demapper`, `reset_sync`, `tim_mu`, `rf_plan`, `cr_derotate`, `eq_fir`, `tim_farrow`, `tim_gain`, `mix_nco`, `mix_top`, `cic_top`, `fe_rrc_fold`, `fe_rrc`), `fe_sched` (WC -445.4 ps) and `fe_inbuf` (WC -265.3 ps) missed setup, `fe_top` (WC -151.2 ps) and `fe_ctx_comp` (WC -261.8 ps) missed on earlier commits with the failing paths unchanged, and 36 have no result, so `make pnr` and `make sta-block` fail (`doc/implementation.rst`, sections 3.4 and 3.5) | every run clean |

## Implementation

The twelve units were synthesized on their own on the release design at
commit 95a89b4 (`make synth-unit-<unit>`, ABC area script, the default of
`make synth`), and all met 425 MHz at the slow corner before placement, the
thinnest being the timing unit at +118.7 ps. `make synth-link` then linked
and timed the whole block, which met at +263.4 ps on 196,934 data
endpoints. The units come to 1.65 million cells, 173,199 flip-flops, 169 RAM
macros and 246,075 um^2.

The block is far larger than a layout run on this machine takes, so it is
laid out unit by unit at its full size of 16 carriers, from one config
(`syn/config.mk`) and one SDC (`syn/sir_demod.sdc`). A unit past about
40,000 cells is laid out as its submodules, each cut-out child in a run of
its own with its pins as ports under the same budgets, and a repeated block
(an NCO, a CIC lane, a part of the RRC filter's MAC, an equalizer slot) is
laid out once. `syn/pnr/runs.mk` lists the 54 runs, and every unit and
every submodule of the block is in one of them. `make pnr` lays out every
run and fails unless each has routed with no violation and no negative
setup or hold slack at WC and BC. `make pnr-screen-<run>` finds a run's
paths from inputs to outputs before layout, which the budgets give no time.
This release removed such paths from 22 runs. With the current budgets and
the release RTL 14 runs have met, `fe_sched` and `fe_inbuf` missed setup,
`fe_top` and `fe_ctx_comp` missed on earlier commits with the failing paths
unchanged, and 36 runs have no result, so `make pnr` and `make sta-block`
fail.

The area per unit, the timing before placement, the port budgets, the state
of every layout run, the timing of the assembled block and the gate-level
checks are given in `doc/implementation.rst`.

## Known issues

The failing tests run in every `make test` and are listed in
`dv/tests/known_issues.txt`, each with the outcome its failure must show
and its reason, together with the cover points that no test of `make test`
reaches and the weaknesses that no test shows. A listed test that fails in
any other way fails the run. In short:

- `top_acq_trials_subset` passes 2 of its 3 trials. Trial 0 (+10% at
  50 Msym/s, roll-off 0.05) detects no SOF before that of frame 2, although
  the search filter at roll-off 0.05 (the RRC of roll-off 0.35) takes over
  288 symbols before the SOF of frame 1. `make acq-trials` passed 195 of
  200 on the design at commit 15f6e2d (96 of 100 at roll-off 0.05, 99 of
  100 at 0.35), and in its trial 180 `HDR_STATUS` shows a header that was
  never sent.
- At `THRESH` 0 the stream with long frames is never confirmed
  (`top_r28_long_frames_low_thresh`). A free detection is held only about
  865 symbols after the last held one, while noise is detected every few
  tens of symbols, so nearly every true SOF is passed and its header fails.
  No overflow is counted. On the design at commit 7b8b1e2
  `top_multi_full_plan_thresh8` (long) passed, and in
  `top_multi_full_plan_thresh6` (long) carrier 0 delivered frame 4 first,
  where the test allows frame 3 at the latest (not traced).
- The first frame found in reacquire after an outage of about 1,000
  symbols with a timing move of about half a symbol on the return can
  still be delivered wrong, in 8 of 60 seeds of
  `top_loops_reacquire_timing_move_sweep` (long), in one of the five seeds
  of `top_loops_reacquire_timing_move_seeds`, and with `MISS` 0 and `HOLD`
  100 in 3 of the 4 seeds of `top_return_timing_move_miss0` (15 of 24 of
  its long sweep on the design at commit 7b8b1e2), some with no flag. While
  the carrier is absent its equalizer adapts by CMA on the noise and raises
  its taps, and its timing integrator takes in noise until the reacquire
  entry holds it. After the return the equalizer's outputs of two to three
  units move its taps by about 0.1 unit per update, and the taps shift back
  and forth while the timing loop pulls the move in. No rule keeps a frame
  whose data are off the symbol timing from being delivered. With a carrier alone at full level, 4 of 24 returns of
  `top_return_outage_probe` (long) deliver a wrong frame the same way.
- A timing move of one symbol under a symbol clock offset of 100 to 300 ppm
  can make more than one equalizer shift and pass the range, and the frame
  after the slipped one is then lost as well, in 2 of 14 placements of
  `top_eq_shift_near_header` and 2 of 31 of its long sweep.
- After a missed SOF in frame lock, track, hold or reacquire the flywheel
  coasts a frame, and its header is taken only when it names the last
  decoded length and pilot flag with at most one correction. A word sliced
  from noise or from a longer lost frame's data that passes this rule
  (1.7e-6 of random words, computed) is delivered as a frame never sent
  (`top_coast_same_length`, a planted exact header behind a weak SOF), and a
  true frame of another length behind a faded SOF is lost. A coasted frame
  keeps the loop's phase only when its header symbols and the SOF estimate
  confirm that phase, and is otherwise not delivered. A carrier that is
  absent over such an SOF and returns turned by close to pi can still have
  its frame delivered rotated by pi (reasoned, not probed). A carrier that
  is gone after a lost header raises `LOCK_LOST` only after the last legal
  end of the lost frame.
- In `top_coast_absent_carrier_sweep` (long) three of 40 seeds lose lock
  after an outage over an SOF: the frame after the lost one is not found at
  the lost frame's legal end, and the carrier passes `LOL` into reacquire.
  No frame is delivered wrong. The sweep passes 40 of 40 without the
  carrier-recovery rule for coasted frames, which is therefore involved.
  Not traced.
- A frequency offload carries no marker, so carrier recovery moves a share
  of its frequency at every symbol and its integrator holds the shares on
  their way. This leaves a loop phase error of about 0.018 rad at `FOFF` 4
  with 2.4% of the symbol rate in the loop (`make unit-carrier`), and 16
  times that at `FOFF` 0, which no test runs.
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
- The noise-only probe, `make coverage TOP_COV=line` and the full plans at
  `THRESH` 8 and 6 were measured on earlier designs or not run, as their
  rows say.
- `.ci/run` limited to two cores took 100 minutes of wall time on commit
  91b7b90, within the limit of 120 minutes but far from the aim of 30.
- The whole-block synthesis is timed before placement with ideal clocks,
  and recovery and removal are timed only in the layout runs.
- `make pnr` fails. With the current budgets and the release RTL 14 of
  the 54 runs have met and 36 have no result (listed in section 3.4 of
  `doc/implementation.rst`). `fe_sched` misses setup by -445.4 ps at WC
  and `fe_inbuf` by -265.3 ps on paths from inputs or a RAM read to their
  outputs, because the mend that registered them delayed the filter
  engine's output by one clock and two return tests then delivered a frame
  wrong. `fe_top` misses by -151.2 ps on the step and store terms into the
  scheduler, and the three context-file runs miss on `ready`, which compares
  the inputs with the stored key (`fe_ctx_comp` -261.8 ps); `fe_ctx_hb`
  passes the clock-tree step with its current config but has no routed
  result. `eq_tapupd` has a path from an input to an output (-223.4 ps in
  the screen) and `eq_error` a register-to-output path at -216.8 ps, neither
  mended, and `eq_top` had -170.3 ps of setup after the clock-tree step.
  The budgets are measured from the clock port, so each run's clock-tree
  delay (374 ps at WC in the `out_buf` run) must be made up by hold
  buffers on its inputs. `make sta-block` models the nets between runs
  with pin loads and an ideal clock at every run.
- `make synth` was run on the release design as its steps, not in one run
  of the target, because the filter engine's first unit run ran out of
  memory beside other builds.
- The top level `sir_demod.v` has 665 lines that are neither blank nor
  comments, past the house limit of about 600. They are the wire
  declarations and port maps of its 13 instances, with three assigns and
  no other logic, so the file was left whole. `sir_equalizer.v` has 643
  such lines and has not been split further.
- The whole netlist is too large for gate-level simulation here, so
  `make gate-sim` and `make gate-x-units` run on unit netlists.
