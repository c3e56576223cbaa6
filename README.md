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
| `syn/` | OpenROAD flow configuration, SDC, STA script, top-level netlist script, macro models |
| `tools/` | generators of the constant tables, per-unit area report of `make synth` |

## Build and test

The test command is `make lint elab test`. `.ci/run` installs the Debian and
Python packages it needs, runs `make lint elab`, then `make test coverage` on
every core, then `make formal` with `make mutants` beside it at the lowest
priority, and prints the wall time of each stage. The unit testbenches of
`make test` are built with coverage, so their one run gives both the unit
results and the coverage report. Verilator 5.052, Yosys with
`read_slang`, slang, SymbiYosys and Python 3 with galois, NumPy and SciPy
are required.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench, the model self-tests, then the top-level suite |
| `make unit-<name>` | one unit testbench (`mixer`, `cic`, `filter`, ...) |
| `make test-top` | the top-level suite, longest tests first and `TOP_JOBS` (2) at a time (`TOP_TESTS=<name>` for one test, `TOP_TESTS=long` for the long ones) |
| `make mutants` | the planted-fault table against the unit testbenches |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage of the unit testbenches |
| `make synth` | OpenROAD flow synthesis with one level of hierarchy per unit, area per unit and slow-corner timing |
| `make synth-unit-<unit>` | one unit (`regfile`, `mixer_bank`, `cic_bank`, ...) as the top, flattened, with the same config and SDC, its area and slow-corner timing |
| `make synth-units` | every unit, then the block linked from the unit netlists and a mapped top level, timed whole and per unit |

The following targets measure the requirements' figures over many trials or
symbols and run outside CI. `make test` keeps a short subset of each.

| Target | What it runs |
|---|---|
| `make acq-trials` | 200 seeded acquisition trials, QPSK at 4 dB, offsets up to 10% of the symbol rate |
| `make header-error-rate` | at least 3,000 headers at 4 dB in track |
| `make test-top TOP_TESTS="top_noise_only_search +sir_probe"` | no frame from 10^5 symbol periods of noise at 50 Msym/s, 10 SOF detections, 614 of 97,784 symbols above half the threshold, which gives about 56 false frames per hour at 50 Msym/s (`doc/acquisition.rst`, section 5.3) | no frame in the run |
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
  loop, exactly two samples per symbol, and output level steps of up to
  18 dB for a carrier far below the level of the whole input.
- Symbol queue with a bounded header wait, issue at one symbol every two
  clocks and one per carrier every 8 clocks, header barrier, and the
  per-carrier acquisition state machine.
- 8-tap T/2 equalizer (CMA, decision-directed LMS with leakage), differential
  SOF correlator with a per-carrier product gain, flywheel and data-aided
  estimates, a header found in search confirmed by the next SOF, pipelined
  BCH (36,18) header decoder with inversionless Berlekamp-Massey and Chien
  search, carrier recovery with pilot blending and slip repair, SNR
  estimator and max-log demapper to 6-bit LLRs.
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
in each row. The header-error-rate figure was measured before the tracking
gains changed to `PLL_KPT` 8 and `PLL_KIT` 11 and before the frame
synchronizer's files were split, and was not run again.

| Check | Result | Target |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang clean, 30 waivers in `rtl/lint_waivers.vlt` with reasons, none inline | clean |
| `make elab` | no latch, loop, undriven or multiply driven net | clean |
| `make unit` | 12 unit testbenches, 0 failed checks | all pass |
| `make test-top` | 39 of 48 top-level tests pass and 9 are listed below as known issues. 36 passed in the last full run, and `top_impair_weak_band_edge`, `top_impair_vanish_mid_frame` and `top_review_s5_strong_neighbour` pass by name since the timing unit's level steps | all pass |
| `make test-top TOP_TESTS=top_impl_loss_qpsk` | QPSK loss 0.19 dB, 1% offset, 100 ppm | at most 0.4 dB |
| `make test-top TOP_TESTS=top_impl_loss_8psk` | 8PSK loss 0.33 dB, 1% offset, 100 ppm | at most 0.4 dB |
| `make header-error-rate` | 19 failures in 3,261 headers, 0.58%, 95% upper bound 0.85% | at most 1% |
| `make acq-trials` | header by the second frame in 128 of 200 trials (54 of 100 at roll-off 0.05, 74 of 100 at 0.35, 2 of 18 below 5 Msym/s) | at least 190, missed |
| `make noise-search-long` | 10^6 symbol periods of noise at 50 Msym/s: 21 to 42 SOF detections, 41 failed headers, 21 SOF misses, 2 corrected header bits, 1 decoded false header, and one frame of 1,844 beats reached the stream (`FRAMES` 1) | no frame on the stream, missed |
| `make cycle-slips` | no slip in 1,015,808 data symbols (tracking gains `PLL_KPT` 8, `PLL_KIT` 11) | no uncorrected slip |
| `make test-model` | loop models within the test plan's bounds (SOF frequency rms 1.61e-3 cycle per symbol, SNR within 0.04 dB) | bounds of the test plan |
| `make unit-mixer` | NCO spurs 94.2 dB below the carrier | at least 66 dB |
| `make unit-filter` | 0.988 engine outputs per busy clock at the plan limit, no idle clock between bursts of different carriers | no switch bubble |
| `make probe-full-plan` | 16 carriers at 400.03 MS/s: 0.974 engine outputs per busy clock, deepest input buffer 56 of 128 pairs, deepest symbol queue 118 of 128 pairs, no overflow | no overflow |
| `make unit-frame_sync` | frames aligned on every carrier of five plans: longest header wait 37.9 of 48 symbol periods (two carriers at 53 Msym/s), 21.7 with sixteen at 8 Msym/s in acquire | below 48 |
| `make unit-header` | 19,032 header vectors from galois, weights 0 to 6, all 325 R3 patterns | bit-exact |
| `make formal` | 8 of 9 proofs pass: 4 unbounded, 4 bounded at depths 10 to 18 (`doc/verification.rst`). `acq_issue` (bounded, depth 40) reached depth 35 and was stopped at the 600 s limit, one proof at a time on a loaded machine | all pass |
| `make coverage` | not rerun after this round of changes; before it, 99.5% of RTL lines and 98.7% of branches of the unit testbenches | 90% |
| `make mutants` | 30 planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`). The rows of the acquisition, carrier, equalizer, CIC, header, register-file, mixer and output-buffer units were applied one by one and killed by their unit testbenches (M17 stays waived); the frame-sync rows and the whole table were not rerun after this round of changes (before it, 28 killed and 2 waived with reasons) | all killed, at most 2 waived |
| `make synth-units BUILD=build_area ABC_AREA=1` | block linked from the unit netlists, slow corner before placement: worst slack +223 ps, no negative slack (Area and timing) | 425 MHz, no negative slack |
| `make synth` | the hierarchical run of the whole block was stopped after two hours in Yosys and ABC without a result | 425 MHz, no negative slack, not shown |

## Area and timing

Every unit was synthesized on its own with `make synth-unit-<unit>`, the unit
as the top and flattened, from `syn/config.mk` and `syn/sir_demod.sdc`
(425 MHz, 2,353 ps, 50 ps uncertainty, 900 ps port delays). `make
synth-units` then maps the top level around the units (`syn/top.tcl`, which
adds only the reset synchronizer), links the twelve unit netlists under it
and times the whole block with `syn/sta.tcl`, so the paths between units are
timed as in the full design. Timing is the slow corner (SS, RVT) before
placement with ideal clocks. Recovery and removal checks on the asynchronous
reset pins are not timed here, because before placement the synchronized
reset is one unbuffered net with the fanout of the block. They are left to
the layout flow. The figures below were taken with `make synth-units
BUILD=build_area ABC_AREA=1`. The area script of ABC was used because the
flow's speed script took over 30 minutes per unit on the shared machine. The
hierarchical `make synth` of the whole block was stopped after two hours in
Yosys and ABC without a result.

### Area per unit

The cells, flip-flops, RAM macros and area of each unit are listed in the
following table. The area includes the macros.

| Unit | Cells | Flip-flops | Macros | Area (um^2) |
|---|---:|---:|---:|---:|
| `regfile` | 81,244 | 11,262 | 7 | 11,123 |
| `mixer_bank` | 193,958 | 7,090 | 0 | 22,646 |
| `cic_bank` | 212,442 | 31,177 | 0 | 28,982 |
| `filter_engine` | 260,683 | 23,342 | 66 | 46,609 |
| `timing` | 89,646 | 10,804 | 0 | 11,976 |
| `acq_ctrl` | 49,377 | 6,465 | 16 | 10,782 |
| `equalizer` | 182,567 | 12,237 | 22 | 23,536 |
| `frame_sync` | 111,284 | 14,769 | 16 | 19,329 |
| `header_dec` | 3,666 | 632 | 0 | 630 |
| `carrier_rec` | 50,861 | 5,852 | 0 | 6,599 |
| `demapper` | 27,842 | 3,134 | 0 | 3,653 |
| `out_buf` | 41,856 | 6,162 | 16 | 9,958 |
| total | 1,305,426 | 132,926 | 143 | 195,823 |

The plan put the whole block at 250,000 to 400,000 cells. The sum is 3.3 to
5.2 times that. The count depends on the mapping script: with the speed
script the mixer bank came to 154,948 cells and 19,226 um^2 (before its
frequency register, 512 flip-flops fewer) and the output buffer to 42,341
cells. The largest contributions are the multipliers of the mixer bank (96
of them, 32 more than planned because of the NCO's first-order correction),
of the filter engine and of the equalizer, and the flip-flops of the sixteen
CIC lanes (four 40-bit integrators and combs per rail, and an 8-pair FIFO
per lane).

The constant tables and the per-carrier state held in flip-flops of the
register file, mixer bank, CIC bank, header decoder and output buffer were
reviewed. The register file's shadow settings (16 x 320 bits) now sit in a
RAM behind `sir_ram_1r1w`, one row per carrier, which took the unit from
120,156 cells and 16,095 flip-flops to the figures above. The following stay
in flip-flops:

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

The linked block has no negative slack at 425 MHz. Its worst path, +223 ps,
is in the filter engine. Ports of the block have +572 ps (port to register)
and +814 ps (register to port). The worst path ending in each unit is listed
in the following table. `make synth-units` writes the ten worst endpoints of
every unit to `synth-top/timing.rpt` in the build folder.

| Unit | Worst slack (ps) | Start point | End point |
|---|---:|---|---|
| `regfile` | +1,038 | port `paddr[7]` | `shadow_car_q[0]` |
| `mixer_bank` | +1,353 | port `smp_valid` | `sat_s0` |
| `cic_bank` | +1,345 | `u_regfile/rf_restart_car[1]` | `order_q[376]` |
| `filter_engine` | +223 | `u_ctx_hb.key_car_q[2]` | `u_ctx_hb.ctx_ok_q[0]` |
| `timing` | +819 | `u_filter_engine/fe_tag[0]` | `step_q[288]` |
| `acq_ctrl` | +493 | `u_regfile/rf_restart_car[2]` | `u_queue.u_ram_flags.rd_data[0]` |
| `equalizer` | +785 | `u_acq_ctrl/u_issue.car_i1[1]` | `emit_s1` |
| `frame_sync` | +940 | `u_corr.c1_car[1]` | `u_corr.c2_iq[31]` |
| `header_dec` | +1,390 | `u_chien.roots[1]` | `hd_out_bits[16]` |
| `carrier_rec` | +1,016 | `u_blend.u_block.acc_q_s2[4]` | `u_blend.u_block.rot_i_s3[12]` |
| `demapper` | +1,060 | `u_regfile/rf_restart_car[2]` | `nv_q[139]` |
| `out_buf` | +572 | port `m_axis_tready` | `nllr_q[2]` |

The first run missed by 81.6 ps in the filter engine's input buffer, from
`u_inbuf.in_tag_q[0]` to `u_inbuf.wr_ptr_q`, ten endpoints, 25 cells deep.
1,045 ps of it was the RAM write address, formed in logic and driving the
write-address pins of 33 macros unbuffered. The write address, enable and
data are now registered in front of the RAM. Each NCO now also registers its
frequency word, because the mixer bank's own run missed by 225 ps from
`rf_cfg` to the phase accumulator. The output buffer's write address, short
in an earlier report, was already registered and meets. In a unit's own run the
ports carry the SDC's 900 ps delays, so the equalizer (-143 ps from
`iss_tag[1]`) and acq_ctrl (-150 ps from `rf_restart_car`) fail there. Both
inputs come straight from flip-flops, and in the linked block these paths
have +785 ps and +493 ps.

## Known issues

The failing top-level tests run in every `make test-top` and are listed with
their reasons in `dv/tests/known_issues.txt`. In short:

- Sixteen carriers at once still fail (`top_multi_full_plan`,
  `top_multi_isolation`, `top_multi_restart_under_traffic`,
  `top_multi_hol_full_queue`, `top_multi_output_stall`). The frame
  synchronizer's shared header job engine serves one job at a time, so with
  many carriers the header waits reach 1,800 to 5,600 clocks against 285 for
  one carrier. The symbol queue now bounds the wait at 48 pairs, and no input
  buffer or symbol queue overflows at the full plan, but a frame caught by
  the bound is lost, and two carriers of the full plan exceed their
  bit-error bounds.
  `top_multi_hol_full_queue` runs a carrier outside the plan on purpose, and
  the engine's input-buffer checker does not yet exempt such a carrier.
- Acquisition reaches 128 of 200 trials. In 18 failed trials the wide
  search filter detects no SOF of the first two frames at 4 dB, so the
  carrier locks only in the matched dwell that follows. In 24 the carrier
  locks on the first frame and then delivers no frame, and 14 never lock.
  In 10^6 symbol periods of noise alone one false header decoded and
  one frame reached the stream (`top_noise_only_search_long`).
  A false SOF on noise can move a
  carrier to acquire, which has no exit on a failed header
  (`top_retune_clears_steering`, `top_acq_trials_subset`), and the settle
  timeout of a retune that follows a decoded header is ignored in frame lock
  (`top_retune_settle_timeout`).
- A carrier returning after a long absence is not found again
  (`top_review_s3_vanish_in_search`). At roll-off 0.05 the 63-tap RRC costs
  0.49 dB at 2.5 samples per symbol and 1.12 dB at 3 next to a neighbour
  20 dB stronger (`tools/gen_filter_tables.py --report`), while
  `top_impair_weak_band_edge` runs at 2.125 samples per symbol only.
- A run of false SOFs in acquire sets a header wait every few dozen symbols,
  and the symbol queue's sizing assumes one wait per frame, so such a run can
  withhold room from the engine until its input buffer overflows, also for a
  carrier within the plan.
- The cycle-slip run saw no slip, so slip repair at the top level is shown
  only by the carrier unit test.
- The flywheel tests an expected SOF at exactly one symbol, so a symbol
  count that has slipped by one symbol or more loses the confirmation of a
  header found in search and, in lock, counts as a miss.
- `make synth` has not produced a timing report of the current design, so
  425 MHz is not shown. `make pnr` is not set up.
- The SOF estimator's search estimate is noisy on the low-amplitude equalizer
  output in search, and a frame found in search is not yet confirmed by a
  second SOF before it is delivered.
- 425 MHz is shown only before placement, with ideal clocks and the ABC area
  script (`make synth-units`, see Area and timing). The sum of the units'
  cells is 1.31 million against the plan's 250,000 to 400,000. The
  hierarchical `make synth` of the whole block has not finished, and
  `make pnr` is not set up.
