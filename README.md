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
| `dv/scripts/` | galois header vectors and theoretical BER curves |
| `dv/mutants/` | planted-fault table (deliberate test bugs) and its runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration, SDC, macro models |
| `tools/` | generators of the constant tables |

## Build and test

The test command is `make lint elab test`. `.ci/run` installs the Debian and
Python packages it needs, runs that command, and then runs `make mutants
formal coverage`. Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys
and Python 3 with galois, NumPy and SciPy are required.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench, then the top-level suite |
| `make unit-<name>` | one unit testbench (`mixer`, `cic`, `filter`, ...) |
| `make test-top` | the top-level suite (`TOP_TESTS=<name>` for one test) |
| `make mutants` | the planted-fault table against the unit testbenches |
| `make formal` | the SymbiYosys proofs |
| `make synth` | OpenROAD flow synthesis of the full design, timed at the slow corner |

## Features

The following work and are tested (see Results):

- 16 NCO mixers with a quarter-wave table (spurs 68.3 dB below the carrier), two
  steering add ports, saturation of the mixer product into the saturation flag.
- 16 four-stage CIC decimators, R from 2 to 128, with pair arbitration that
  cannot overflow for an accepted plan.
- Shared filter engine: half-band, CIC compensator per class of R, RRC for
  roll-offs 0.05 to 0.35 with taps interpolated per carrier at restart, wide
  search filter, per-carrier contexts in RAM.
- Timing recovery with a cubic Farrow interpolator, Gardner detector and PI
  loop, exactly two samples per symbol.
- Symbol queue, issue at one symbol every two clocks and one per carrier every
  8 clocks, header barrier, and the per-carrier acquisition state machine.
- 8-tap T/2 equalizer (CMA, decision-directed LMS with leakage), differential
  SOF correlator with flywheel and data-aided estimates, pipelined BCH (36,18)
  header decoder with inversionless Berlekamp-Massey and Chien search, carrier
  recovery with pilot blending and slip repair, SNR estimator and max-log
  demapper to 6-bit LLRs.
- 16 KB output buffer with pages, per-carrier credits and terminator beats,
  AXI4-Stream with TDEST, TUSER and TLAST.
- APB4 register file with shadow and active settings, restart with the
  400 MS/s plan check, counters and a level interrupt. `sw/sir_demod_regs.h`
  gives the register map to software.

One carrier runs end to end from the sample bus to the AXI4-Stream at 10 and
50 Msym/s in pi/2-BPSK, QPSK and 8PSK with and without pilots, except the
cases listed under Known issues.

## Results

The figures below were measured in this repository with the make target named
in each row.

| Check | Result | Target |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang clean, waivers in `rtl/lint_waivers.vlt` with reasons | clean |
| `make elab` | no latch, loop, undriven or multiply driven net | clean |
| `make unit` | 12 unit testbenches, 0 failed checks | all pass |
| `make test-top` | 20 of 31 top-level tests pass, 11 listed below as known issues | all pass |
| `make test-top TOP_TESTS=top_impl_loss_qpsk` | QPSK loss 0.23 dB at BER 1.3e-3, 1% offset, 100 ppm | at most 0.4 dB |
| `make test-top TOP_TESTS=top_impl_loss_8psk` | 8PSK loss 0.61 dB at BER 1.9e-3, 1% offset, 100 ppm | at most 0.4 dB, missed |
| `make unit-mixer` | NCO spurs 68.3 dB below the carrier | at least 66 dB |
| `make unit-header` | 19,032 header vectors from galois, weights 0 to 6, all 325 R3 patterns | bit-exact |
| `make formal` | 9 proofs pass: 4 unbounded, 5 bounded at depths 10 to 40 (`doc/verification.rst`) | all pass |
| `make coverage` | unit testbenches: 99.5% of RTL lines, 98.7% of branches | 90% |
| `make mutants` | 30 planted faults (deliberate test bugs, `dv/mutants/mutants.tsv`), 28 killed by the unit testbenches, 2 waived with their reasons | all killed, at most 2 waived |
| `make synth` | full design synthesized by the OpenROAD flow: 1,175,713 cells, 187,905 um^2 with the register-file macros. This is three to four times the estimate, mostly constant tables and per-carrier contexts in flops. A first slow-corner report (`syn/sta.tcl`) was dominated by reset recovery paths, because the synchronized reset is unbuffered before placement and the false path did not match the flattened names. Among the data paths it listed, the output-buffer write address into the RAM macros misses by 560 ps. No complete data-path report was produced | 425 MHz, no negative slack |

The following targets of the requirements have no test yet: header decoding by
the second frame in 95% of 200 acquisition trials at 4 dB with offsets up to
10%, the header error rate at 4 dB, and the cycle-slip test of 8PSK at 12 dB
over 10^6 symbols (`top_cycle_slip_8psk` exists as a long run, started with
`make test-top TOP_TESTS=long`, and was not run). `make pnr` is not set up.

## Known issues

The failing top-level tests run in every `make test-top` and are listed with
their reasons in `dv/tests/known_issues.txt`. In short:

- The first frame after acquisition can be loaded with a wrong frequency, so
  8PSK may start in the wrong sector (`top_link_50m_8psk_nopilots`,
  `top_backpressure_long_stalls`, `top_multi_output_stall`).
- A pi/2-BPSK carrier at 1 Msym/s and 10 dB fails every header
  (`top_link_1m_all_mods_mixed_pilots`). QPSK and 8PSK at 1 Msym/s pass.
- Under multi-carrier load near the plan limit a 50 Msym/s carrier can overflow
  the engine input buffer, because its symbol queue withholds room after header
  waits and the engine leaves idle clocks between bursts (about 0.973 outputs
  per busy clock at the plan limit, measured by a probe, against the "no switch
  bubble" rule). This breaks `top_multi_isolation`,
  `top_multi_hol_full_queue` and `top_multi_restart_under_traffic`.
- After a clipping burst over an SOF a false header can be accepted
  (`top_review_s2_clip_over_sof`). A carrier returning from a long absence is
  not reacquired in time (`top_review_s3_vanish_in_search`). A carrier next to a
  20 dB stronger neighbour is not found (`top_review_s5_strong_neighbour`).
- 8PSK implementation loss is 0.61 dB against 0.4 dB (`top_impl_loss_8psk`).
- At roll-off 0.05 a neighbour 20 dB stronger at the band edge costs 0.49 dB at
  2.5 samples per symbol and 1.12 dB at 3, over the 0.4 dB budget, because the
  63-tap RRC cannot reject it (`tools/gen_filter_tables.py --report`).
- A false SOF can still be detected in search (about 3% of random words decode
  as headers within distance 3). The search retune now waits for a decoded
  header.
- The output buffer keeps 25 bits of frame information per beat in a second
  RAM of 2048 x 25 bits beside the 16 KB of LLR storage.
- `sir_fs_est.v` has grown past 600 lines of logic and is due to be split.
