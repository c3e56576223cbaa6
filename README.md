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

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/sir_demod.f` and `rtl/*/files.f` |
| `rtl/common/` | `sir_defs.vh`, RAM wrappers, FIFO, reset synchronizer, GF(2^6) functions |
| `sw/sir_demod_regs.h` | register header, generated from `rtl/regfile/sir_regmap.vh` by `tools/gen_regs_h.py` |
| `doc/` | specification (`interface.rst` first), unit documents, test plan, design review |
| `dv/unit/` | unit testbenches, `dv/sva/` bound checkers |
| `dv/tb/`, `dv/model/` | C++ Verilator top-level testbench, channel generator and reference model |
| `dv/scripts/` | galois header vectors, theoretical BER curves, the multipath loss bound |
| `dv/mutants/` | planted-fault table (deliberate test bugs) and its runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration, SDC, macro models |
| `tools/` | generators of the constant tables, per-unit area report of `make synth` |

## Build and test

The test command is `make lint elab test`. `.ci/run` installs the Debian and
Python packages it needs, runs that command, and then runs `make formal`,
`make mutants` and `make coverage`. Verilator 5.052, Yosys with `read_slang`,
slang, SymbiYosys and Python 3 with galois, NumPy and SciPy are required.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench, the model self-tests, then the top-level suite |
| `make unit-<name>` | one unit testbench (`mixer`, `cic`, `filter`, ...) |
| `make test-top` | the top-level suite (`TOP_TESTS=<name>` for one test, `TOP_TESTS=long` for the long ones) |
| `make mutants` | the planted-fault table against the unit testbenches |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage of the unit testbenches |
| `make synth` | OpenROAD flow synthesis with one level of hierarchy per unit, area per unit and slow-corner timing |

The following targets measure the requirements' figures over many trials or
symbols and run outside CI. `make test` keeps a short subset of each.

| Target | What it runs |
|---|---|
| `make acq-trials` | 200 seeded acquisition trials, QPSK at 4 dB, offsets up to 10% of the symbol rate |
| `make header-error-rate` | at least 3,000 headers at 4 dB in track |
| `make cycle-slips` | 10^6 data symbols of 8PSK at 12 dB under the test plan's phase noise |
| `make noise-search-long` | 10^6 symbol periods of noise alone in search |
| `make probe-full-plan` | the 16-carrier full plan with the engine and queue probes |

## Features

The following work and are tested (see Results):

- 16 NCO mixers with a 64-entry quarter-wave table and first-order
  correction, two steering add ports, saturation of the mixer product into
  the saturation flag.
- 16 four-stage CIC decimators, R from 2 to 128, with pair arbitration that
  cannot overflow for an accepted plan.
- Shared filter engine: half-band, CIC compensator per class of R, RRC for
  roll-offs 0.05 to 0.35 with taps interpolated per carrier at restart, wide
  search filter, per-carrier contexts in RAM, bursts of different carriers
  back to back without a bubble.
- Timing recovery with a cubic Farrow interpolator, Gardner detector and PI
  loop, exactly two samples per symbol.
- Symbol queue with a bounded header wait, issue at one symbol every two
  clocks and one per carrier every 8 clocks, header barrier, and the
  per-carrier acquisition state machine.
- 8-tap T/2 equalizer (CMA, decision-directed LMS with leakage), differential
  SOF correlator with flywheel and data-aided estimates, pipelined BCH (36,18)
  header decoder with inversionless Berlekamp-Massey and Chien search, carrier
  recovery with pilot blending and slip repair, SNR estimator and max-log
  demapper to 6-bit LLRs.
- 16 KB output buffer with pages, per-frame descriptors, per-carrier credits
  and terminator beats, AXI4-Stream with TDEST, TUSER and TLAST.
- APB4 register file with shadow and active settings, restart with the
  400 MS/s plan check, counters, a level interrupt, and per-carrier loop
  status (frequency offset, symbol-rate correction, noise variance) read as
  one snapshot. `sw/sir_demod_regs.h` gives the register map to software.

One carrier runs end to end from the sample bus to the AXI4-Stream at 1, 10
and 50 Msym/s in pi/2-BPSK, QPSK and 8PSK with and without pilots. Two-ray
multipath, a symbol-clock error with strobe skips every few symbols, and a
clipping burst in track are handled. Sixteen carriers at once do not yet work, as listed under Known
issues.

## Results

The figures below were measured in this repository with the make target named
in each row. The acquisition-trial and header-error-rate figures were measured
before the tracking gains changed to `PLL_KPT` 8 and `PLL_KIT` 11 and before
the frame synchronizer's files were split, and were not run again.

| Check | Result | Target |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang clean, 30 waivers in `rtl/lint_waivers.vlt` with reasons, none inline | clean |
| `make elab` | no latch, loop, undriven or multiply driven net | clean |
| `make unit` | 12 unit testbenches, 0 failed checks | all pass |
| `make test-top` | 36 of 48 top-level tests pass, 12 listed below as known issues | all pass |
| `make test-top TOP_TESTS=top_impl_loss_qpsk` | QPSK loss 0.19 dB, 1% offset, 100 ppm | at most 0.4 dB |
| `make test-top TOP_TESTS=top_impl_loss_8psk` | 8PSK loss 0.33 dB, 1% offset, 100 ppm | at most 0.4 dB |
| `make header-error-rate` | 19 failures in 3,261 headers, 0.58%, 95% upper bound 0.85% | at most 1% |
| `make acq-trials` | header by the second frame in 127 of 200 trials | at least 190, missed |
| `make cycle-slips` | no slip in 1,015,808 data symbols (tracking gains `PLL_KPT` 8, `PLL_KIT` 11) | no uncorrected slip |
| `make test-model` | loop models within the test plan's bounds (SOF frequency rms 1.61e-3 cycle per symbol, SNR within 0.04 dB) | bounds of the test plan |
| `make unit-mixer` | NCO spurs 94.2 dB below the carrier | at least 66 dB |
| `make unit-filter` | 0.988 engine outputs per busy clock at the plan limit, no idle clock between bursts of different carriers | no switch bubble |
| `make probe-full-plan` | 16 carriers at 399.98 MS/s: 0.975 engine outputs per busy clock, deepest input buffer 56 of 128 pairs, deepest symbol queue 87 of 128 pairs, no overflow | no overflow |
| `make unit-header` | 19,032 header vectors from galois, weights 0 to 6, all 325 R3 patterns | bit-exact |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`) | all pass |
| `make coverage` | not rerun after this round of changes; before it, 99.5% of RTL lines and 98.7% of branches of the unit testbenches | 90% |
| `make mutants` | 30 planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`). The rows of the acquisition, carrier, equalizer, CIC, header, register-file, mixer and output-buffer units were applied one by one and killed by their unit testbenches (M17 stays waived); the frame-sync rows and the whole table were not rerun after this round of changes (before it, 28 killed and 2 waived with reasons) | all killed, at most 2 waived |
| `make synth` | not completed on the current design; the last complete run (1,175,713 cells) predates the 64-entry NCO table and the output-buffer descriptors, and gave no complete timing report | 425 MHz, no negative slack, missed |

## Known issues

The failing top-level tests run in every `make test-top` and are listed with
their reasons in `dv/tests/known_issues.txt`. In short:

- Sixteen carriers at the full plan fail (`top_multi_full_plan`,
  `top_multi_isolation`, `top_multi_restart_under_traffic`,
  `top_multi_hol_full_queue`, `top_multi_output_stall`). The frame
  synchronizer's shared header job engine serves one job at a time, so with
  many carriers the header waits reach 1,800 to 5,600 clocks against 285 for
  one carrier. The symbol queue now bounds the wait at 48 pairs, and no input
  buffer or symbol queue overflows at the full plan, but a frame caught by
  the bound is lost. LLR values in the first beats of a frame also differ
  between a carrier's shared and alone runs.
- Two 8PSK carriers of the full plan (50 Msym/s at roll-off 0.10, and
  30.357 Msym/s at R = 3) exceed their bit-error bounds in their alone runs
  as well, by about one error per frame. A pi/2-BPSK carrier of the full
  plan decodes a false header in search (3 corrections at 33.7 dB) and
  follows its length.
- Acquisition reaches 127 of 200 trials. A false SOF on noise can move a
  carrier to acquire, which has no exit on a failed header
  (`top_retune_clears_steering`, `top_acq_trials_subset`), and the settle
  timeout of a retune that follows a decoded header is ignored in frame lock
  (`top_retune_settle_timeout`).
- A carrier returning after a long absence is not found again
  (`top_review_s3_vanish_in_search`), its first frame after an SOF miss can
  carry a wrong correction count (`top_impair_vanish_mid_frame`), and a carrier
  next to a 20 dB stronger neighbour fails headers and overflows
  (`top_review_s5_strong_neighbour`, `top_impair_weak_band_edge`). At roll-off
  0.05 the 63-tap RRC costs 0.49 dB at 2.5 samples per symbol and 1.12 dB at 3
  next to such a neighbour (`tools/gen_filter_tables.py --report`).
- The cycle-slip run saw no slip, so slip repair at the top level is shown
  only by the carrier unit test.
- The SOF estimator's search estimate is noisy on the low-amplitude equalizer
  output in search, and a frame found in search is not yet confirmed by a
  second SOF before it is delivered.
- `make synth` has not produced a timing report of the current design, so
  425 MHz is not shown. `make pnr` is not set up.
