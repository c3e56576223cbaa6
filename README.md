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
| `rtl/common/` | `sir_defs.vh`, RAM wrappers, FIFO, reset synchronizer, GF(2^6) functions |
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

The test command is `make lint elab test`. `.ci/run` installs the Debian and
Python packages it needs and runs `make lint elab`. It then starts
`make mutants` at the lowest priority, runs `make test coverage` on every
core beside it, then `make formal`, and prints the wall time of each stage.
The unit testbenches of `make test` are built with coverage, so their one
run gives both the unit results and the coverage report. A run of
`.ci/run` on a clean clone with an empty HOME on this 8-core machine took
20 minutes: packages and Python 28 s, lint and elaboration 37 s, tests and
coverage 922 s (the planted faults, 543 s, ran beside them) and the proofs
214 s. Verilator
5.052, Yosys with `read_slang`, slang, SymbiYosys and Python 3 with galois,
NumPy and SciPy are required. The make targets are listed in the following
table.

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
| `make synth` | every unit synthesized on its own, then the block linked from the unit netlists and a mapped top level, area per unit and slow-corner timing of the whole block (`make synth-units`) |
| `make synth-unit-<unit>` | one unit (`regfile`, `mixer_bank`, `cic_bank`, ...) as the top, flattened, with the same config and SDC, its area and slow-corner timing |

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
multipath, low-orbit frequency and clock drift, a symbol-clock error with
strobe skips every few symbols, a clipping burst in track and a carrier that
vanishes in mid-frame are handled. Sixteen carriers run at once with every
carrier's stream identical to its stream alone (`top_multi_isolation`),
under restarts, output stalls and a carrier held outside the plan. A
carrier at 50 Msym/s and roll-off 0.05 still fails, alone and at the full
plan, and two 50 Msym/s carriers on one lane of the frame synchronizer's job
engine break isolation on a first frame, as listed under Known issues.

## Results

The figures below were measured in this repository with the make target named
in each row. A row that names no design was measured on the current design.
"The previous design" is the design before the settle wait on steering clears
in the frame synchronizer and the carrier-recovery rule for carriers seen in
search. Neither touches the timing loop, the equalizer or the job engine.

| Check | Result | Target |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang clean, 30 waivers in `rtl/lint_waivers.vlt` with reasons, none inline | clean |
| `make elab` | no latch, loop, undriven or multiply driven net | clean |
| `make unit` | 12 unit testbenches, 0 failed checks, one deadline case of `unit-frame_sync` listed as a known issue | all pass |
| `make test-top` | 45 of 51 top-level tests pass, 6 listed below as known issues | all pass |
| `make test-top TOP_TESTS=top_impl_loss_qpsk` | QPSK loss 0.24 dB (BER 1.33e-3), 1% offset, 100 ppm | at most 0.4 dB |
| `make test-top TOP_TESTS=top_impl_loss_8psk` | 8PSK loss 0.29 dB (BER 1.36e-3), 1% offset, 100 ppm | at most 0.4 dB |
| `make header-error-rate` | 26 failures in 3,293 headers, 0.79%, 95% upper bound 1.09%, on the previous design. Six of the failures are delivered frames whose header no frame carried | at most 1% |
| `make acq-trials` | header by the second frame in 143 of 200 trials (52 of 100 at roll-off 0.05, 91 of 100 at 0.35, 17 of 18 below 5 Msym/s), on the previous design. Of the 57 failures, 30 decode a header and miss its confirming SOF, 14 decode a header only from the third frame on, 8 fail every header, 3 stay in frame lock without a frame on the stream, 1 stays in acquire, 1 is never detected | at least 190, missed |
| `make noise-search-long` | 10^6 symbol periods of noise at 50 Msym/s: 109 to 111 SOF detections, 109 failed headers, 2 decoded false headers, no entry to frame lock and no frame on the stream | no frame on the stream |
| `make test-top TOP_TESTS="top_noise_only_search +sir_probe"` | 10^5 symbol periods of noise at 50 Msym/s: 10 SOF detections, 614 of 97,784 armed symbols above half the threshold, about 56 false frames per hour at 50 Msym/s by `doc/acquisition.rst`, section 5.3 | no frame in the run |
| `make cycle-slips` | no slip and no rotated run in 1,024,000 data symbols of 125 frames (tracking gains `PLL_KPT` 8, `PLL_KIT` 11), 46,064 bit errors in 3,072,000 bits against a bound of 57,099, on the previous design | no uncorrected slip |
| `make test-model` | loop models within the test plan's bounds, carrier-loop slip window of the whole decision sector | bounds of the test plan |
| `make unit-mixer` | NCO spurs 94.2 dB below the carrier | at least 66 dB |
| `make unit-filter` | 0.988 engine outputs per busy clock at the plan limit, no idle clock between bursts of different carriers | no switch bubble |
| `make probe-full-plan` | 16 carriers at 399.98 MS/s: 0.975 engine outputs per busy clock, deepest input buffer 56 of 128 pairs, deepest symbol queue 53 of 128 pairs, no overflow, on the previous design with carrier 0 failing as listed below | no overflow |
| `make unit-frame_sync` | every carrier of six plans with a header at once: longest header wait 37.9 of 48 symbol periods with two carriers at 53 Msym/s on different lanes, 21.7 with sixteen at 8 Msym/s in acquire, 5.5 in track; 55.9 with the two at 53 Msym/s on one lane (known issue) | below 48, missed on one lane |
| `make unit-header` | 9,500 header vectors from galois, weights 0 to 6, all 325 R3 patterns, 19,032 checks | bit-exact |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`), the longest, `acq_issue`, in 214 s | all pass |
| `make coverage` | 99.3% of RTL lines and 98.6% of branches of the unit testbenches, 191 lines excluded with reasons, the one cover point of the checkers reached | 90% |
| `make mutants` | 34 rows of planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`), 30 joined: M01, M26 and M27 are retired because their lines were rewritten, M31 to M33 were killed in a trial run and joined, M34 survived and is not joined. In `.ci/run` 28 of the 30 joined rows were killed (M32 by the frame-sync testbench's cycle watchdog) and the 2 waived rows, M07 and M17, survived as their reasons say | all killed, at most 2 waived |
| `make synth ABC_AREA=1` | block linked from the twelve unit netlists, slow corner before placement: worst slack +223 ps, no negative slack, 1,403,307 cells, on the previous design (Area and timing) | 425 MHz, no negative slack |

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
ABC_AREA=1`, which `make synth` runs, on the previous design (Results). The
area script of ABC is used because the flow's speed script took over 30
minutes per unit. A run of the whole block that kept the units as modules
was stopped after two hours in Yosys and ABC without a result, and is not a
target. The two units changed since the previous design, `frame_sync` and
`carrier_rec`, were also synthesized alone on the current design (`make
synth-unit-frame_sync synth-unit-carrier_rec ABC_AREA=1`): 204,512 and
51,715 cells, and each meets 425 MHz in its own run, with +329 ps and
+616 ps from the ports and +911 ps and +1,010 ps between registers.

### Area per unit

The cells, flip-flops, RAM macros and area of each unit are listed in the
following table. The area includes the macros.

| Unit | Cells | Flip-flops | Macros | Area (um^2) |
|---|---:|---:|---:|---:|
| `regfile` | 81,244 | 11,262 | 7 | 11,123 |
| `mixer_bank` | 193,958 | 7,090 | 0 | 22,646 |
| `cic_bank` | 212,442 | 31,177 | 0 | 28,982 |
| `filter_engine` | 260,683 | 23,342 | 66 | 46,609 |
| `timing` | 94,769 | 11,412 | 0 | 12,629 |
| `acq_ctrl` | 49,404 | 6,481 | 16 | 10,807 |
| `equalizer` | 182,567 | 12,237 | 22 | 23,536 |
| `frame_sync` | 204,015 | 23,712 | 16 | 30,959 |
| `header_dec` | 3,666 | 632 | 0 | 630 |
| `carrier_rec` | 50,861 | 5,852 | 0 | 6,599 |
| `demapper` | 27,842 | 3,134 | 0 | 3,653 |
| `out_buf` | 41,856 | 6,162 | 16 | 9,958 |
| total | 1,403,307 | 142,493 | 143 | 208,131 |

The block's area budget is 250,000 to 400,000 cells. The sum is 3.5 to 5.6
times that, a miss. The count depends on the mapping script: with the speed
script the mixer bank came to 154,948 cells and 19,226 um^2 (before its
frequency register, 512 flip-flops fewer) and the output buffer to 42,341
cells. The largest contributions are the multipliers of the mixer bank (96
of them, 32 for the NCO's first-order correction), of the filter engine and
of the equalizer, the frame synchronizer's two-lane job engine (111,284
cells and 14,769 flip-flops with one lane), and the flip-flops of the
sixteen CIC lanes (four 40-bit integrators and combs per rail, and an
8-pair FIFO per lane).

The constant tables and the per-carrier state held in flip-flops of the
register file, mixer bank, CIC bank, header decoder and output buffer were
reviewed. The register file's shadow settings (16 x 320 bits) sit in a RAM
behind `sir_ram_1r1w`, one row per carrier, which took the unit from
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
| `cic_bank` | +1,342 | `u_regfile/rf_restart_car[1]` | `order_q[376]` |
| `filter_engine` | +223 | `u_ctx_hb.key_car_q[2]` | `u_ctx_hb.ctx_ok_q[0]` |
| `timing` | +834 | `u_filter_engine/fe_tag[3]` | `step_q[212]` |
| `acq_ctrl` | +500 | `u_regfile/rf_restart_car[0]` | `u_queue.u_ram_flags.rd_data[0]` |
| `equalizer` | +608 | `u_acq_ctrl/u_issue.car_i1[1]` | `emit_s1` |
| `frame_sync` | +912 | `u_corr.c1_car[0]` | `u_corr.c2_iq[30]` |
| `header_dec` | +1,390 | `u_chien.roots[1]` | `hd_out_bits[16]` |
| `carrier_rec` | +1,016 | `u_blend.u_block.acc_q_s2[4]` | `u_blend.u_block.rot_i_s3[12]` |
| `demapper` | +1,056 | `u_regfile/rf_gen[0]` | `nv_q[136]` |
| `out_buf` | +572 | port `m_axis_tready` | `nllr_q[2]` |

Two paths were pipelined to reach this. The filter engine's input-buffer
write address was formed in logic and drove the write-address pins of 33
macros unbuffered (-81.6 ps), and it is now registered in front of the RAM
with the enable and data. Each NCO registers its frequency word, which
missed by 225 ps from `rf_cfg` to the phase accumulator. In a unit's own
run the ports carry the SDC's 900 ps delays, so some units fail there on
paths that start or end at a port: acq_ctrl (-139 ps from
`rf_restart_car`), the equalizer (-143 ps from `iss_tag`) and the timing
unit (-276 ps from `rf_gen` to its output `tim_q`, a path through the
unit's output stage with no register). In the linked block these paths
start at flip-flops of the neighbouring units and meet.

## Known issues

The failing tests run in every `make test` and are listed with their
reasons in `dv/tests/known_issues.txt`. In short:

- At roll-off 0.05 a 50 Msym/s carrier delivers its first frame with a third
  of the decisions wrong and then loses lock: carrier 0 of the full plan
  (`top_multi_full_plan`), the same carrier alone
  (`top_link_50m_qpsk_rolloff_0p05`) and a weak carrier next to a 20 dB
  stronger neighbour (`top_impair_weak_band_edge`). The cause is the timing
  loop. At roll-off 0.05 its integrator swings by up to about 800 ppm on a
  clean signal, and the equalizer's main tap follows it by one to two
  symbols. Bounding the integrator at +-4096 (2^-24 of the step, 230 to
  488 ppm) makes all three tests pass, carrier 0 of the full plan with no
  bit error in 115 frames. With the bound and a hold at zero in search,
  `make acq-trials` reached 161 of 200. The bound is not in the design, because with it a carrier of `top_multi_output_stall`
  decodes a false header in search and then waits in acquire past the end
  of the run (next item). Holding the integrator at zero in search was also
  tried, and it breaks the bit-exact isolation of carriers, because the
  timing loop sits ahead of the symbol queue.
- A header decoded within distance 3 on a false detection in search retunes
  the carrier by a false estimate, and the carrier then waits in acquire
  for the confirming SOF where that header's length puts it, up to 32 x
  1024 symbols later, while true SOFs are not looked for. This is seen in
  `top_multi_fast_same_lane` (carrier 0 in its lead-in filler) and in one
  acquisition trial, and it keeps the timing-loop bound above out of the
  design. A rule that replaces the pending header by a later detection whose
  header decodes is the intended fix.
- Acquisition reaches 143 of 200 trials against 190 (`make acq-trials`, on
  the previous design), and the CI subset fails two of its three trials
  (`top_acq_trials_subset`). Of the 57 failures 48 are at roll-off 0.05,
  where most headers decoded in search lose their confirming SOF. At
  roll-off 0.35 the SOFs of the first two frames are mostly not detected.
  Three trials enter frame lock on the second frame and deliver no frame.
- A carrier that returns after a long absence is found again but delivers
  no frame (`top_review_s3_vanish_in_search`), because the timing loop's
  symbol-rate correction has drifted by up to 0.6% on noise and takes some
  30,000 clocks to come back. With the integrator bound the test passes.
- Two carriers at 53 Msym/s on the same lane of the frame synchronizer's
  job engine with headers in the same clock: the second waits 55.9 symbol
  periods for its release against 48 (`make unit-frame_sync`, listed as a
  known case), because within one rate class the lower carrier takes every
  issue clock first. In the block its header wait then ends before the
  header noise reaches the demapper, so its first frame differs from its
  alone run (`top_multi_fast_same_lane`, carriers 1 and 3). An accepted plan
  can hold three 50 Msym/s carriers, so two of them always share a lane.
- The header error rate of 0.79% meets the 1% target, but its 95% upper
  bound (1.09%) does not (`make header-error-rate`).
- In the derivation of `doc/acquisition.rst` section 5.3, noise alone
  delivers about 56 false frames per hour at 50 Msym/s, from one run of 10
  detections. `make noise-search-long` saw 109 to 111 detections in 10^6
  symbol periods, so the detection rate behind that figure is low by a
  factor of about 1.1.
- The flywheel tests an expected SOF at exactly one symbol, so a symbol
  count that has slipped by one symbol loses the confirmation of a header
  found in search and, in lock, counts as a miss.
- A run of false SOFs in acquire sets a header wait every few dozen symbols,
  and the symbol queue's sizing assumes one wait per frame, so such a run can
  withhold room from the engine until its input buffer overflows.
- The lock detector of carrier recovery is not normalized by the signal
  level. The timing unit's level steps keep it in range in the tests.
- Planted fault M34 (`sir_fs_lag.v`, `&&` turned into `||` in the lag
  chain's output condition) survived the frame-sync unit testbench in its
  trial run, so it is not joined, and no check yet catches it.
- The cycle-slip run saw no slip, so slip repair at the top level is shown
  only by the carrier unit test.
- 425 MHz is shown only before placement, with ideal clocks and the ABC area
  script. The units sum to 1.40 million cells against the block's budget of
  250,000 to 400,000. `make pnr` is not set up.
