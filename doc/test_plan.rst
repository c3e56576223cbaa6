=========================
Sirsa-DEMOD Test Plan
=========================

1 Verification Environment
==========================

The block is verified at the top level by a C++ testbench around the
Verilator model of ``sir_demod``. The bound SystemVerilog checkers in
``dv/sva`` are compiled in and assertions are on. The model is built with
``--x-assign unique --x-initial unique`` and runs with random initial state
(``+verilator+rand+reset+2`` at a fixed seed). Every test and every random
choice in it uses a fixed seed.

The testbench contains the following parts:

==================  ==============================================================
Part                Function
==================  ==============================================================
Clock and reset     ``clk`` at one sample per cycle, ``rst_n`` asserted with a real
                    falling edge and released between clock edges
Sample driver       one sample of the channel generator on every clock, also while
                    reset is held
APB4 master         setup and access phases, waits on PREADY, records PSLVERR,
                    drives junk address and data while idle. Every access must
                    take 2 wait states, a read of ``FREQ_OFFSET`` 5 and a
                    restart at least 8
AXI4-Stream sink    TREADY always high, random with a seeded probability, or low
                    for long periods. Checks that a beat is held stable until taken,
                    and that TVALID and PREADY stay low while reset is asserted and
                    for the two clocks of its release
Scoreboard          assembles frames per TDEST and compares them with the
                    reference model. Every beat is checked for its header and
                    correction count, flags that only accumulate within a frame,
                    ten LLRs before the last beat, zero LLR slots past the count,
                    zero bits 63:60 and reserved TUSER bits, and clean terminators
Watchdog            every test has a cycle budget. Exceeding it fails the test
Runner              runs the tests by name, each in its own process, two at a time,
                    and prints ``N passed, M failed``
==================  ==============================================================

The expected values come from the reference model in ``dv/model``, which is
written from the specification. No value is taken from the RTL.

1.1 Channel Generator
---------------------

The generator builds frames (SOF, BCH-encoded header, data, pilot blocks) and
maps them to pi/2-BPSK, Gray QPSK and Gray 8PSK. The symbols are shaped by an
RRC filter at 4 samples per symbol and resampled to 425 MS/s by a 24-tap
Kaiser-windowed sinc interpolator with 512 phases and linear interpolation
between phases. Each carrier is then placed at its frequency, and the carriers
are summed. The impairments are listed in the following table.

=========================  ===========================================================
Impairment                 Model
=========================  ===========================================================
AWGN                       complex, set by the Es/N0 of a reference carrier
Frequency offset, drift    constant offset plus a linear ramp
Phase noise                Wiener process, given as rad rms per symbol
Symbol-clock error         ppm, with a linear drift in ppm per second
Two-ray multipath          second ray with a complex gain at a delay in symbols
Carrier absence            carrier off for an interval, returns with a random phase and,
                           if set, its symbol timing moved by a fraction of a symbol
Clipping burst             added noise far above full scale for an interval
Quantization               12 bits, clamped to plus or minus 2047, saturation flag set
                           on every clamped sample
=========================  ===========================================================

The total input power is set to 500 LSB rms (about -12 dBFS), so that AWGN
alone reaches full scale with a probability below 10^-8 per sample.

1.2 Reference Model
-------------------

The model predicts, for every sent frame and carrier, whether its header is
accepted, the 18 header bits, the correction count, the modulation and length,
the number of data symbols and LLRs, the number of beats, the valid LLRs of
the last beat, and the sent bits against which the LLR signs are compared.
The header decoder model is bit-exact: syndromes, Berlekamp-Massey over all
six syndromes with the locator kept to degree 6, Chien search over the 36 kept
positions, and failure when the register length exceeds 3, when the locator
degree differs from the register length or when the root count differs from
the degree. A header decoded to the reserved modulation is returned as
decoded, and the frame model delivers no frame for it. The demapper model is bit-exact to its specification (metric
differences, noise-variance recursion, reciprocal table and Newton step, LLR
scaling). The loops are represented by an ideal floating-point receiver,
which is held to the bounds of section 4.

1.3 Carrier Settings
--------------------

The testbench computes every carrier's settings from its symbol rate Rs, its
frequency f and the longest frame it will carry, with the rules in the
following table (fs = 425 MHz).

=============  ==================================================================
Field          Rule
=============  ==================================================================
``RATIO``      R = floor(fs / (4 Rs)), limited to 2 to 128, the largest R that
               keeps 2 or more samples per symbol after the half-band filter
``SHIFT``      ceil(4 log2 R) - 4
``SPSFRAC``    round((sps - 2) x 256) with sps = fs / (2 R Rs)
``STEP``       round(2 / sps x 2^24)
``FREQ``       round(f / fs x 2^32) modulo 2^32
``SCALE``      round(4096 Rs / fs x 2^14)
``CREDIT``     floor(64 / number of carriers)
gains          TIM_KPA 7, TIM_KIA 14, TIM_KPT 6, TIM_KIT 14, EQ_CMA 7, EQ_LMS 9,
               EQ_LEAK 13, PLL_KPA 7, PLL_KIA 8, PLL_KPT 8, PLL_KIT 11, FOFF 4,
               DGAIN 16 (unity)
``THRESH``     192 (a metric 12 times the noise estimate), or the run's threshold
               option (section 7)
``MISS``       3
``TRKHDR``     2
``HDRTO``      256 clocks, far above the 8-clock decoder latency
``SETTLE``     two of the longest frames plus 256 symbols, so that every dwell
               in search sees an SOF
``LOL``        three of the longest frames plus 256 symbols
``HOLD``       1000 symbols
``REACQ``      four of the longest frames
``SATTH``      16 (6.25%)
=============  ==================================================================

2 Features and Tests
====================

The top-level tests are listed in the following table. A test name selects
it on the runner's command line.

==========================================  ============================================================
Test                                        Feature and check
==========================================  ============================================================
``top_link_50m_<mod>_<pilots>``             one carrier at 50 Msym/s, pi/2-BPSK, QPSK and 8PSK, pilots on
``top_link_10m_<mod>_<pilots>``             and off, offset 0.1% of the symbol rate. Every header,
                                            correction count, frame boundary, TLAST, TDEST and TUSER
                                            field matches the model, LLRs are never zero, hard-decision
                                            errors are within the bound of section 4, and the ``FRAMES``
                                            counter equals the frames closed on the stream
``top_link_1m_all_mods_mixed_pilots``       the same at 1 Msym/s on three carriers at once, one per
                                            modulation, with the pilot flag changing from frame to frame
``top_link_50m_qpsk_rolloff_0p05``          the same checks for QPSK at 50 Msym/s and roll-off 0.05
                                            without pilots
``top_link_50m_long_frame_rolloff_0p05``    QPSK at 50 Msym/s, roll-off 0.05, +100 ppm: three frames of
                                            1024 data symbols, one of 32 blocks (length field 31) and
                                            two more. The frames from the first delivered one on match
                                            the model within the link bound, the long frame is delivered
                                            whole, and at the end the carrier is in frame lock or track
                                            and ``EQ_MAIN`` reads 3
``top_link_50m_qpsk_five_blocks``           QPSK at 50 Msym/s, two frames of one block, two of five blocks
                                            (length field 4) and one more. The frames from the first
                                            delivered one on match the model, and a five-block frame is
                                            delivered whole with ten LLRs in its last beat
``top_header_back_to_back``                 frames with no gap that change modulation, pilots and length
                                            every frame, so every frame waits at the header barrier
``top_header_three_and_four_errors``        headers sent with exactly three errors (corrected, count 3 in
                                            TUSER), with four errors that the code must refuse, and with
                                            the reserved modulation. Refused frames are discarded and
                                            counted, the next frame is delivered, and ``HDR_CORR``
                                            counts exactly the six corrected bits
``top_header_wait_timeout``                 header-wait timeout of 2 clocks, below the header path
                                            latency. No frame leaves and every timeout is counted
``top_reset_mid_traffic``                   reset asserted while a frame is on the stream and an APB
                                            access is in flight. TVALID and PREADY are low while reset
                                            is held, an APB read and a sample are issued in the first
                                            clock after release, and the block then delivers clean frames
``top_reset_idle``                          reset of an idle block (no samples) after two carriers were
                                            configured, the interrupt enabled and a loop snapshot taken.
                                            A read issued in the first clock after the release returns
                                            ``GEN`` = 0, and every global register and every register of
                                            the two carriers (``CFG``, ``ACT``, ``CSTATUS``, ``STICKY``,
                                            counters, loop status) reads its reset value, ``irq`` is low
                                            and no beat leaves
``top_restart_first_access``                restart of an idle carrier with six transfers queued behind
                                            it, the first starting in the clock after the restart's last
                                            wait state. They read the new ``GEN``, the new ``ACT0``,
                                            ``CSTATUS.GEN`` = 1 with ``GUARD`` set, and a shadow write
                                            of ``CFG0`` that leaves ``ACT0`` unchanged
``top_restart_others_streaming``            three carriers at 25 Msym/s, steering off. Carrier 0 is
                                            restarted while a frame of every carrier is open on the
                                            stream, with three reads queued behind the restart, the first
                                            starting in the clock after its last wait state. They read
                                            ``GEN`` = 2, ``CSTATUS.GEN`` = 2 with ``GUARD`` set and an
                                            unchanged ``ACT0``. The open frame of carrier 0 ends with a
                                            terminator that ``TRUNC`` does not count, the frames of every
                                            carrier match the model, and carriers 1 and 2 each equal
                                            their alone run beat for beat
``top_random_initial_state``                two runs with different initial-state seeds give the same
                                            beats in the same clocks
``top_backpressure_random``                 three carriers, TREADY high with probability 0.3. No frame is
                                            truncated, beats of different TDEST interleave, frames match
``top_backpressure_long_stalls``            three carriers, TREADY low for 120,000 of every 200,000
                                            clocks. Truncated frames end with TLAST and the truncation
                                            flag, truncation counters match, frames never mix
``top_register_map``                        reset values, PSLVERR on unmapped and read-only addresses,
                                            byte strobes and field masks, a plan of 377.95 MS/s and
                                            126.15 Msym/s (three carriers at R = 2, twelve at 48 and one
                                            at 35, all at SPSFRAC 255) accepted, refusals for rate
                                            (402.23 MS/s), credit and range with STATUS, STICKY and the
                                            interrupt, generations, and the 1024-clock restart guard
``top_impl_loss_qpsk``                      smoke check of the implementation loss on one seed, section 4
``top_impl_loss_8psk``                      smoke check of the implementation loss on one seed, section 4
``top_impl_loss_qpsk_rolloff_0p05``         the same smoke check at roll-off 0.05
``top_impl_loss_8psk_rolloff_0p05``         the same smoke check at roll-off 0.05
``top_impl_loss_target_*`` (long)           implementation-loss target, six seeds pooled per point,
                                            section 4 (``make impl-loss``)
``top_cycle_slip_8psk``                     cycle-slip target, section 6 (long run)
``top_impair_multipath_*``                  two-ray channel, second ray 0.5 or 1.5 symbols late and 6 or
                                            10 dB down, equalizer in CMA until decision-directed and in
                                            DD-LMS with leakage after, loss bound of section 5.1
``top_impair_leo_drift``                    frequency and symbol-clock drift of a low-orbit pass, loss
                                            bound of section 5.1, six frames of 8 blocks (long run)
``top_impair_leo_drift_short``              the same drift and bound on six frames of 4 blocks
``top_impair_clip_in_track``                5 us full-scale burst over a pilot block in track. The
                                            carrier never leaves frame lock, track or hold, no ``LOL``
                                            event, no slip counted, skips counted, the frame under the
                                            burst is whole and carries ``sat``, the other frames are clean
``top_impair_vanish_mid_frame``             carrier gone in mid-frame for 1200 symbols, back with a new
                                            phase. The open frame ends at its decoded length with TLAST
                                            and ``lostlock``, frames are delivered again from the second
                                            frame that starts after the return at the latest
``top_impair_strobe_wrap``                  45 Msym/s, a strobe dropped every 6.5 engine samples, +100
                                            ppm. Every frame has the model's LLR count, loss bound of
                                            section 5.1
``top_impair_weak_band_edge``               roll-off 0.05, neighbour 20 dB stronger with its band edge on
                                            the weak carrier's, loss bound of section 5.1
``top_loop_status``                         the per-carrier status registers of frequency offset, timing
                                            correction and noise variance against the loop models and
                                            the channel, bounds of section 4.1
``top_header_wait_sample_gaps``             one QPSK carrier at 50 Msym/s (R = 2, SPSFRAC 32), roll-off
                                            0.10, 22 dB, steering off, restarted 256 symbols before its
                                            first SOF. The data of frame 0 carries two more SOFs, each
                                            with a header word that the decoder refuses, so that two
                                            free detections fall in acquire before the confirming SOF.
                                            The same samples are sent twice with a block reset between,
                                            once on every clock and once with gaps (1 to 16 clocks after
                                            every other sample on average, 1 to 6,000 clocks after about
                                            one sample in 2,000). Every beat (TDATA, TUSER, TLAST, TDEST)
                                            and the ``HDR_FAIL`` count are equal in the two runs, and
                                            frames are delivered
``top_header_wait_unconfigured_signal``     one QPSK carrier at 50 Msym/s, roll-off 0.35, 22 dB, frames of
                                            length field 0 without pilots, beside an unconfigured 8PSK
                                            signal of the same power (20 Msym/s, roll-off 0.10, 100 MHz
                                            below). Frame 0 carries two more SOFs with refused headers,
                                            as above. No bound checker fires, the carrier ends in frame
                                            lock or track, its frames match the model within the link
                                            bound and no other carrier delivers a beat
``top_isolation_restart_near_headers``      the carrier of ``top_header_wait_sample_gaps`` (carrier A,
                                            ``CREDIT`` 32), steering off, in two feeds: alone on the
                                            input with that test's samples, and beside a QPSK signal at
                                            50 Msym/s and roll-off 0.35 placed 131 MHz below it. A second
                                            slot (R = 2, SPSFRAC 32) is tuned there and is either
                                            configured once or restarted at a fixed offset from the input
                                            clock of every SOF of A that the guard allows (six offsets
                                            from -200 to +800 clocks). In every run A's beats (TDATA,
                                            TUSER, TLAST, TDEST) and ``HDR_FAIL`` equal those of the run
                                            of the same feed with the second slot disabled
``top_isolation_out_of_plan_overflow``      carrier A and the two feeds as above, beside a slot at R = 2
                                            and SPSFRAC 32 whose ``STEP`` (2^26 - 1 with ``HDRTO`` 65535,
                                            or 1.5 x 2^24) puts it outside the plan. That slot's ``OVF``
                                            counter must count, or the case was not reached. A's ``OVF``
                                            stays 0, and A's beats and ``HDR_FAIL`` equal those of the
                                            run with the slot disabled
``top_reg_values_extremes``                 three carriers at 25 (QPSK), 12.5 (8PSK) and 25 Msym/s
                                            (QPSK), 18 dB, steering off, each with a signal. Carrier 2
                                            is restarted under a frame, retuned by 0.4% of its symbol
                                            rate, shadow-written without a restart and retuned back
                                            under a frame. Every settings field of carrier 2 is then set
                                            to its minimum, maximum and a middle value in turn
                                            (``RATIO`` 2, 128 and 65, ``CREDIT`` 1 to the credit left),
                                            each with a restart and 1,800 clocks of dwell, then refused
                                            values (``RATIO`` 0, 1, 129, 255, ``CREDIT`` 0, one past the
                                            credit left, 255) and writes of ``INT_ENABLE``,
                                            ``INT_STATUS``, ``STICKY``, ``CNT_CLR`` and ``RESTART`` (GO
                                            set) at their extremes, and last ``CTRL`` is toggled in
                                            every run. Each restart is accepted or refused as the plan
                                            check of the interface specification (section 5.5) decides,
                                            with the right ``STATUS`` reasons and ``ACT`` words. Carrier
                                            2 never overflows within the plan later than 1,100 clocks
                                            after its restart, ``TRUNC`` stays 0, ``FRAMES`` equals its
                                            frames closed whole, ``STICKY``, ``INT_STATUS``, ``CSTATUS``
                                            and ``GEN`` hold no bit outside their fields, a terminator
                                            follows only a restart, and every other frame has the beats
                                            and last-beat LLR count of its own header. Carriers 0 and 1
                                            give the beats and counters of their alone runs up to the
                                            first ``CTRL`` write, and their frames match the model in
                                            the shared and the alone runs
``top_reg_values_random`` (long)            the feed of ``top_reg_values_extremes`` with 16 seeds of
                                            random steps on carrier 2 (even seeds) or carriers 1 and 2
                                            (odd seeds): settings with each field kept or drawn over its
                                            whole width (``RATIO`` and ``CREDIT`` mostly within the plan
                                            check), shadow writes alone, restarts alone and under a
                                            frame, and writes of ``CNT_CLR``, ``STICKY``, ``INT_ENABLE``
                                            and ``INT_STATUS``, 1,600 to 61,600 clocks apart over
                                            420,000 clocks, steering off. The checks of
                                            ``top_reg_values_extremes``, and the other carriers equal
                                            their alone runs over the whole run
``top_reg_values_in_lock`` (long)           the feed of ``top_reg_values_extremes``, one child run for
                                            each field that acts once the carrier has acquired (the
                                            twelve loop and equalizer gains, ``DGAIN``, ``THRESH``,
                                            ``MISS``, ``TRKHDR``, ``HDRTO``, ``SETTLE``, ``LOL``,
                                            ``HOLD``, ``REACQ``, ``SATTH`` and ``SCALE``) at its minimum
                                            and at its maximum, set on carrier 2 at bring-up and held
                                            for eight of its frames. The checks of
                                            ``top_reg_values_extremes`` without ``CTRL`` writes, and
                                            carriers 0 and 1 equal their alone runs over the whole run
``top_loops_out_of_plan_beside_in_plan``    carrier B at R = 2, SPSFRAC 0 and ``STEP`` 1.001, 1.002 or
                                            1.003 x 2^24, accepted and outside the plan, with a QPSK
                                            signal at the rate of its ``STEP`` (53.2 Msym/s), beside an
                                            in-plan QPSK carrier A at 40 Msym/s, both at 22 dB, steering
                                            on, one child run per ``STEP``. No checker fires, A's ``OVF``
                                            stays 0, and A's frames match the model within the link bound
                                            from the first delivered one on
``top_level_full_scale_shift0``             one QPSK carrier at 50 Msym/s (R = 2, ``SHIFT`` 0), roll-off
                                            0.35, 20 dB, input at 850 LSB rms with no sample clipped
                                            (counted on a copy of the channel). The carrier reaches track
                                            and its frames match the model within the link bound at 20 dB
``top_output_credit1_8psk``                 one carrier at 50 Msym/s with ``CREDIT`` 1 and TREADY high on
                                            every clock, frames alternating QPSK (205 beats) and 8PSK
                                            (308 beats). No frame is truncated, every frame has the
                                            model's beat count, ``TRUNC`` reads 0 and at least two whole
                                            8PSK frames leave
``top_loops_offload_transient``             one carrier at 50 Msym/s, QPSK and 8PSK frames in turn, 20 dB,
                                            offset 2.4% of the symbol rate, ``FOFF`` 4, four seeds in
                                            child runs. ``CTRL.STEER_EN`` is cleared for 100 to 3,000
                                            clocks at a time, with 100 to 3,000 clocks set between, until
                                            the carrier is read in frame lock, and set from then on.
                                            ``FREQ_OFFSET`` must then hold less than half of the offset
                                            (the confirming retune was dropped, so carrier recovery
                                            carries the offset), and ``FREQ_OFFSET`` must move by an
                                            offload later, or the case was not reached. No LLR sign of a
                                            delivered frame is wrong and at least three frames are
                                            delivered
``top_loops_offload_transient_foff9``       the same with ``FOFF`` 9
==========================================  ============================================================

The block reset and the carrier restart are each tested alone, in
mid-traffic and with an access in the first clock after they end. The tests
are listed in the following table.

===============  ==============================  =====================================  ==================================
Reset            Alone                           In mid-traffic                         Access in the first clock after
===============  ==============================  =====================================  ==================================
Block reset      ``top_reset_idle``              ``top_reset_mid_traffic``              ``top_reset_idle``,
                                                                                        ``top_reset_mid_traffic``
Carrier restart  ``top_restart_first_access``    ``top_multi_restart_under_traffic``,   ``top_restart_first_access``,
                                                 ``top_restart_others_streaming``       ``top_restart_others_streaming``
===============  ==============================  =====================================  ==================================

The block reset in mid-traffic is asserted with a frame on the stream and an
APB transfer in flight, and an APB read and a sample follow in the first
clock after the release. ``top_multi_restart_under_traffic`` restarts a
carrier while its own frame is on the stream, and
``top_restart_others_streaming`` while a frame of every carrier is, with APB
reads in the first clock after the restart. The restart guard is tested by
``top_register_map``, and a restart that moves a carrier while others run by
``top_retune_others_bit_exact``.

2.1 Sixteen Carriers, Retunes and Acquisition
---------------------------------------------

The full-plan test uses the plan in the following table. Every carrier runs
at SPSFRAC 255 (2.996 samples per symbol), which carries the most filtered
rate per symbol. The symbol rates sum to 127.78 Msym/s, within the 128 Msym/s
rule of the plan check, and the filtered rate is 382.84 MS/s (rate weights
118075 of 123361). No plan within the symbol-rate rule passes 3 x 128 =
384 MS/s, because no carrier reaches 3 samples per symbol, so the 400 MS/s
rule can no longer be reached. Carriers are placed side by side from
-200 MHz with equal guards and at the same power, and carrier 0 has Es/N0 =
18 dB. Frames carry 1,024 data symbols, so the pilot flag is sent in the
header but no pilot block follows.

=======  ===========  ====  =======  ==========  ========  ======
Carrier  Rate Msym/s  R     SPSFRAC  Modulation  Roll-off  Pilots
=======  ===========  ====  =======  ==========  ========  ======
0        35.463       2     255      QPSK        0.05      off
1        23.642       3     255      8PSK        0.10      on
2        2.955        24    255      pi/2-BPSK   0.20      off
3        11.821       6     255      8PSK        0.35      on
4        8.866        8     255      QPSK        0.05      off
5        7.093        10    255      pi/2-BPSK   0.10      on
6        5.911        12    255      8PSK        0.20      off
7        5.066        14    255      QPSK        0.35      on
8        4.433        16    255      pi/2-BPSK   0.05      off
9        3.940        18    255      8PSK        0.10      on
10       3.546        20    255      QPSK        0.20      off
11       3.224        22    255      pi/2-BPSK   0.35      on
12       2.955        24    255      8PSK        0.05      off
13       2.955        24    255      QPSK        0.10      on
14       2.955        24    255      pi/2-BPSK   0.20      off
15       2.955        24    255      8PSK        0.35      on
=======  ===========  ====  =======  ==========  ========  ======

The first frame of every carrier is preceded by filler chosen so that one
header of every carrier ends on the sample bus in the same clock, the header
of the fourth frame of the slowest carriers. A carrier delivers its third
frame first when the header of its first frame decodes, because the second
frame confirms that header and its data is discarded, and its fourth frame
first when one header fails before. Steering is off. The clock counts of the
runs are printed at the start of the test log. The shared run and the 16
alone runs are child processes of the test, as many at a time as the
runner's ``--jobs``. Each alone run lasts until its carrier's aligned frame
has started on the stream. The 17 runs take too long for CI, so
``top_multi_full_plan`` is a long test (``make full-plan``), and
``make test`` runs ``top_multi_full_plan_subset``, the same shared run with
the alone runs of carriers 0, 1 and 15 only.

The worst plan that the plan check accepts for the frame synchronizer's
header jobs holds two carriers at 50 Msym/s and fourteen at the highest
equal rate that keeps the sum within 128 Msym/s, as listed in the following
table. It sums to 127.96 Msym/s and 268.63 MS/s (weights 82854).
``top_multi_worst_plan_aligned`` (long) runs it as the full-plan test runs the
full plan, with the same alignment, ``top_multi_worst_plan_fast_pair`` runs
it with alone runs of the fast pair only, and ``top_multi_fast_same_lane``
runs it with the two fast carriers on one lane.

==========  ===========  ====  =======  ===========================  ===========================
Carrier     Rate Msym/s  R     SPSFRAC  Modulation                   Roll-off, pilots
==========  ===========  ====  =======  ===========================  ===========================
0           50           2     32       QPSK                         0.35, off
1           50           2     32       8PSK                         0.20, on
2 to 15     1.9969       53    2        as in the full plan          0.05 to 0.35 by k mod 4,
                                                                     on for odd k
==========  ===========  ====  =======  ===========================  ===========================

The tests are listed in the following table. Tests marked long run only by
name or from their make target.

=========================================  ==============================================================
Test                                       Feature and check
=========================================  ==============================================================
``top_multi_full_plan`` (long)             the full plan with TREADY high with probability 0.5. Every
                                           carrier's frames match the model in the shared run and in its
                                           alone run, the first delivered frame of every carrier is one
                                           of its first four, every alone run is a bit-exact prefix of
                                           its carrier's shared stream and reaches its aligned frame, and
                                           ``OVF``, ``SKIP`` and ``TRUNC`` read zero on every carrier
``top_multi_full_plan_subset``             the shared run of ``top_multi_full_plan`` with all its checks,
                                           and the alone runs of carriers 0 and 1 (35.46 and 23.64
                                           Msym/s) and 15 (2.955 Msym/s, 8PSK with pilots), each a
                                           bit-exact prefix of its shared stream
``top_multi_worst_plan_aligned`` (long)    the worst plan with the alignment and every check of
                                           ``top_multi_full_plan``
``top_multi_worst_plan_fast_pair``         the worst plan with the two 50 Msym/s carriers on different
                                           lanes, run as ``top_multi_fast_same_lane`` runs its pairs:
                                           the first header of every slow carrier ends with headers of
                                           the pair, and each fast carrier's alone run is a bit-exact
                                           prefix of its shared stream
``top_multi_plan_refused``                 four parts, each from reset. The full plan is accepted, and
                                           of the steps of one carrier by one in ``RATIO`` or ``SPSFRAC``
                                           that take it past the 400 MS/s rule or past 128.0047 Msym/s
                                           (exact weight above 631636), the one that adds the least
                                           symbol rate (carrier 9 from R = 18 to 17, 128.01 Msym/s) is
                                           refused. Two 50 Msym/s carriers (R = 2, SPSFRAC 32) are
                                           accepted and a third is refused at 150 Msym/s and 318.75
                                           MS/s. A plan of exactly 128 Msym/s (50, 50, 25, 2 and 1
                                           Msym/s at R = 2, 2, 4, 50 and 100, all at SPSFRAC 32) is
                                           accepted, and its 1 Msym/s carrier at SPSFRAC 29 (128.0055
                                           Msym/s, the least step past 128.0047 Msym/s) is refused. The
                                           example of the interface specification, two carriers at R =
                                           2 and fourteen at R = 50 (weight 631628), is accepted and one
                                           of the fourteen at R = 49 (weight 631829) is refused. Each
                                           refusal ends with PSLVERR, ``STATUS`` names the carrier and
                                           exactly the broken rules (``REFUSED_SYMRATE`` in every case,
                                           ``REFUSED_RATE`` only where the rate weights pass 123361),
                                           ``INT_STATUS``, ``STICKY`` and ``irq`` show ``REFUSED``, and
                                           ``GEN`` and every ``ACT`` word are unchanged. Every plan of
                                           the multi-carrier tests is checked against both weight sums
                                           of the plan check before it is used
``top_multi_fast_same_lane``               the worst plan with both 50 Msym/s carriers on one lane of the
                                           frame synchronizer's job engine, on carriers 0 and 2 and then
                                           on 1 and 3. The pair's frames start on the same symbol, and
                                           the first header of every slow carrier ends in the clock of
                                           the pair's headers. TREADY is high with probability 0.5. Every
                                           carrier's frames match the model, a carrier with three
                                           finished frames delivers one of its first three first, each
                                           fast carrier delivers its frame of that clock, its alone run
                                           is a bit-exact prefix of its shared stream, and ``OVF``,
                                           ``SKIP`` and ``TRUNC`` read zero on every carrier
``top_multi_isolation``                    16 carriers at 127.5 Msym/s and 269.06 MS/s (50, 25, 25 and
                                           12.5 Msym/s and twelve at 1.25 Msym/s), steering off. Carriers
                                           0, 2 and 3 each run alone on the same feed with the others
                                           disabled, and each alone stream is a bit-exact prefix of its
                                           shared stream. The shared frames match the model and no
                                           carrier overflows
``top_multi_hol_full_queue``               the plan of ``top_multi_isolation`` with carrier 0 outside the
                                           plan (largest ``STEP``, 56 Msym/s at R = 2, while the plan
                                           check sees its ``SPSFRAC`` rate of 50 Msym/s). Carrier 0
                                           overflows and counts it, no other carrier overflows, and
                                           carriers 1 to 3 deliver every frame after their first (at
                                           least 8, 8 and 2) matching the model
``top_multi_restart_under_traffic``        the same plan, carrier 0 restarted at a seeded random clock,
                                           again at once (held by the guard) and while its frame is on
                                           the stream. Pulses are 1024 clocks apart or more, an open
                                           frame ends with a terminator and otherwise a new frame
                                           follows, ``GEN`` wraps to 0, ``TRUNC`` reads 0, two frames
                                           after the last restart match the model, and every other
                                           carrier's stream equals that of a run without restarts
``top_multi_output_stall``                 16 carriers at 125.02 Msym/s (fourteen at 8 and two at 6.5
                                           Msym/s) with four pages each, six TREADY stalls of 15,000 to
                                           30,000 clocks with releases of 33 to 1,500 clocks. Frames
                                           match the model with truncation allowed, no frame is left open
                                           before the next, ``TRUNC`` lies between the terminators seen
                                           and those plus the missing frames, ``FRAMES`` equals the
                                           frames closed whole, a truncation is seen and no carrier
                                           overflows
``top_noise_only_search``                  a carrier slot fed with noise alone (500 LSB rms) in search
                                           at the default threshold for 10^5 symbol periods at
                                           50 Msym/s. No beat leaves and ``FRAMES`` stays zero. The
                                           log gives ``HDR_FAIL``, ``HDR_CORR``, ``SOF_MISS``, the
                                           decoded false headers (retunes from a cleared
                                           ``FREQ_OFFSET``) and the entries to frame lock
``top_noise_only_search_long`` (long)      the same for 10^6 symbol periods
``top_retune_two_carriers_same_clock``     two carriers at 25 Msym/s with the same frame timing and
                                           offsets of +7% and -9%, steering on. Both deliver frames that
                                           match the model from the third frame at the latest, and each
                                           ``FREQ_OFFSET`` reads its own offset within 0.5% of the
                                           symbol rate
``top_retune_clears_steering``             a signal at +9% is acquired on a slot and vanishes, the slot
                                           must pass through search, and a second signal at -9% on the
                                           same slot must then be acquired and match the model,
                                           except that the first frame of the second signal may
                                           carry the slip flag (carrier recovery specification,
                                           section 5). ``FREQ_OFFSET`` must read +9% in track, 0
                                           at the first reading in search and -9% at the end,
                                           each within 0.5%
``top_retune_settle_timeout``              ``SETTLE`` = 32 symbols, below the 64-symbol settle wait, at
                                           +5%. The carrier must leave search and be seen in search
                                           again afterwards
``top_retune_others_bit_exact``            carrier 0 is moved by a new ``FREQ`` and a restart to another
                                           signal while three carriers run, steering off. Carrier 0
                                           delivers the new signal's frames, and each of the three
                                           others gives the same beats as its alone run. Both runs
                                           stop at one clock, so the counts may differ by the one
                                           beat that the shared run's latency pushes past the end
``top_acq_confirm_early_late``             QPSK at 50 Msym/s and 13 dB, steering on, two runs. In the
                                           first, frame 0 is sent one data symbol short, so the SOF that
                                           confirms its header comes one symbol early, and frame 5
                                           follows one filler symbol, so its SOF comes one symbol late in
                                           lock. The second run has the confirming SOF one symbol late
                                           and the SOF of frame 5 one symbol early (frame 4 short). In
                                           both, frame lock is entered after the SOF of frame 1 and kept,
                                           ``SOF_MISS`` reads 0, no ``LOL`` event is set, and the frames
                                           from frame 2 on are delivered and match the model. The symbols
                                           left off a short frame are not compared
``top_acq_trials_subset``                  trials 0 to 2 of the acquisition list (+10% and -10% at
                                           50 Msym/s, -10% at 1 Msym/s), all must pass
``top_acq_trials`` (long)                  the 200 trials of ``dv/tests/cases/acq_trials.txt``. At least
                                           190 must pass
``top_header_error_rate`` (long)           the three runs of ``dv/tests/cases/header_error_rate.txt``,
                                           at least 3,000 headers in track, failure rate at most 1%
=========================================  ==============================================================

A header window of the full-plan cover point starts in the clock in which
the last sample of the header is on the sample bus and ends in the clock of
the first beat of its frame on the stream. The header wait of the frame
synchronizer lies inside this window, which is all that the ports show of
it. The cover point is reached when the 16 windows of the aligned frames
share a clock, and the test fails when they do not.

An acquisition trial is one carrier of QPSK at Es/N0 = 4 dB with the rate,
offset, initial phase, timing offset and roll-off of its line in the list.
Trials 0 to 3 hold the extremes (+10% and -10% at 50 Msym/s and at
1 Msym/s), the others are drawn uniformly, and even trials use roll-off 0.05
and odd ones 0.35. A trial passes when the header of the first or the
second frame of the stream (frame 0 or 1) decodes to the sent word, seen at
the ports, and no wrong header is shown or delivered. The ports show a
header in two ways: ``HDR_STATUS`` with ``RESULT`` decoded, and the
``TUSER`` header of a frame's first beat, whether or not the frame has ended
when the trial stops. A new snapshot is read with ``CSTATUS`` every 64
clocks. Two results that the header status shows lie at least an SOF apart
(272 clocks at 50 Msym/s), so no result is overwritten between two reads. A
wrong header is a decoded ``HDR_STATUS`` or a ``TUSER`` header whose 18
bits no sent frame carries. A trial in which a check of the testbench fails
(for example a frame that starts while the previous one is open, or an APB
transfer with the wrong number of wait states) fails too. The testbench finds the header
status by a read of 0x200, which is carrier 8's ``FREQ_OFFSET`` in the
layout with ``HDR_STATUS`` and unmapped in the layout before it. A header
found in search stays pending until its confirming SOF and the data of the
confirming frame is discarded, so frames 0 and 1 reach ``TUSER`` only when
one of them is delivered, and without the header status a trial cannot pass.

Beside the verdict each trial reports whether it was confirmed by the
second frame (``CSTATUS.ACQ`` first read in frame lock or track between the
SOFs of frames 1 and 2 on the sample bus) and which frame it delivered
first. The run prints the number of trials confirmed by the second frame,
the number of those that delivered frame 2 first, and the number of trials
for each first delivered frame.

A failed trial is given one of the following classes: a failed check of
the testbench, a wrong header delivered, a wrong header shown in
``HDR_STATUS``, or no header of frames 0 and 1 seen, with ``HDR_STATUS`` not
mapped, with failed headers or otherwise. The log adds its course of acquisition: confirmed by frame 1
with frame 2 delivered, a frame delivered before frame 2, confirmed from
frame 2 on, frame lock before the second SOF, lost after lock, confirmed by
frame 1 with frame 2 not delivered, frame lock without a delivered frame,
a confirming SOF missed, every header failed, a header still unconfirmed at
the end, or never detected.

A header of the error-rate runs counts when its frame's SOF is on the sample
bus after the carrier was first read in track. It fails when no frame with
that header leaves on the stream, and a frame whose header was sent by no
frame counts as a failure too. The 95% upper bound is the one-sided
Clopper-Pearson bound.

The channel generator and the models are checked on their own by
``make test-model``. Its checks are listed in the following table.

==============================  ===============================================================
Check                           Pass condition
==============================  ===============================================================
BCH generator and decoder       g(x) and 480 received words (error weights 0 to 7) agree with
                                vectors from galois and an exhaustive bounded-distance search
Gray mapping and frame layout   adjacent 8PSK points differ in one bit, frame lengths
Ideal receiver                  matched filter at the true instants through the demapper model,
                                LLR signs match the sent bits within the bound of section 4
                                at BER near 2e-3 for all three modulations
Demapper model                  seed table, reciprocal error below 3e-4, metric differences
                                equal max-log over the listed points, no zero or wrong-sign LLR
Clean signal                    MER above 40 dB at roll-off 0.05 and 0.35
Es/N0                           measured within 0.25 dB at 1, 10 and 50 Msym/s
Frequency offset and drift      offset within 1 kHz, drift within 5%
Phase noise                     increment rms within 10% of the setting
Timing offset and clock error   offset within 0.02 symbol, clock error within 8 ppm, timing
                                drift within 15%
Two-ray multipath               echo gain within 0.03 of the setting
Sum of carriers                 Es/N0 of a weak carrier next to one 20 dB stronger
Clipping burst and quantizer    burst samples flagged, no flag outside, every sample in range
Carrier absence                 no signal during the gap, same power after it
==============================  ===============================================================

2.2 Review Tests
----------------

The tests of the later design review findings R16 to R18 are listed in the
following table. Each checks the delivered frames against the model at the
link allowance of section 4.

=========================================  ============================================================
Test                                       Feature and check
=========================================  ============================================================
``top_review_r16_gear_isolation``          steering off. Carrier 0 (QPSK, 10 Msym/s, roll-off 0.05, 13
                                           dB) runs once alone and once beside carrier 1 (8PSK, 50
                                           Msym/s, roll-off 0.35, same Es/N0) on the same feed.
                                           ``TIM_KPT`` and ``TIM_KIT`` are one and two steps above
                                           ``TIM_KPA`` and ``TIM_KIA``, so the timing loop changes gear
                                           at the entry to frame lock. Every beat of carrier 0 in the
                                           alone run (data, TUSER and TLAST) equals the same beat of
                                           the shared run, the carrier is read in frame lock or track
                                           in both runs, and at least four of its frames start on the
                                           stream after that reading
``top_review_r18_false_header_far``        QPSK at 50 Msym/s and 13 dB on one slot, steering on. A lone
                                           frame at -7% of the symbol rate, whose header decodes and
                                           names length field 31, sends its filler from the start, its
                                           SOF, header and 136 data symbols, and then stops. A frame
                                           stream at +8% starts with filler there and sends its first
                                           SOF 273 symbols (a quarter frame) after the lone header. The
                                           carrier must be in acquire with ``HDR_FAIL`` at 0 when the
                                           lone frame stops, or the case was not reached. The first
                                           frame of the stream on the output is frame 3 at the latest,
                                           every finished frame after it is delivered, no frame carries
                                           the lone header, and ``FREQ_OFFSET`` reads +8% within 0.5%
                                           of the symbol rate at the end
``top_review_r17_false_header_near``       the same with the lone header at +5% and the stream at +2%
``top_review_r18_pending_steering``        the placement and seeds of ``top_review_r18_false_header_far``
                                           up to the SOF of the stream's frame 1, which confirms its
                                           frame 0. ``FREQ_OFFSET`` is read every 500 clocks and must
                                           read exactly 0 until that SOF, because no retune is made for a
                                           pending header, and acquire must be read between the lone
                                           header and the stream's first SOF
``top_review_r17_pending_steering``        the same with the placement of
                                           ``top_review_r17_false_header_near``
=========================================  ============================================================

The two ``_pending_steering`` tests end before a frame is delivered and
check the steering only.

2.3 Acquisition Transitions
---------------------------

The tests of the following table reach the transitions of the acquisition
specification (section 5.2) that the link and impairment tests do not. Each
runs one QPSK carrier at 50 Msym/s, 13 dB and an offset of 0.1% of the symbol
rate, with frames of 1,024 data symbols, and follows ``CSTATUS.ACQ`` every
500 clocks, or every 16 clocks plus the read around a state that lasts only
a few hundred clocks. A state sequence is checked as the states read in
order, and the frames that must be delivered are checked against the model
at the link allowance of section 4.

=============================================  ============================================================
Test                                           Feature and check
=============================================  ============================================================
``top_cover_disable_in_track``                 a shadow write of ``ENABLE`` = 0 in track changes nothing,
                                               and the restart that loads it takes the carrier to search,
                                               where it stays. ``ACT0.ENABLE`` reads 0, ``GEN`` has
                                               advanced, ``FREQ_OFFSET`` reads 0, the frame open on the
                                               stream ends with a terminator that ``TRUNC`` does not
                                               count, and no other beat follows
``top_cover_clip_in_frame_lock``               ``TRKHDR`` = 15 keeps the carrier in frame lock. A 5 us
                                               burst in the data of frame 3 gives hold and a return to
                                               frame lock, no ``LOL`` event, the frame under the burst
                                               whole with ``sat`` and every other frame from frame 2 clean
``top_cover_vanish_in_frame_lock``             ``TRKHDR`` = 15 and ``MISS`` = 0. The carrier vanishes in
                                               frame 3 and returns 200 symbols after frame 4's SOF. The
                                               missed SOF of frame 4 gives reacquire within 300 symbols of
                                               its last symbol, one ``SOF_MISS`` and the ``LOL`` event,
                                               frame 5 detected in reacquire gives frame lock, the
                                               steering stays within 0.2% of the symbol rate of the
                                               offset, and frame 5 and every later frame are delivered
``top_cover_hold_timeout``                     a 1,200-symbol burst in frame 4 outlasts ``HOLD`` (1,000).
                                               Hold, reacquire and frame lock follow in that order and
                                               never search or acquire, the hold lasts 8 to 8.5 clocks per
                                               ``HOLD`` symbol (the issue spacing), the ``LOL`` event is
                                               set, and frame 6 and every later frame are delivered clean
``top_cover_confirming_header_fail``           the headers of frames 1 and 3 carry four errors that the
                                               model refuses. At least one of them follows a pending
                                               header, and that one reads acquire and then search, with
                                               one ``HDR_FAIL``. ``FREQ_OFFSET`` stays 0, no ``LOL`` event,
                                               the carrier then reaches frame lock, no frame before frame
                                               6 is delivered and every frame after the first delivered
                                               one is
``top_cover_pending_window_passed``            a lone SOF and decodable header naming the shortest frame,
                                               200 data symbols and then noise. Acquire while the header
                                               is pending, search within 300 symbols after its window,
                                               one ``SOF_MISS``, no ``HDR_FAIL``, no ``LOL`` event,
                                               ``FREQ_OFFSET`` 0 and no frame delivered
``top_cover_reacquire_timeout_in_header``      steering off until track, then on, ``MISS`` = 0 and
                                               ``SETTLE`` = 48. The carrier vanishes in frame 3, the
                                               missed SOF of frame 4 gives reacquire, and ``REACQ``
                                               expires while the header of frame 6, detected in
                                               reacquire, is being decoded. The states read reacquire,
                                               search, acquire (the header decoded in search) and search
                                               (the settle wait of the steering clear times out), with
                                               no ``HDR_FAIL`` and ``FREQ_OFFSET`` 0. With steering off
                                               again the carrier locks on frames 7 and 8 (acquire, then
                                               frame lock or track, since frame lock can last one
                                               clock and track is entered only from it). Frame 6, left
                                               open by the settle timeout, is closed by a terminator when
                                               frame 9 starts and frame 9 is dropped whole (``TRUNC`` 2,
                                               interface specification, section 7.2), so frame 10 and
                                               every later frame are delivered
=============================================  ============================================================

2.4 Replaced Detections
-----------------------

The tests of the following table place a replacing detection or header at
the symbol that the frame synchronizer specification (sections 7 and 8)
makes critical. Each runs QPSK at 50 Msym/s and roll-off 0.35 with frames of
1,024 data symbols and steering on. Symbol positions are counted from the
first symbol that the channel generator sends, and each test fails when a
frame was not sent where it was placed.

=============================================  ============================================================
Test                                           Feature and check
=============================================  ============================================================
``top_replace_in_header_window``               two runs at 20 dB, with ``THRESH`` = 8 and 12. A lone SOF at
                                               +3% of the symbol rate takes symbols 256 to 287 and is
                                               followed by one header symbol. A frame stream at +0.1% then
                                               takes the slot, its first SOF at symbols 289 to 320, so it is
                                               detected inside the lone header window (288 to 323) and the
                                               lone header ends three symbols after that detection. Frame
                                               lock is entered after the SOF of frame 1, frame 2 is the
                                               first delivered, every finished frame after it is delivered
                                               without a bit error, no frame carries the lone header and no
                                               checker fires
``top_replace_late_edge``                      13 dB, ``THRESH`` of section 1.3. The header of frame 0 (SOF
                                               at symbol 256) is found in search and stays pending, so its
                                               window is symbols 1378 to 1380. Frame 0 is sent without its
                                               last 36 data symbols, so frame 1's SOF takes symbols 1312 to
                                               1343 and its first data symbol is 1380, the late edge, where
                                               its header replaces the pending one. ``CSTATUS.ACQ`` reads
                                               acquire every 16 clocks from 200 symbols before frame 1's
                                               SOF to 400 symbols after the window, ``irq`` stays low with
                                               ``SOF_MISS`` and ``LOL`` enabled, and ``SOF_MISS``,
                                               ``STICKY`` and ``INT_STATUS`` then show neither event.
                                               Frame lock is entered after the SOF of frame 2, frame 3 is
                                               the first delivered, and every finished frame after it is
                                               delivered and matches the model at the link allowance of
                                               section 4
=============================================  ============================================================

2.5 Thresholds, False Detections and Header Status
--------------------------------------------------

The tests of the following table check that every value of ``THRESH``
keeps the invariants, that a false detection does not hide a true SOF or
another carrier's stream, and that the header status shows each header
result. Unless stated, a carrier is QPSK at 50 Msym/s and roll-off 0.35
with frames of 1,024 data symbols and steering on, a state is read every
500 clocks, and the delivered frames are checked against the model as in
section 2.4. The near-zero threshold is ``THRESH`` = 0, at which every local
peak of the metric is a detection. At ``THRESH`` = 1 the noise estimate
creeps up while the metric stays above the threshold, and carrier 0 of
``top_r27_noise_carrier_share`` failed only 7 headers in 9,000 symbol
periods. An alone run is the same feed and
APB traffic with every other carrier disabled, and its beats must be a
prefix of the carrier's beats in the shared run.

=================================================  ============================================================
Test                                               Feature and check
=================================================  ============================================================
``top_cover_confirming_header_fail_thresh8``       ``top_cover_confirming_header_fail`` with ``THRESH`` = 8
``top_cover_reacquire_timeout_in_header_thresh8``  ``top_cover_reacquire_timeout_in_header`` with ``THRESH`` = 8
``top_multi_full_plan_thresh8`` (long)             ``top_multi_full_plan`` with ``THRESH`` = 8
``top_multi_full_plan_thresh6`` (long)             ``top_multi_full_plan`` with ``THRESH`` = 6, the low value of
                                                   ``top_r21_low_thresh_sixteen``
``top_r21_low_thresh_sixteen``                     sixteen carriers, steering off, ``THRESH`` = 6, which gives a
                                                   false detection every few hundred symbols on noise. Carrier 0
                                                   sends frames in pi/2-BPSK and carrier 15 in 8PSK, both at 30
                                                   Msym/s (R = 3) and 16 dB, and the fourteen others noise alone
                                                   at 3.9 Msym/s (R = 27), so each job lane holds both kinds
                                                   (114.6 Msym/s, 251.9 MS/s). No checker fires, no watchdog
                                                   expires, every carrier with frames delivers frames that match
                                                   the model from frame 3 at the latest, and no carrier
                                                   overflows. Each carrier with frames also runs alone, and the
                                                   fourteen noise carriers run together without them. In each of
                                                   these runs every enabled carrier's beats are a prefix of its
                                                   shared beats
``top_r21_noise_detection_rate``                   one noise carrier as in ``top_r21_low_thresh_sixteen`` (3.9
                                                   Msym/s, roll-off 0.10) at ``THRESH`` = 6 for 5,000 symbol
                                                   periods, with ``HDR_STATUS`` and ``CSTATUS`` read every 64
                                                   clocks. The failed headers (``HDR_FAIL``) and the new decoded
                                                   results, or the entries to acquire where they are more, must
                                                   number at least 10, one per 500 symbol periods, so that the
                                                   low value is shown to give a false detection every few
                                                   hundred symbols. No beat leaves
``top_r22_decoy_before_sof``                       three runs at 20 dB. A decoy SOF 2 dB below the stream starts
                                                   at symbol 256 and is cut where the stream's first SOF starts,
                                                   26, 28 and 30 symbols later, so the two SOFs overlap and the
                                                   true SOF ends inside the decoy's window. The decoy holds only
                                                   its first spacing - 1 correlation products, so its metric over
                                                   the window energy (about 16, 20 and 25 without noise) is below
                                                   that of the true SOF (31) and above ``THRESH`` = 12. Frame lock
                                                   is read after the SOF of frame 1, frame 2 is the first
                                                   delivered, every finished frame after it is delivered and no
                                                   frame carries the decoy header
``top_r29_decoy_level_step``                       the same at spacing 26 with the decoy 6 dB above the stream,
                                                   so the level steps down by 6 dB between the two SOFs. The
                                                   decoy's raw metric is many times that of the true SOF, and its
                                                   metric over the window energy (about 25) is below it
``top_r22_decoy_detected``                         the four decoys of the two tests above, with their levels,
                                                   cuts and seeds, and the stream's first SOF 200 symbols later,
                                                   so that the stream's filler follows the cut at its own level.
                                                   Each decoy must be detected (acquire, ``HDR_FAIL`` or a header
                                                   result, read every 64 clocks) after its SOF has ended on the
                                                   sample bus and before the stream's SOF. A replaced detection
                                                   leaves nothing at the ports, so this run shows that the two
                                                   replacement tests have a decoy to replace
``top_r27_noise_carrier_share``                    carriers 0 and 2 at 50 Msym/s on lane 0 of the job engine
                                                   (even carriers), carrier 1 disabled, steering off. Carrier 0
                                                   searches noise alone at the near-zero threshold and must be
                                                   read out of search in at least half of the
                                                   reads every 2,000 clocks, the sign that it
                                                   detects, because each detection replaces the
                                                   header of the one before. Carrier 2
                                                   streams QPSK at 13 dB and ``THRESH`` = 12, delivers frames that
                                                   match the model, and its alone run (carrier 0 disabled) is a
                                                   prefix of its shared beats
``top_r28_long_frames_low_thresh``                 frames of 32 blocks (length field 31, 32,836 symbols) at 13 dB
                                                   and the near-zero threshold, so false detections come every few
                                                   tens of symbols and some of their headers decode while the
                                                   true header is pending. Frame lock is read after the SOF of
                                                   frame 1 or 2, and the frame after the confirming one is the
                                                   first to start on the stream. The run ends soon after that
                                                   frame's first beat, so no long frame is checked to its end
``top_loops_in_plan_thresh0_no_overflow``          one carrier inside the plan (R = 2, SPSFRAC 32 and ``STEP``
                                                   15,790,320, the largest that meets 17 x ``STEP`` <= R x 2^27)
                                                   with the frames and level of ``top_r28_long_frames_low_thresh``
                                                   at ``THRESH`` = 0, four seeds in child runs. The run ends 3,000
                                                   symbols past the SOF of frame 1. No checker fires, and from
                                                   1,100 clocks after the restart on ``OVF`` does not count and
                                                   the ``OVF`` bits of ``INT_STATUS`` and ``STICKY`` stay clear
``top_loops_in_plan_thresh0_no_overflow_sweep``    the same with 24 seeds (long run)
``top_header_status``                              13 dB, the header of frame 4 sent with four errors that the
                                                   model refuses. After reset ``HDR_STATUS`` reads 0, and block
                                                   offsets 0x14 to 0x1C of carriers 0 and 15 and addresses
                                                   0x300, 0x4F0 and 0x7FC end with PSLVERR. ``HDR_STATUS`` is read
                                                   after a ``FREQ_OFFSET`` read every 64 clocks. Every decoded
                                                   result names a sent frame with the model's correction count,
                                                   bits 31:24 read zero, ``PENDING`` and ``CONFIRMED`` are never
                                                   set together, a result that is not decoded has ``HDR`` and
                                                   ``NCORR`` zero, and a failed one has neither flag. A pending
                                                   header is shown, the first confirmed header is that of the
                                                   frame after the last pending one, and the failed header of
                                                   frame 4 is shown. A snapshot taken at frame 3 reads the same
                                                   one frame later without a ``FREQ_OFFSET`` read. A restart
                                                   leaves the snapshot as it was, and the next snapshot reads 0
=================================================  ============================================================

The decoy's metric is estimated without noise from the correlation of its
first spacing - 1 products at amplitude a against the last 32 - spacing
products of the true SOF at unit amplitude, which give the window energy
but no coherent sum, as ((spacing - 1) a^2)^2 / ((spacing - 1) a^4 + 32 -
spacing).

2.6 Equalizer Shifts
--------------------

The equalizer shifts its taps by one symbol when the delay of the channel
moves by about a symbol in track (Equalizer, section 4.5). In these tests
the delay of the only ray moves one symbol later and, later in the run, one
symbol back. The channel generator has a static echo only, so the ray is
made of sources with the same seed, which send the same symbols, at delays
a quarter symbol apart. A move takes four segments of 100 symbols. In each
segment four sources at the next delay come on and the four at the last
delay go off, one every 12.5 symbols. Neighbouring delays are in phase, so
the ray has no spectral null at any step.

The tests run QPSK at 50 Msym/s, roll-off 0.35 and an offset of 0.1% of the
symbol rate, with frames of 1,024 data symbols, pilots off and steering on.
The ray is sent at Es/N0 = 16 dB, and the bound of section 4 is taken at
9.80 dB, as in the multipath tests of section 5.1. ``EQ_LMS`` is 7 rather
than 9, so that the equalizer follows a move of 400 symbols well ahead of
the timing loop and takes up the symbol of delay itself.

``EQ_MAIN`` is read from a loop status snapshot every 64 clocks. Once the
taps have shifted, the ray sits on the centre tap (3) again. Without a
shift it sits two taps off (5 after the move later, 1 after the move back),
so the reads after each move show the shift at the ports. The tests are
listed in the following table.

=============================================  ============================================================
Test                                           Feature and check
=============================================  ============================================================
``top_eq_shift_drift``                         moves from data symbol 100 of frames 3 and 5. The carrier is
                                               in track at the start of both moves, ``EQ_MAIN`` reads 3
                                               before the first move, after it and after the second,
                                               ``SLIP`` and ``EQ_RANGE`` read 0, and every frame from the
                                               third on is delivered, aligned (section 4), without a quality
                                               or range flag and within the bound
``top_eq_shift_in_header``                     the same checks, with the moves started 445 symbols before
                                               symbol 50 of frame 3 and 420 symbols before symbol 50 of
                                               frame 5, so that each shift is requested inside that frame's
                                               header. Frames 3 and 5 are delivered with their headers and
                                               correction counts, and aligned from their first data symbol
``top_eq_shift_near_header``                   the moves with the symbol clock off by 100 to 300 ppm either
                                               way, started so that the shift falls about 48 symbols before
                                               to 48 after header symbol 0 of frames 3 and 5, 14 placements
                                               in child runs, ``EQ_MAIN`` and ``EQ_RANGE`` read every 32
                                               clocks. From frame 3 on, every frame whose header the model
                                               decodes is delivered and right, without a range or slip flag,
                                               except the two frames on the air where ``EQ_RANGE`` counts,
                                               which may be lost or delivered with the range flag. At most
                                               one range count a move, made within 1,000 symbols of its
                                               start, and ``SLIP`` no larger than ``EQ_RANGE``
``top_eq_shift_near_header_sweep`` (long)      the same at every second placement from 30 symbols before to
                                               30 after header symbol 0, 31 runs
=============================================  ============================================================

The placement of the second test comes from runs on a design whose shift
repeats or drops a symbol. There, moves started 430 to 460 symbols (later)
and 410 symbols (back) ahead of symbol 50 of a frame made that frame's
header fail, and moves started 400 and 390 symbols ahead put the symbol at
the end of the header or at the first data symbol.

Both tests pass on the current design. They were run in one ``make
test-top TOP_TESTS="<tests>" TOP_JOBS=3`` and took 27 s and 20 s. The
results are listed in the following table.

============================  ==============================================================
Test                          Result
============================  ==============================================================
``top_eq_shift_drift``        pass. ``EQ_MAIN`` reads 3 before the first move, after it and
                              after the second, 7 frames, 4 bit errors in 14,336 bits (bound
                              72), none misaligned, ``SLIP`` 0 and ``EQ_RANGE`` 0
``top_eq_shift_in_header``    pass. Frames 3 and 5 are delivered with no header failure, 7
                              frames, 1 bit error in 14,336 bits (bound 72), none misaligned,
                              ``SLIP`` 0 and ``EQ_RANGE`` 0
============================  ==============================================================

The near-header tests were run on the current design with ``make test-top
TOP_TESTS="<test>" TOP_JOBS=2``. Both fail and are listed in
``dv/tests/known_issues.txt``. Their results are listed in the following
table with the wall-clock time that the runner printed.

==========================================  ============================================================
Test                                        Result
==========================================  ============================================================
``top_eq_shift_near_header``                fail, 146 s. 12 of 14 placements pass. At +2 and +6 symbols
                                            (seeds 2409 and 2411) ``EQ_RANGE`` counts 1 in the header of
                                            frame 3, and frame 4 is lost as well
``top_eq_shift_near_header_sweep`` (long)   fail, 389 s. 27 of 31 placements pass. At +14 and +20 symbols
                                            frames 4 and 5 are lost after a range count in the header of
                                            frame 3, and with two seeds the carrier is read in track only
                                            after the later move has started
==========================================  ============================================================

A shift within the range changes no counter and no flag, so the header
split of equalizer specification, section 3.3 (a shift made at pair B - 36
or B - 35), cannot be seen at the ports. Each output keeps its symbol
across such a shift, and the tests check only that the header then decodes
as the model says.

2.7 Lost Headers, Outages and Header Status in Lock
---------------------------------------------------

The tests of the following table check that a carrier in lock keeps its
frame grid through a saturated header, an outage, faded SOFs and a burst
over the SOF and header of a frame longer than the last decoded one, that a
frame found in reacquire is delivered right or not at all, also with a
clipping burst over its header, and that the header status shows a header
decoded to the reserved modulation. Unless
stated, a carrier is QPSK at 50 Msym/s and roll-off 0.35 with frames of
1,024 data symbols, steering is on, the state is read every 500 clocks,
and the delivered frames are checked against the model at the link
allowance of section 4. Each test reads its carrier in track when the
disturbance starts, or fails.

=============================================  ============================================================
Test                                           Feature and check
=============================================  ============================================================
``top_impair_clip_in_header_lock``             carrier 0 at 30 Msym/s with ``HOLD`` = 0 beside two carriers
                                               at 25 Msym/s, 13 dB. An 8 us full-scale burst with ``smp_sat``
                                               on every sample starts at header symbol 24 of carrier 0's
                                               frame 4, after a clean SOF, and falls into the data of
                                               frame 3 of the others. ``HDR_STATUS`` of carrier 0, read every
                                               64 clocks from frame 4 on, never shows a header that it did
                                               not send, and no carrier delivers such a header. No carrier
                                               is read in search, acquire or reacquire after the burst or
                                               sets ``LOL``. Carrier 0 delivers frames 2 and 3 and every
                                               finished frame from frame 5 on, the others every finished
                                               frame from frame 2 on, the one under the burst whole with
                                               ``sat`` and the others clean
``top_impair_vanish_lost_header_window``       20 dB, ``MISS`` = 3. The carrier vanishes for 395 symbols from
                                               data symbol 300 of frame 4 and returns with a new phase.
                                               Frame 5's header carries four errors that the model refuses,
                                               and frame 5 is sent one data symbol short, so frame 6's SOF
                                               ends one symbol before a frame of legal length would. A
                                               header failure is counted, the carrier is never read in
                                               search, acquire or reacquire, ``LOL`` stays clear, and every
                                               finished frame from frame 6 on is delivered, clean but for the
                                               slip flag allowed on frame 6
``top_impair_faded_sofs_coast``                20 dB, ``MISS`` = 3. The SOFs of frames 5, 6 and 7 are 25 dB
                                               down, and frame 5's header carries four errors that the
                                               model refuses. ``SOF_MISS`` counts exactly 3, the carrier is never read
                                               in search, acquire or reacquire, ``LOL`` stays clear, and every
                                               finished frame from frame 8 on is delivered clean
``top_lost_header_longer_pilots``              QPSK and 8PSK frames of one block in turn, 20 dB, frame 6 of
                                               two blocks without pilots and frame 7 of two blocks with
                                               pilots. A burst of 2,125 full-scale samples with ``smp_sat``
                                               on each starts 130 symbols before frame 7's SOF, so it covers
                                               that SOF and header. ``HDR_STATUS``, read every 64 clocks from
                                               frame 6 on, never shows as decoded a header that was not
                                               sent, no such header is delivered, the carrier is never read
                                               in search, acquire or reacquire after the burst, ``LOL``
                                               stays clear, and every finished frame from frame 8 on is
                                               delivered clean
``top_lost_header_longer_eight_blocks``        the same with frame 6 of eight blocks (8,260 symbols) among
                                               frames of one block, the burst 130 symbols before its SOF,
                                               and every finished frame from frame 7 on delivered clean
``top_coast_false_length``                     QPSK and 8PSK frames of one block in turn, 20 dB, ``MISS`` =
                                               3. Frame 6 has four blocks and follows 96 filler symbols, so
                                               the lost frame, counted from where the grid puts its SOF, is
                                               a legal frame of four blocks with pilots (4,260 symbols) and
                                               frame 7 starts at its legal end. A burst of 2,125 full-scale
                                               samples with ``smp_sat`` on each starts 40 symbols before
                                               that grid position. Data symbols 928 to 995 of frame 6,
                                               where the window of the last decoded length and its coasted
                                               header fall, are sent as SOF copies: an SOF with five
                                               symbols inverted (noiseless M / E 3.9 in the window, against
                                               the threshold of 12) and the codeword of a header never sent
                                               that names two blocks. The test checks these symbols against
                                               the model's decoder first. ``HDR_STATUS``, read every 64
                                               clocks from frame 5 on, never shows a header that was not
                                               sent, no such header is delivered, the carrier is never read
                                               in search, acquire or reacquire after the burst, ``LOL``
                                               stays clear, and every finished frame from frame 7 on is
                                               delivered clean
``top_coast_false_length_errors``              the same with two header symbols inverted
``top_coast_same_length``                      the same with a planted header of one block without pilots,
                                               the last decoded length and pilot flag
``top_coast_same_length_errors``               the same with three header symbols inverted
``top_coast_sweep`` (long)                     both planted headers with 0 to 3 inverted header symbols and
                                               four seeds each, with the carrier phase drawn from the seed,
                                               in child runs (32 runs)
``top_coast_true_header_control``              QPSK frames of one block, 20 dB, ``MISS`` = 3, the burst
                                               over frame 6's SOF and header, and the SOFs of frames 7 and
                                               8 20 dB down. The lost frame has the last decoded length, so
                                               the coasted headers are the true ones. ``SOF_MISS`` counts
                                               3, the checks of ``top_coast_false_length`` apply, and
                                               frames 7 and 8 are delivered
``top_coast_absent_carrier``                   random pi/2-BPSK, QPSK and 8PSK frames of one and two blocks
                                               with and without pilots, 20 dB, the timers of section 1.3.
                                               Five times, three frames apart from frame 8, the carrier is
                                               absent for 352 symbols from data symbol 801 of a frame of one
                                               block, over the SOF and header of the next frame (two blocks
                                               with pilots), and returns with a new phase. The seeds are
                                               those of ``dv/tests/cases/coast_absent_carrier_seeds.txt``,
                                               in child runs. Each outage counts ``SOF_MISS``,
                                               ``HDR_STATUS``, read every 64 clocks, never shows a header
                                               that was not sent as confirmed, no such header is delivered,
                                               the carrier is never read in search, acquire or reacquire
                                               after the first outage, ``LOL`` stays clear, and every
                                               finished frame after an outage frame is delivered right, the
                                               first one with ``slip`` and ``lostlock`` allowed and the one
                                               cut by the next outage compared up to its data symbol 801
``top_coast_absent_carrier_sweep`` (long)      the same with 40 seeds from 6101
``top_coast_faded_sof_8psk``                   random 8PSK frames of one and two blocks with and without
                                               pilots, 20 dB, 200 LSB rms. The SOFs of frames 5, 8, 11, 14
                                               and 17 are 25 dB down, and their headers and data keep their
                                               level, eight seeds in child runs. ``SOF_MISS`` counts, a
                                               frame behind a faded SOF is delivered with its hard decisions
                                               within the bound or not delivered, the carrier is never read
                                               in search, acquire or reacquire after the first fade, and
                                               every other finished frame from frame 6 on is delivered
                                               right, the first after each faded SOF with ``slip`` and
                                               ``lostlock`` allowed
``top_coast_short_outage_new_phase``           random QPSK and 8PSK frames of one and two blocks, with and
                                               without pilots, 20 dB, the timers of section 1.3. Eight
                                               times, three frames apart from frame 5, the carrier is absent
                                               from 10 to 40 symbols before an SOF to between the SOF's last
                                               symbol and header symbol 3, and returns with a phase step of
                                               180 degrees, 25 to 45 degrees, 90 degrees or none, in turn.
                                               The frames on both sides of the outage have the same length
                                               and pilot flag. Three seeds from 6301 in child runs. A coasted
                                               frame is delivered with its hard decisions within the bound
                                               or not delivered, ``HDR_STATUS`` never shows a header that was
                                               not sent as confirmed, the carrier is never read in search,
                                               acquire or reacquire after the first outage, ``LOL`` stays
                                               clear, and every finished frame after an outage frame is
                                               delivered right, the first one with ``slip`` and ``lostlock``
                                               allowed and the one cut by the next outage compared up to 8
                                               data symbols before the outage
``top_impair_reacquire_short_outage``          QPSK and 8PSK frames in turn, 20 dB, ``MISS`` = 0, ``HOLD`` =
                                               100. The carrier is absent from 100 symbols before the SOF of
                                               frame 5 to 150 symbols after it and returns with a new phase.
                                               ``SOF_MISS`` and reacquire must be seen, or the case was not
                                               reached. Every frame delivered from frame 6 on, the one found
                                               in reacquire first, has its hard decisions within the bound
                                               at 20 dB, and at least one such frame is delivered
``top_impair_reacquire_timing_jump``           the outage of ``top_impair_reacquire_short_outage`` with the
                                               symbol timing moved by 0.25, 0.5 and 0.75 symbol on the
                                               return, two seeds each, in child runs. Each delivered frame
                                               after the outage is checked alone, with the same rule
``top_impair_reacquire_levels``                the same outage without a timing move at 150, 250, 500 and
                                               1,000 LSB rms, two seeds each
``top_impair_reacquire_sweep`` (long)          the same outage with timing moves of 0 to 0.75 symbol at the
                                               four levels, at roll-off 0.35 with 20 and 30 dB and at
                                               roll-off 0.05 with 20 dB, two seeds each (96 runs)
``top_loops_reacquire_timing_move``            QPSK and 8PSK frames in turn, 20 dB, ``MISS`` = 0, ``HOLD`` =
                                               100. The carrier is absent from 100 symbols before the SOF of
                                               frame 5 for 1,000 to 1,060 symbols, so it returns inside frame
                                               5's data with a new phase and its symbol timing moved by 0.45
                                               to 0.5 symbol, six seeds in child runs. The rule of
                                               ``top_impair_reacquire_timing_jump`` applies
``top_loops_reacquire_timing_move_sweep``      the same with 60 seeds (long run)
``top_loops_reacquire_timing_move_seeds``      the same with seeds 3802, 3815, 3825, 3845 and 3849 of the
                                               sweep, whose first frame after the return was delivered
                                               wrong
``top_return_outage_probe`` (long)             two carriers at 50 or 36 Msym/s, 20 dB, steering off, 24
                                               cases in pairs of child runs. Carrier 0 (``MISS`` = 0,
                                               ``HOLD`` = 100) is absent from 100 symbols before the SOF of
                                               frame 5 for 200 to 3,000 symbols and returns with a new phase
                                               and its timing moved by 0.25 to 0.5 symbol either way. Its
                                               frames alternate so that the first whole frame after the
                                               return is 8PSK. The 16 corners of rate, length, move and sign
                                               come first, then drawn cases. The rule of
                                               ``top_impair_reacquire_timing_jump`` applies to carrier 0.
                                               Carrier 1 is never absent, and its beats must be a prefix of
                                               a run in which carrier 0 is disabled. The same 24 cases are
                                               then run with carrier 0 alone at 500 LSB rms and steering on
``top_return_timing_move_miss0``               QPSK and 8PSK frames in turn, 20 dB, ``MISS`` = 0, ``HOLD`` =
                                               100, four seeds in child runs. The carrier is absent from 100
                                               symbols before the SOFs of frames 5, 10 and 15 for 1,000 to
                                               1,060 symbols each and returns inside that frame's data with
                                               a new phase and its timing moved by 0.45 to 0.5 symbol, ahead
                                               for an even seed and back for an odd one. Each outage must
                                               give ``SOF_MISS`` and reacquire. Every delivered frame matches
                                               the sent data, the frame cut by an outage up to 16 data
                                               symbols before the cut, and a header never sent is allowed
                                               only while the carrier is away. Every frame from the second
                                               after the one a return falls in to the one before the next
                                               cut is delivered
``top_return_timing_move_miss0_sweep`` (long)  the same with 24 seeds
``top_return_to_search_offset``                8PSK and QPSK frames in turn at -3.5% of the symbol rate,
                                               20 dB, ``THRESH`` = 8, ``LOL`` = 2,404 and ``REACQ`` = 2,148
                                               symbols, three seeds. The carrier is absent for 14,000 symbols
                                               from 100 to 1,000 symbols (drawn) before the SOF of frame 7,
                                               must be read in reacquire and then search while away, and
                                               returns with a new phase and the same timing. The checks of
                                               delivered frames of ``top_return_timing_move_miss0`` apply,
                                               and every frame from the fourth whole frame after the return
                                               on is delivered
``top_return_to_search_offset_sweep`` (long)   the same with 24 seeds
``top_impair_clip_in_header_reacquire``        20 dB, ``MISS`` = 0, ``HOLD`` = 100, steering on. Frame 4's SOF
                                               is lost to an outage from 100 symbols before it to 150 after
                                               it, with a new phase, or to a fade of 25 dB, in turn, so that
                                               frame 5's SOF is found in reacquire. A 5 us full-scale burst
                                               with ``smp_sat`` on every sample starts at header symbol 0,
                                               6, 12, 18, 24, 30 or 35 of frame 5, one trial each. The
                                               carrier must be read in reacquire at the burst, or the case
                                               was not reached. No frame with a header that was not sent is
                                               delivered, frame 5, if delivered, is whole with ``sat``, every
                                               other delivered frame matches the model, and a frame after
                                               frame 5 is delivered
``top_impair_clip_in_header_reacquire_sweep``  the same with the burst at every header symbol and four
                                               seeds, 144 trials (long run)
``top_impair_clip_in_header_reacquire_words``  trials 25, 27, 94, 99 and 133 of the sweep, whose clipped
                                               headers decoded to words never sent, with the same checks
``top_impair_clip_in_header_reacquire_gate``   the same checks with frame 4's SOF lost to a gate from 10
                                               symbols before it to 40 after it, trials 25 and 60 of a
                                               probe over every header symbol with two seeds, whose
                                               clipped headers decoded to words never sent
``top_header_status_reserved``                 22 dB, code tag 0. Frame 4's header is 0x30004 (modulation 3,
                                               stream 4), sent without a bit error. Between frame 4's SOF
                                               and data symbol 400 of frame 4 ``HDR_FAIL`` counts 1 and
                                               ``HDR_CORR`` 0, and ``HDR_STATUS`` read there after
                                               ``FREQ_OFFSET`` is 0x00330004 (``RESULT`` 3, ``HDR`` 0x30004,
                                               ``NCORR`` 0, interface specification, section 5.6)
=============================================  ============================================================

The lost headers of ``top_impair_vanish_lost_header_window`` and
``top_impair_faded_sofs_coast`` are sent with four errors, so that the
header after the disturbance fails whatever the loops do, and the short
frame gives the drift of one symbol that the window of the frame
synchronizer specification, section 8, allows. The burst of
``top_impair_clip_in_header_lock`` uses the channel seed 3559, whose
clipped header symbols decode to a word within distance 3 of a codeword
that was not sent. With most seeds that header fails to decode, and with
some it decodes to the sent word.

The tests of this section were run on the current design, the short ones
in one ``make test-top TOP_JOBS=7`` of the whole suite and the two long
sweeps by name with four jobs beside it. The results are listed in the
following table with the wall-clock time that the runner printed. The
failing one is listed in ``dv/tests/known_issues.txt`` with its outcome.

=============================================  ============================================================
Test                                           Result
=============================================  ============================================================
``top_impair_clip_in_header_lock``             pass, 25 s. Carrier 0's clipped header of frame 4 is lost,
                                               lock and the frame grid are kept, and the other carriers
                                               deliver every frame
``top_impair_vanish_lost_header_window``       pass, 17 s
``top_impair_faded_sofs_coast``                pass, 17 s
``top_impair_reacquire_short_outage``          pass, 26 s
``top_impair_reacquire_timing_jump``           pass, 36 s
``top_impair_reacquire_levels``                pass, 40 s
``top_loops_reacquire_timing_move``            pass, 30 s
``top_loops_reacquire_timing_move_sweep``      fail, 344 s on three jobs, on commit e632357. 8 of 60 runs
                                               deliver frame 6, the first frame after the return, with 9
                                               to 1,043 of 2,048 signs wrong (seeds 3809, 3812, 3819,
                                               3825, 3831, 3835, 3837 and 3840)
``top_header_status_reserved``                 pass, 10 s
``top_impair_clip_in_header_reacquire``        pass, 38 s. The clipped header fails in all 7 trials
``top_impair_clip_in_header_reacquire_sweep``  pass, 325 s on four jobs. The clipped header fails in all
                                               144 trials, and every trial reaches reacquire
``top_impair_clip_in_header_reacquire_words``  pass, 25 s. The clipped header fails in all 5 trials
``top_impair_clip_in_header_reacquire_gate``   pass, 20 s. The clipped header fails in both trials
``top_lost_header_longer_pilots``              pass, 24 s
``top_lost_header_longer_eight_blocks``        pass, 32 s
=============================================  ============================================================

The tests ``top_loops_reacquire_timing_move_seeds`` and
``top_return_outage_probe`` were run on the current design by name with
``make test-top TOP_TESTS="<test>" TOP_JOBS=2``. Both fail and are listed in ``dv/tests/known_issues.txt``.
Their results are listed in the following table.

==============================================  ============================================================
Test                                            Result
==============================================  ============================================================
``top_loops_reacquire_timing_move_seeds``       fail, 131 s. All 5 seeds deliver frame 6 with 58 to 1,020 of
                                                2,048 signs wrong. In seeds 3802, 3825 and 3849 its data is
                                                one symbol late. On commit e632357, with the frame
                                                synchronizer's header port register, only seed 3825 fails
                                                (1,011 wrong, in ``.ci/run``)
``top_return_outage_probe`` (long)              fail, 930 s. The 24 two-carrier cases pass, and carrier 1
                                                delivers the beats of its run alone in each. With carrier 0
                                                alone, 4 of 24 fail: in three the first frame after the
                                                return (8PSK) has 12 to 1,065 of 3,072 signs wrong, in one a
                                                later frame carries the range flag
==============================================  ============================================================

The tests of returns with a timing move or through search were run by name
with ``make test-top TOP_TESTS="<test>" TOP_JOBS=3`` on the design at commit
7b8b1e2, on a shared machine, so the times are long. All four failed there.
Their results are listed in the following table.

=============================================  ============================================================
Test                                           Result on the design at commit 7b8b1e2
=============================================  ============================================================
``top_return_timing_move_miss0``               fail, 218 s. Seeds 4101, 4106 and 4112 fail and 4104 passes.
                                               The first frame after a return is delivered wrong: frame 11
                                               (8PSK) with 1,841 of 3,072 signs wrong, slip and lostlock
                                               set, frame 6 (QPSK) with 36 of 2,048 wrong and slip set,
                                               and frame 11 with 12 of 3,072 wrong and no flag
``top_return_timing_move_miss0_sweep`` (long)  fail, 890 s on three jobs. 15 of 24 runs fail. 17 frames
                                               are the first delivered after a return, with 5 to 1,841
                                               signs wrong, two of them with no flag. In one run the frame
                                               after such a frame has 61 of 3,072 wrong, and in another the
                                               second frame after the one the return falls in is not
                                               delivered
``top_return_to_search_offset``                fail, 163 s. Seed 4213 delivers frame 22 (8PSK), the first
                                               frame after the return and the one after the confirming
                                               frame, with 1,398 of 3,072 signs wrong and lostlock set, and
                                               frame 23 (QPSK) with 994 of 2,048 wrong, one symbol dropped,
                                               and slip and the range flag set. Seeds 4201 and 4207 pass
``top_return_to_search_offset_sweep`` (long)   fail, 1,279 s on three jobs. Seed 4213 fails as above, and
                                               the other 23 runs pass. Hold is read in no run
=============================================  ============================================================

On the current design, in one ``make test-top TOP_JOBS=6``,
``top_return_timing_move_miss0`` fails in the same three seeds with the
same frames (listed in ``dv/tests/known_issues.txt``) and
``top_return_to_search_offset`` passes in all three seeds. The two long
sweeps were not run on the current design.

3 Cover Points
==============

Every cover point is a ``cover property`` in a bound checker
``dv/sva/sir_*_cover.sv``, named ``c_<unit>_<point>``. A point whose state
must outlive a reset is an immediate ``cover`` on state held in an
associative array, because a flop of the checker would start at a random
value. The checkers watch unit ports and the state encodings of
``sir_defs.vh``. Inside the units they read only the truncation cause of
the output buffer and its held 8PSK tail, the stage before the header
decoder's output register and the plan weight of the channel plan check.

``make coverage`` prints every cover point with its hit count and the runs
that reached it. A point that no run reached fails the target, unless
``dv/tests/known_issues.txt`` lists it as ``cover <label>`` with the outcome
``not reached`` and its reason.
A point reached only by a test that is listed as a known issue still
counts, because the point is a condition of the design, not a pass of the
test.

The cover points of the block are listed in the following table with the
label that collects each and the test meant to reach it. ``<mod>`` is
``bpsk``, ``qpsk`` or ``8psk``, and ``<r>`` is ``0p05``, ``0p10``, ``0p20``
or ``0p35``. A symbol rate counts within 3% of its nominal value, computed
from ``RATIO`` and ``SPSFRAC``. A frame holds whole 1024-symbol blocks, so
the last beat of a whole frame carries an even number of LLRs, and ten only
when the frame has a multiple of five blocks. A plan counts as at 128 Msym/s
when its symbol-rate weight (``doc/interface.rst``, section 5.5) is above
631612, the exact weight of the aggregate rounded down, and no greater than
the limit of 631636. It counts as just past the tolerance when the weight
exceeds the limit by 1 to 64, which is up to 0.013 Msym/s. A two-ray channel
and a stronger neighbour are conditions of the channel generator
that no port of the block shows, so they are reached by their tests alone.
The output-buffer checker is also bound in the testbench of ``unit-outbuf``,
and ``make coverage`` merges its counts with those of the top level.

=============================================  ===============================================  ==================================================================
Cover point                                    Collected by                                     Reached by
=============================================  ===============================================  ==================================================================
each modulation with and without pilots        ``c_ob_<mod>_pilots``, ``c_ob_<mod>_no_pilots``  ``top_link_*``
every modulation at every roll-off             ``c_ob_<mod>_rolloff_<r>``                       ``top_multi_output_stall``, ``top_multi_full_plan_subset``
symbol rates 1, 10, 25 and 50 Msym/s           ``c_ob_rate_1m``, ``_10m``, ``_25m``, ``_50m``   ``top_link_*``, ``top_multi_isolation``
modulation change between adjacent frames      ``c_ob_mod_change``                              ``top_header_back_to_back``
header decoded with 0, 1, 2 and 3 corrections  ``c_hdr_corrected_0`` to ``_3``                  ``top_header_three_and_four_errors`` (3), ``top_acq_trials_subset`` (1, 2)
header refused with 4 errors                   ``c_hdr_failed``                                 ``top_header_three_and_four_errors``
header decoded to the reserved modulation      ``c_hdr_reserved_mod``                           ``top_header_status_reserved``
header-wait timeout                            ``c_fs_header_timeout``                          ``top_header_wait_timeout``
last beat with 2, 4, 6, 8 and 10 valid LLRs    ``c_ob_last_nllr_<n>``                           ``top_link_*``, ``top_header_back_to_back``, ``top_link_50m_qpsk_five_blocks`` (10)
TREADY low with TVALID high                    ``c_ob_stalled``                                 ``top_backpressure_*``
truncation with terminator beat                ``c_ob_terminator``                              ``top_backpressure_long_stalls``
truncation by the carrier's credit             ``c_ob_trunc_credit``                            ``top_backpressure_long_stalls``
truncation by an empty free list               ``c_ob_trunc_free_empty``                        ``unit-outbuf``
8PSK tail held for want of a page              ``c_ob_tail_held``                               ``unit-outbuf``
held tail stored in a later clock              ``c_ob_tail_stored_late``                        ``unit-outbuf``
range flag with a descriptor allocation        ``c_ob_range_with_alloc``                        ``unit-outbuf``
beats of different TDEST interleaved           ``c_ob_tdest_interleaved``                       ``top_backpressure_*``
reset with a frame open on the stream          ``c_ob_reset_frame_open``                        ``top_reset_mid_traffic``
APB access waiting on PREADY after reset       ``c_apb_wait_after_reset``                       ``top_reset_mid_traffic``
restart refused for rate, credit and range     ``c_rf_refused_rate``, ``_credit``, ``_range``   ``top_register_map``
restart held by the guard                      ``c_apb_restart_held_by_guard``                  ``top_register_map``
restart of one carrier while others stream     ``c_ob_restart_while_others_stream``             ``top_restart_others_streaming``
restart with the carrier's frame open          ``c_ob_restart_frame_open``                      ``top_multi_restart_under_traffic``
repaired cycle slip                            ``c_cr_slip_repaired``                           ``top_impair_vanish_mid_frame``, ``top_retune_clears_steering``
repaired cycle slip flagged in TUSER           ``c_ob_slip_flag``                               ``top_impair_vanish_mid_frame``
pilot-block estimate skipped for saturation    ``c_cr_pilot_skipped_sat``                       ``top_impair_clip_in_track``
saturation flagged in TUSER                    ``c_ob_sat_flag``                                ``top_impair_clip_in_track``
lost lock flagged in TUSER                     ``c_ob_lostlock_flag``                           ``top_impair_vanish_mid_frame``
strobe skipped                                 ``c_tim_strobe_skipped``                         ``top_impair_strobe_wrap``, any carrier above 2 samples per symbol
strobe doubled                                 ``c_tim_strobe_doubled``                         ``top_link_1m_all_mods_mixed_pilots``, ``top_multi_hol_full_queue``
equalizer on a two-ray channel                 test only                                        ``top_impair_multipath_*``
roll-off 0.05 next to a stronger carrier       test only                                        ``top_impair_weak_band_edge``
16 carriers with a header in flight at once    ``c_fs_all_headers_waiting``                     ``top_multi_full_plan_subset``, ``top_multi_output_stall``
two 50 Msym/s headers at once on one lane      ``c_fs_fast_pair_one_lane``                      ``top_multi_fast_same_lane``
plan at 128 Msym/s within the tolerance        ``c_rf_plan_at_limit``                           ``top_multi_plan_refused``
plan just past the tolerance                   ``c_rf_plan_just_over``                          ``top_multi_plan_refused``
restart refused for the symbol rate            ``c_rf_refused_symrate``                         ``top_multi_plan_refused``
false SOF detection refused by its header      ``c_acq_awaited_hdr_fail``                       ``top_noise_only_search``, ``top_header_wait_timeout``
reset of an idle block                         test only                                        ``top_reset_idle``
transfer in the first clock after a restart    test only                                        ``top_restart_first_access``
three 50 Msym/s carriers refused               ``c_rf_refused_symrate``                         ``top_multi_plan_refused``
worst accepted plan, every header aligned      test only                                        ``top_multi_worst_plan_aligned``, ``top_multi_worst_plan_fast_pair``
timing gear shift beside a fast carrier        test only                                        ``top_review_r16_gear_isolation``
frame of length field 31 at roll-off 0.05      test only                                        ``top_link_50m_long_frame_rolloff_0p05``
equalizer main tap read at the centre          test only                                        ``top_link_50m_long_frame_rolloff_0p05``
confirming SOF one symbol early and late       test only                                        ``top_acq_confirm_early_late``
two carriers retuning together                 ``c_fs_two_retunes_together``                    ``top_retune_two_carriers_same_clock``, ``top_multi_output_stall``
retune by 9% of the symbol rate or more        ``c_fs_retune_over_9_percent``                   ``top_acq_trials_subset``
=============================================  ===============================================  ==================================================================

The acquisition cover points follow the transitions of the acquisition
specification, section 5.2, and are listed in the following table. A state
change is credited to the frame synchronizer's events of the current
generation, the restart, the queue overflow or ``ENABLE`` in the two clocks
before it. A change with none of them is credited to the timer or symbol of
its row. The acquire phases (header awaited, pending, confirming) are
internal to the controller, so the checker follows them from the events.

============================================  ================================  =============================================================
Cover point                                   Collected by                      Reached by
============================================  ================================  =============================================================
each acquisition state entered                ``c_acq_in_<state>``              ``top_impair_clip_in_track``, ``top_retune_clears_steering``
any state to search by restart                ``c_acq_restart_to_search``       ``top_multi_restart_under_traffic``, ``top_retune_others_bit_exact``
any state to search by ``ENABLE`` = 0         ``c_acq_disable_to_search``       ``top_cover_disable_in_track``
any state to search by queue overflow         ``c_acq_overflow_to_search``      none (listed)
search to acquire by ``HDR_OK``               ``c_acq_search_hdr_ok``           ``top_cover_reacquire_timeout_in_header``
search to acquire by ``SOF``                  ``c_acq_search_sof``              ``top_link_*``
dwell timer toggle in search                  ``c_acq_search_dwell``            ``top_noise_only_search`` once mode events are sent (listed)
acquire to search by ``SETTLE_TO``            ``c_acq_acquire_settle_to``       ``top_cover_reacquire_timeout_in_header``
awaited header decoded                        ``c_acq_awaited_hdr_ok``          ``top_link_*``
awaited header failed                         ``c_acq_awaited_hdr_fail``        ``top_noise_only_search``
pending header finds its SOF                  ``c_acq_pending_sof``             ``top_link_*``
pending header replaced                       ``c_acq_pending_replaced``        none (listed)
pending header window passed                  ``c_acq_pending_window_passed``   ``top_cover_pending_window_passed``
pending header confirmed                      ``c_acq_pending_confirmed``       ``top_link_*`` once acquire has its confirming phase (listed)
confirming header failed or lost              ``c_acq_confirming_fail``         ``top_cover_confirming_header_fail``
frame lock to search by ``SETTLE_TO``         ``c_acq_framelock_settle_to``     none, not expected (listed)
frame lock to reacquire by ``LOCK_LOST``      ``c_acq_framelock_lock_lost``     ``top_cover_vanish_in_frame_lock``
hold entered from frame lock                  ``c_acq_framelock_to_hold``       ``top_cover_clip_in_frame_lock``
frame lock to track                           ``c_acq_framelock_to_track``      ``top_link_*``
track to reacquire by ``LOCK_LOST``           ``c_acq_track_lock_lost``         ``top_cover_reacquire_timeout_in_header``
track to reacquire by the loss-of-lock timer  ``c_acq_track_lol_timer``         ``top_retune_clears_steering``, ``top_review_s3_vanish_in_search``
hold entered from track                       ``c_acq_track_to_hold``           ``top_impair_clip_in_track``
good header in track                          ``c_acq_track_hdr_ok``            ``top_link_*``
hold back to frame lock                       ``c_acq_hold_to_framelock``       ``top_cover_clip_in_frame_lock``
hold back to track                            ``c_acq_hold_to_track``           ``top_impair_clip_in_track``, ``top_review_s2_clip_over_sof``
hold timer expired                            ``c_acq_hold_timer``              ``top_cover_hold_timeout``
reacquire to frame lock                       ``c_acq_reacquire_to_framelock``  ``top_cover_vanish_in_frame_lock``, ``top_cover_hold_timeout``
reacquire to search                           ``c_acq_reacquire_to_search``     ``top_retune_clears_steering``, ``top_review_s3_vanish_in_search``
============================================  ================================  =============================================================

4 Error Bounds
==============

Header bits, correction counts, frame lengths, beat counts, TLAST, TDEST and
the TUSER fields must match the model exactly. The loops are held to the
bounds in the following table.

==============================  ==============================================================
Quantity                        Bound and measurement
==============================  ==============================================================
Hard-decision errors            at most m + 4 sqrt(m) + 3 over all checked bits of a carrier,
                                where m is the bit count times the theoretical BER at
                                Es/N0 minus the allowed loss (1.0 dB in link tests, 0.4 dB for
                                the implementation-loss target)
Phase ambiguity and slips       no frame of more than 1000 bits with over 25% wrong decisions
Alignment                       every window of 64 data symbols with 20% or more wrong decisions
                                at its own position has more than half as many wrong decisions
                                at one and two symbols either side, so no LLR is delivered one
                                or two symbols off its sent position
Acquisition                     frames are delivered from the third frame at the latest, and
                                after the first delivered frame every frame with a good header
                                is delivered in order
Header decoding                 bit-exact to the model for every delivered and refused frame
LLR                             never zero, within -31 to +31, sign equal to the decision
                                compared with the sent bit
==============================  ==============================================================

The implementation loss is the Es/N0 sent less the Es/N0 at which theory
reaches the measured BER. The target is measured by ``make impl-loss``,
which runs the points of section 5 as long tests. Each point runs six seeds
as child runs, ``LONG_JOBS`` at a time, and pools their bits and errors,
about 10^6 bits a point. The spread of the pooled BER is the larger of the
Poisson spread of the error count and the spread between frames (batch
means with one frame a batch, which also holds errors that come in
bunches). A point misses the target when its loss, or the loss at the
upper end of its 95% interval (BER plus 1.96 times the spread), exceeds
0.4 dB. The make target also fails when a point prints no result. Every
seed must also pass the scoreboard's checks at the link allowance.

``make test`` keeps the four ``top_impl_loss_*`` tests of section 2 as a
smoke check. Each runs one seed of 40 QPSK or 30 8PSK frames (about 80 to
120 errors) and fails when the loss at the BER two standard deviations
below the measured one (relative deviation one over the square root of the
error count) exceeds 0.4 dB, so it does not measure the target.

The theoretical BER is the hard-decision rate on AWGN from
``dv/tests/cases/top_ber_theory.txt``, generated by ``dv/scripts/ber_theory.py``.
For 8PSK it integrates the phase density over every decision sector with the
Hamming distance of the sector's label.

4.1 Loop Models
---------------

The reference model holds floating-point models of the loops, written from
the unit specifications: the SOF frequency estimator (coarse, fine 1 and
fine 2, and the refinement over the header), the timing loop (cubic
interpolator, Gardner and modulus detectors with the scale per roll-off, PI
filter with the power normalization, the two gears and the pull-in gear,
the integrator bound, the 10-symbol correction delay and the output level
steps), the carrier loop (second-order
decision-directed PLL, block estimate with slip repair, lock detector) and
the SNR estimator (data-aided and decision-directed variance recursion with
the header value). ``make test-model`` holds them to the bounds in the
following table against the values set in the channel. The Cramer-Rao bound
(CRB) of the frequency over N symbols is 3 / (2 pi^2 Es/N0 N (N^2 - 1)) in
cycles^2 per symbol^2.

==============================  ==============================================================
Quantity                        Bound and measurement
==============================  ==============================================================
SOF frequency estimate          QPSK at 4 dB, offsets 0, +-5% and +-10% of the symbol rate,
                                400 SOFs each: rms error at most 1.5 times the CRB for 32
                                symbols, no error above 0.031 cycle per symbol (the range of
                                fine 2)
Refined frequency estimate      same SOFs with the header: rms error at most 1.5 times the CRB
                                for 68 symbols (6.6e-4 cycle per symbol)
SOF phase estimate              rms error at the SOF centre at most 1.5 times
                                1 / sqrt(2 x 32 Es/N0)
Timing loop                     100 ppm symbol-clock error at 2.125 and 2.5 samples per
                                symbol, QPSK, 20,000 symbols: mean integrator over the second
                                half within 10% of the step error at 20 dB, eye error (section
                                10 of the timing specification) below -25 dB without noise,
                                two outputs per symbol
Timing loop noise per roll-off  QPSK, raised-cosine symbols with AWGN through the receive RRC,
                                on-time rms 5500, 100 ppm, 12,000 symbols at 2, 2.5 and 3
                                samples per symbol, integrator left free. Excursion (largest
                                distance of the integrator from the clock error after the first
                                quarter, ppm of the step) and jitter (rms of the on-time strobe
                                instants about their mean) on a clean signal at most 60 ppm and
                                0.005 UI at roll-offs 0.05, 0.10 and 0.20, and 300 ppm and
                                0.01 UI at 0.35, in either gear. At Es/N0 = 4 dB at most
                                1000 ppm and 0.15 UI in the acquisition gear, 350 ppm and
                                0.07 UI in the tracking gear. On a clean signal the integrator
                                stays below 0.75 of its bound (STEP / 2^11). The unit test
                                holds the RTL to the same bounds in the acquisition gear
Timing loop pull-in             QPSK at 4 dB from a restart, 48 timing offsets spread over one
                                symbol at 2, 2.5 and 3 samples per symbol, no clock error: rms
                                of the on-time strobe error over on-time samples 192 to 255 at
                                most 0.15 UI at roll-offs 0.05, 0.10 and 0.20 (the modulus form
                                with its pull-in gear), about half that of an offset left
                                uncorrected (0.29 UI). The unit test holds the RTL to the same
                                bound at roll-offs 0.05 and 0.20 with 24 offsets at 2.5 samples
                                per symbol
Output level steps              QPSK at 4 dB at an on-time rms of 5500, 1400, 700 and 350 from
                                a restart: 0, 1, 2 and 3 steps, the last by on-time sample 128
                                (half of the lead-in before a first SOF), and no step after it
                                in 4,000 samples
Return to search                QPSK at 4 dB, a mode event that returns the carrier to search at
                                on-time sample 1000: after a drop from an on-time rms of 5500
                                to 700 at that sample, 2 steps, the last by 128 samples after
                                it. After a timing move by one of 48 offsets over one symbol at
                                that sample, at roll-offs 0.05, 0.10 and 0.20, the strobe error
                                of the pull-in bound over the samples 192 to 255 after it
Carrier loop                    QPSK at 10 dB, offset 2e-4 cycle per symbol, tracking gains:
                                phase rms within 25% of sqrt(Bn T / (Es/N0)), mean loop
                                frequency within 2e-6 cycle per symbol of the offset
Carrier loop slip window        an SOF block 0.3, 0.6 and 1.2 rad past one decision sector in
                                8PSK, QPSK and pi/2-BPSK, beyond half the sector and inside
                                the whole: one slip counted, phase corrected by the sector
                                plus half the sine of the residual within 0.05 rad
Carrier loop slips              8PSK at 12 dB under the phase noise of section 6, pilots on,
                                10^6 data symbols: no uncorrected slip (section 6)
SNR estimator                   QPSK at 10, 13 and 18 dB and 8PSK at 14 and 18 dB: mean
                                variance over the second half of 20,000 symbols within 0.5 dB
                                of the channel
==============================  ==============================================================

The loop status registers (``FREQ_OFFSET``, ``RATE_CORR`` and ``NOISE_VAR``)
are checked by ``top_loop_status``. One QPSK carrier at 50 Msym/s and 13 dB,
with an offset of 1% of the symbol rate and +100 ppm, sends 16 frames of 8192
data symbols with pilots, which is eight time constants of the frequency
offload. The mean of 32 snapshots taken over the last frame in track is held
to the bounds in the following table.

==============================  ==============================================================
Register                        Bound
==============================  ==============================================================
Frequency offset                within 1e-4 of the symbol rate of the channel's offset
Timing correction               within 10% of the channel's symbol-clock error
Noise variance                  within 0.5 dB of the loop model on the same frames and
                                within 1 dB of the channel
==============================  ==============================================================

5 Channel Conditions
====================

The conditions of each target are listed in the following table. The link
tests use the default Es/N0 of 10 dB (pi/2-BPSK), 13 dB (QPSK) and 18 dB
(8PSK), roll-off 0.35 and a carrier at 31.25 MHz.

==========================  ==============================================================
Target                      Conditions
==========================  ==============================================================
Implementation loss         50 Msym/s, Es/N0 at theoretical BER 1e-3 (9.80 dB QPSK,
                            14.78 dB 8PSK), offset 1% of the symbol rate, symbol clock
                            +100 ppm, frames of 1024 data symbols, input at 500 LSB rms.
                            Points: QPSK and 8PSK at roll-off 0.35 and 0.05, and 8PSK at
                            roll-off 0.35 at 125 and 250 LSB rms (125 LSB is one of
                            sixteen equal carriers at 500 LSB in all). Six seeds of 86
                            QPSK or 58 8PSK frames a point. The DUT passes at up to 0.4 dB
                            of loss (section 4)
Cycle slips                 8PSK at 12 dB, 50 Msym/s, pilots on, frames of 8192 data
                            symbols, 10^6 data symbols, Wiener phase noise of section 6
Header error rate           QPSK at 4 dB, 50 Msym/s, offset 1% of the symbol rate, symbol clock
                            +100 ppm, measured in track over at least 3,000 headers
Acquisition                 QPSK at 4 dB, offsets to plus or minus 10%, rates 1 to 50 Msym/s,
                            200 seeded trials (section 2.1)
Adjacent carrier            neighbour 20 dB stronger at the band edge (generator only)
Clipping burst              5 us full-scale burst over a pilot block, SOF and header
                            (generator only)
==========================  ==============================================================

5.1 Impairment Tests
--------------------

The impairment tests use one QPSK carrier at 50 Msym/s, roll-off 0.35 and
offset 0.1% of the symbol rate unless the following table says otherwise.
A test passes with hard-decision errors within the bound of section 4 at the
link allowance of 1.0 dB, taken at the Es/N0 in the column "Bound at", and
with every frame from the third on delivered as in section 4.

================================  ===================================================  ========
Test                              Conditions                                           Bound at
================================  ===================================================  ========
``top_impair_multipath_*``        echo phase 0.7 rad, main ray at 7.76, 8.53, 12.29    9.80 dB
                                  and 10.60 dB (0.5 symbols 6 dB down, 0.5 and 10,
                                  1.5 and 6, 1.5 and 10)
``top_impair_leo_drift``          10 Msym/s, 8192-symbol frames with pilots, offset    9.80 dB
                                  1%, +100 ppm, drift 7.1 kHz/s and 0.35 ppm/s,
                                  9.80 dB
``top_impair_strobe_wrap``        8PSK at 45 Msym/s with pilots (R = 2, 2.361          14.78 dB
                                  samples per symbol), +100 ppm, 14.78 dB
``top_impair_weak_band_edge``     roll-off 0.05, offset 1%, 9.80 dB, 8PSK neighbour    9.80 dB
                                  20 dB stronger at 1.05 symbol rates above
``top_impair_clip_in_track``      pilots, 2048-symbol frames, 13 dB, burst from 40     13 dB
                                  symbols ahead of the pilot block of frame 5
``top_impair_vanish_mid_frame``   2048-symbol frames, 13 dB, gone from data symbol     13 dB
                                  300 of frame 4 for 1200 symbols
================================  ===================================================  ========

The multipath bound is taken at the output SINR of the best 8-tap T/2
equalizer. For each echo the main ray is sent at the Es/N0 at which that
equalizer reaches 9.80 dB, the QPSK Es/N0 of BER 1e-3, as computed by
``dv/scripts/eq_mmse_loss.py``. The block therefore has the link allowance
against the equalizer of its own length, not against an ideal receiver.

The drift is that of a 20.2 GHz downlink from a 550 km orbit at zenith,
where the Doppler rate peaks at 7.1 kHz/s and the symbol clock drifts by
0.35 ppm/s.

6 Phase Noise for the Cycle-Slip Target
=======================================

The phase noise is a Wiener process with a phase increment of 0.01 rad rms
per symbol (0.57 degrees). At 1 Msym/s this is a diffusion of 100 rad^2/s,
the phase noise of a free-running LNB and downconverter of about -76 dBc/Hz
at 10 kHz falling at 20 dB per decade. Higher symbol rates see less phase
noise per symbol from the same oscillator, so this level bounds every rate
the block supports. The test runs at 50 Msym/s because 10^6 symbols at
1 Msym/s would take 4 x 10^8 clocks.

7 Running the Tests
===================

The targets are listed in the following table.

=======================================  =====================================================
Command                                  Action
=======================================  =====================================================
``make test-model``                      builds and runs the generator and model self-tests
``make test-top``                        builds ``build/top`` and runs every test except the
                                         long ones, two at a time
``make test-top TOP_TESTS="a b"``        runs the named tests
``make test-top TOP_TESTS=long``         runs the long tests
``make unit-build``                      builds every unit testbench without running it.
                                         ``.ci/run`` builds them in a stage of their own, and
                                         its test stage runs them as built (``UNIT_BUILT=1``)
``make cycle-slips``                     runs ``top_cycle_slip_8psk`` (about 17 minutes)
``make full-plan``                       runs ``top_multi_full_plan``, 17 runs ``LONG_JOBS`` (3)
                                         at a time
``make leo-drift``                       runs ``top_impair_leo_drift``
``make probe-full-plan``                 runs ``top_multi_full_plan`` with ``+sir_probe`` and
                                         prints the bound checkers' ``SIR_PROBE`` lines of the
                                         shared run. It fails when the engine line or the
                                         input-buffer or symbol-queue line of any carrier is
                                         missing
``make noise-search-long``               runs ``top_noise_only_search_long``
``make acq-trials``                      runs ``top_acq_trials`` ``LONG_JOBS`` (3) trials at a
                                         time and prints the pass count and the failing seeds.
                                         Each trial's verdict line is written to the test log
                                         as the trial ends
``make header-error-rate``               runs ``top_header_error_rate`` ``LONG_JOBS`` (3) runs at
                                         a time and prints the failure count and its upper
                                         bound
``make impl-loss``                       runs the six ``top_impl_loss_target_*`` points, their
                                         seeds ``LONG_JOBS`` (3) at a time, prints one result
                                         line a point and fails on a missed point
=======================================  =====================================================

``make test`` runs every test except the long ones, so that CI stays within
its processor-time budget (``doc/verification.rst``, section 4.1). The
long runs moved out of ``make test`` for that budget are listed in the
following table with the subset that ``make test`` keeps of each. No test
was shortened or moved for the later cut of that budget, which came from
the builds and runs of the planted faults.

==================================  ====================  ==================================
Long run                            Target                Kept in ``make test``
==================================  ====================  ==================================
``top_multi_full_plan``             ``make full-plan``    ``top_multi_full_plan_subset``
``top_impair_leo_drift``            ``make leo-drift``    ``top_impair_leo_drift_short``
``top_impl_loss_target_*``          ``make impl-loss``    ``top_impl_loss_*`` (smoke check)
==================================  ====================  ==================================

The runner prints the wall time and the processor time of every test (the
test's process and its child runs) and their totals. ``LONG_JOBS`` sets
how many runs the long targets start at a time.

Each test writes its log to ``build/top/logs/<test>.log``, which ends with
the state and counters of every checked carrier. A failing test prints the
tail of its log. With ``SIR_TRACE_BEATS`` set in the environment, every
accepted beat is written to the log. With ``SIR_ACQ_TRIALS`` set to trial
indices separated by commas, ``top_acq_trials`` runs only those trials, and
each of them must pass.

``top_runner_known_outcomes`` holds the runner's verdicts on listed and
unlisted failures to the rule of ``doc/verification.rst``, section 4.3, on
the exit statuses and signals of real child processes.

Any test or target runs at another SOF threshold without an edit. With
``+sir_thresh=<value>`` among the test names (for example
``make test-top TOP_TESTS="top_multi_full_plan +sir_thresh=8"``) or
``SIR_THRESH=<value>`` in the environment (for example
``SIR_THRESH=8 make noise-search-long``), every carrier setting that the
testbench computes by the rules of section 1.3 takes ``THRESH`` = 16 x value,
the value being the threshold in times the noise estimate, from 0 to
15.9375. The plusarg takes precedence over the environment, and a value
outside the field fails the test. A test that sets ``THRESH`` itself
(``top_replace_in_header_window`` and the tests of section 2.5) keeps its
own value, and the tests ending in ``_thresh8`` run a registered test at 8.

8 Results
=========

The model self-tests (``make test-model``) pass. The measured values are
listed in the following table.

==============================  ==============================================
Check                           Measured
==============================  ==============================================
BCH against galois              480 vectors, no mismatch
Clean signal MER                49.5 dB (roll-off 0.05), 51.0 dB (0.35)
Es/N0                           10.04 dB at 10 dB, 6.02 dB at 6 dB,
                                13.96 dB at 14 dB
Frequency offset and drift      99,915 Hz for 100,000 Hz, 2.000e9 Hz/s
Phase noise                     0.0203 rad for 0.0200 rad per symbol
Clock error and timing drift    99.6 ppm for 100 ppm, -0.0672 for -0.0680 symbol
Two-ray multipath               0.296 at 0.734 rad for 0.300 at 0.700 rad
Reciprocal of the demapper      worst relative error 2.8e-4
Ideal receiver BER              12, 9 and 24 errors against bounds of 26, 41
                                and 52 (pi/2-BPSK, QPSK, 8PSK)
==============================  ==============================================

The top-level results of the last full run of ``make test``, made by
``.ci/run`` on a clean clone, are listed in the following table. The listed
failures are those of ``dv/tests/known_issues.txt``. The loop models, the
impairment tests and the cycle-slip test are reported in section 8.1.

=======================================  =====================================
Test                                     Result
=======================================  =====================================
``top_link_*``                           pass, all 13
``top_header_*``                         pass, all 3
``top_reset_*``, ``top_restart_*``       pass, all 3
``top_random_initial_state``             pass
``top_backpressure_*``                   pass, both
``top_register_map``                     pass
``top_loop_status``                      pass
``top_impl_loss_qpsk``, ``_8psk``        pass (smoke check), -0.03 dB and
                                         0.29 dB
``top_impl_loss_*_rolloff_0p05``         pass (smoke check), 0.08 dB (QPSK)
                                         and 0.39 dB (8PSK)
``top_impair_*``                         pass, all 9
``top_review_s2_*`` to ``s5_*``          pass, all 4
``top_review_r16_*``, ``r17_*``,         pass, all 3
``r18_*``
``top_multi_plan_refused``               pass
``top_multi_isolation``                  pass
``top_multi_hol_full_queue``             pass
``top_multi_restart_under_traffic``      pass
``top_multi_output_stall``               pass
``top_multi_fast_same_lane``             pass
``top_multi_worst_plan_fast_pair``       pass
``top_multi_full_plan``                  long, pass (``make probe-full-plan``)
``top_retune_*``                         pass, all 4
``top_noise_only_search``                pass
``top_acq_confirm_early_late``           pass
``top_acq_trials_subset``                fail, listed
=======================================  =====================================

8.1 Loop Models, Impairments and Cycle Slips
--------------------------------------------

The loop models were measured by ``make test-model``, with the results in
the following table.

==============================  ==============================================
Check                           Measured (bound)
==============================  ==============================================
SOF frequency                   rms 1.61e-3 (2.04e-3), max 5.71e-3 (0.031)
                                cycle per symbol, worst of the five offsets
Refined frequency               rms 6.13e-4 (6.58e-4) cycle per symbol
SOF phase                       rms 0.082 rad (0.118)
Timing loop integrator          1573 (ideal 1579) at sps 2.125, 1365 (1342)
                                at sps 2.5
Timing loop eye error           -31.1 dB at sps 2.125, -35.9 dB at sps 2.5
                                (-25 dB)
Timing loop pull-in             0.126, 0.132 and 0.105 UI rms at roll-offs
                                0.05, 0.10 and 0.20 (0.15), against 0.254,
                                0.257 and 0.253 UI without the pull-in gear.
                                At 0.35, which has no pull-in gear, 0.189 UI
Output level steps              last step at on-time sample 80, 90 and 100
                                for 1, 2 and 3 steps (128), against 250, 440
                                and 620 with the weight of 1/128 alone
Return to search                last step 90 samples after the return (128),
                                against 520 without the repeated fast start.
                                Strobe error 0.121, 0.107 and 0.120 UI rms
                                (0.15), against 0.235, 0.227 and 0.231 UI
Carrier loop tracking           phase rms 0.0257 rad (0.0257 +- 25%),
                                frequency error -1.1e-7 cycle per symbol
Carrier loop slip window        1 repair in each of 8PSK, QPSK and
                                pi/2-BPSK, phase within 0.02 rad of the
                                expected correction
Carrier loop slips              no rotated run in 1,007,616 symbols at the
                                tracking gains of section 1.3. The former
                                gains (PLL_KPT 9, PLL_KIT 12) gave 34
SNR estimator                   9.97, 12.96 and 17.96 dB for QPSK at 10, 13
                                and 18 dB, 14.01 and 17.96 dB for 8PSK at 14
                                and 18 dB (0.5 dB)
==============================  ==============================================

The impairment tests, ``top_loop_status`` and the cycle-slip test were run
with ``make test-top TOP_TESTS="<name>"`` and ``make cycle-slips``. The
results are listed in the following table.

==================================  ===========================================
Test                                Result
==================================  ===========================================
``top_impair_multipath_0p5_6db``    pass, 51 bit errors in 30,720 (bound 132)
``top_impair_multipath_0p5_10db``   pass, 44 in 30,720 (bound 132)
``top_impair_multipath_1p5_6db``    pass, 19 in 28,672 (bound 125)
``top_impair_multipath_1p5_10db``   pass, 32 in 28,672 (bound 125)
``top_impair_leo_drift``            pass, 77 in 65,536 (bound 252), 4 frames
                                    checked of 6 finished, on the design at
                                    commit 15f6e2d (221 s)
``top_impair_leo_drift_short``      pass, 61 in 32,768 (bound 139)
``top_impair_strobe_wrap``          pass, 75 in 61,440 (bound 223), a strobe
                                    dropped every 6.54 inputs
``top_impair_clip_in_track``        pass, hold and back to track, 0 slips,
                                    285 skips, frame under the burst whole
                                    with ``sat``
``top_impair_vanish_mid_frame``     pass, the open frame ends at its length
                                    with ``lostlock``, 0 bit errors in 28,672
                                    after the return (bound 8)
``top_impair_weak_band_edge``       pass in the last ``.ci/run``; on an
                                    earlier design it failed with frame 2
                                    609 of 2048 hard decisions wrong
``top_loop_status``                 pass, ``FREQ_OFFSET`` 499,627 Hz for
                                    500,000 Hz, ``RATE_CORR`` 98.41 ppm for
                                    100 ppm, Es/N0 from ``NOISE_VAR`` 12.70
                                    dB (model 13.05 dB, channel 13.00 dB)
``top_cycle_slip_8psk``             pass, no slip and no rotated run in
                                    1,015,808 data symbols of 124 frames,
                                    43,880 bit errors in 3,047,424 (bound
                                    56,646), slip counter 0, on the design
                                    at commit 15f6e2d (``make cycle-slips``,
                                    999 s)
==================================  ===========================================

8.2 Sixteen Carriers, Retunes and Acquisition
---------------------------------------------

The tests of section 2.1 were run by name on two cores, and the long ones
from their make targets. The results are listed in the following table.

==========================================  ===================================================
Test or target                              Result
==========================================  ===================================================
``top_multi_plan_refused``                  pass, carrier 2 from R = 106 to 105 refused at
                                            weight 123367
``top_multi_fast_same_lane``                pass in the last ``.ci/run``. On an earlier design
                                            carrier 0 of the pair 0 and 2 decoded a false
                                            header in its lead-in filler and delivered no
                                            frame
``top_retune_two_carriers_same_clock``      pass, 7 frames of each carrier checked,
                                            ``FREQ_OFFSET`` +0.0700 and -0.0898 of the
                                            symbol rate
``top_retune_others_bit_exact``             pass, 918, 490 and 77 beats equal to the alone
                                            runs
``top_noise_only_search``                   pass with ``+sir_probe``, no SOF detection in 10^5
                                            symbol periods: 99,845 armed symbols, none above
                                            the threshold, 256 above half of it, no local
                                            peak, no header result and no frame. With no
                                            detection in the run, the 95% bound r < 3.0e-5
                                            per symbol period and p_c = 2.6e-3 give fewer
                                            than 0.5 false frames per hour at 50 Msym/s by
                                            the acquisition specification, section 5.3
``top_retune_settle_timeout``               pass
``top_retune_clears_steering``              pass
``top_acq_trials_subset``                   fail, listed. Trials 0 to 2 of ``make acq-trials``
                                            give its verdicts: trial 0 fails, trials 1 and 2
                                            pass
``top_multi_full_plan``                     not run on the current design (``make
                                            full-plan``). On an earlier design carrier 0
                                            (roll-off 0.05) delivered frame 1 with 750 of
                                            2048 hard decisions wrong and then no frame,
                                            alone too
``top_multi_full_plan_subset``              pass, the 16 carriers' headers in flight together
                                            from clock 517,725 to 518,431, the alone runs of
                                            carriers 0, 1 and 15 (7,916, 7,724 and 369 beats)
                                            prefixes of the shared run
``make acq-trials``                         pass, 195 of 200 trials by the rule of section
                                            2.1, against at least 190, 97.5% (95% interval
                                            94.3% to 99.2%), on the design at commit 15f6e2d
                                            with ``LONG_JOBS=2`` (2,517 s). At roll-off 0.05,
                                            96 of 100 passed (90.1% to 98.9%), and at 0.35,
                                            99 of 100 (94.6% to 99.97%). Trials 0, 46, 112
                                            (roll-off 0.05, +7.3% to +10%) and 103 (roll-off
                                            0.35, -9.1%) show neither header and are
                                            confirmed from frame 2 on. Trial 180 (roll-off
                                            0.05, -0.9%) is confirmed by frame 1, but
                                            ``HDR_STATUS`` also shows the header 0x1c543,
                                            which was never sent
``make header-error-rate``                  11 failures in 3,297 headers in track, 0.33%,
                                            95% upper bound 0.55%, against 1%, on the
                                            design at commit d3cc8c6 with ``LONG_JOBS=2``
                                            (2,934 s), before the frame synchronizer's
                                            header port register
``make probe-full-plan``                    0.970 engine outputs per busy clock, deepest
                                            input buffer 52 of 128 pairs, deepest symbol
                                            queue 22 of 128 pairs (both carrier 0), no
                                            overflow, on the design at commit 15f6e2d with
                                            ``LONG_JOBS=2`` (624 s)
``make noise-search-long``                  pass, 2 SOF detections in 10^6 symbol periods
                                            (8,500,000 clocks) at ``THRESH`` 12, both
                                            failed headers, no decoded false header, no
                                            frame on the stream, on the design at commit
                                            15f6e2d (828 s)
==========================================  ===================================================

8.3 Review Tests
----------------

The tests of the second reading of the design review were run with
``make test-top TOP_TESTS="<name>"``. In these tests a frame whose last
symbol was sent less than 15,000 clocks plus 200 symbols before the end of
the run may still be in flight. It is checked in full if it is delivered,
but it does not count towards the frames that must be delivered. The results
are listed in the following table.

==================================  ===========================================
Test                                Result
==================================  ===========================================
``top_review_s2_clip_over_sof``     pass, no reacquisition and no ``LOL``,
                                    frame 5 under the burst lost (1 failed
                                    header, 1 SOF miss, 53 skips), frames 6
                                    to 10 delivered, 1 bit error in 16,384
                                    (bound 7)
``top_review_s3_vanish_in_search``  fail, after its return the carrier is
                                    found again but delivers none of the 4
                                    finished frames (at least 2 required)
``top_review_s4_isolated_clips``    pass, 487 clipped samples, no hold, 0
                                    skips, 0 bit errors in 4,096 (bound 5)
``top_review_s5_strong_neighbour``  pass, 1 failed header, frames 1 to 9
                                    delivered, 0 bit errors in 18,432
                                    (bound 7)
==================================  ===========================================

8.4 Thresholds, False Detections and Header Status
--------------------------------------------------

The tests of section 2.5 and the trial subset were run by name with the
threshold option of section 7, one test at a time beside other runs on a
loaded machine, so the times are wall times of about a third of the usual
speed. The results are listed in the following table. The header status
is not in the register file of this design, so ``top_header_status`` and
the trial rule could not pass here.

=================================================  ==================================================
Test or target                                     Result
=================================================  ==================================================
``SIR_THRESH=8 make noise-search-long``            fail, the checker ``a_barrier`` of symbol issue
                                                   fired at clock 2,403,130 (about 282,700 symbol
                                                   periods)
``top_cover_confirming_header_fail_thresh8``       fail, a further failed header in frame 1 (HDR_FAIL
                                                   +2 where +1 is expected), listed
``top_cover_reacquire_timeout_in_header_thresh8``  fail, two failed headers where frame 6's header
                                                   must decode, listed
``top_multi_full_plan_thresh8`` (long)             fail, carrier 5 fails 22 headers and delivers
                                                   frame 5 first, in the shared run and alone, every
                                                   other carrier passes and every alone run is a
                                                   prefix of the shared run, listed (2,972 s)
``top_r21_low_thresh_sixteen``                     pass, the noise carriers failed 0 to 4 headers
                                                   each and the carriers with frames 9 and 5, both
                                                   delivered frame 2 first, every run a prefix of the
                                                   shared run (36 s on two jobs). With four carriers
                                                   of frames at 20 Msym/s and six runs it passed as
                                                   well (153 s)
``top_r22_decoy_before_sof``                       fail at every spacing, the decoy's header fails,
                                                   frame lock after the SOF of frame 2 and frame 3
                                                   delivered first, listed
``top_r29_decoy_level_step``                       fail as ``top_r22_decoy_before_sof``, listed
``top_r27_noise_carrier_share``                    pass, carrier 0 out of search in 58 of 58 reads,
                                                   carrier 2's 1,647 alone beats a prefix of its
                                                   2,092 shared beats
``top_r28_long_frames_low_thresh``                 fail, acquire from clock 1,605 to the end of the
                                                   run (861,609) with 26 failed headers and no
                                                   frame, listed
``top_header_status``                              fail, 0x200 unmapped (no ``HDR_STATUS``), listed
``top_review_r17_*``, ``top_review_r18_*``         pass, both
``top_acq_trials_subset``                          fail, 0 of 3 by the rule of section 2.1, with
                                                   trials 0 and 1 confirmed by the second frame and
                                                   frame 2 delivered first, and trial 2 locked after
                                                   the SOF of frame 3 with no frame delivered, listed
=================================================  ==================================================

The tests added for the review items R17, R18, R21, R22 and R29 were run
together with ``make test-top TOP_TESTS="<names> +sir_probe"`` on two jobs,
on the current design, and all pass. Their results are listed in the
following table. ``top_multi_full_plan_thresh6`` (long) has not been run.

=====================================  ===========================================
Test                                   Result
=====================================  ===========================================
``top_review_r17_pending_steering``    pass, acquire from clock 3,168, 28 reads
                                       of ``FREQ_OFFSET`` all 0 up to the SOF of
                                       the stream's frame 1 (clock 14,356),
                                       ``HDR_FAIL`` 0
``top_review_r18_pending_steering``    pass, the same reads and states
``top_r22_decoy_detected``             pass, each of the four decoys read in
                                       acquire at clock 3,048, 600 clocks after
                                       its SOF ended on the sample bus, and the
                                       correlator's checker counted one peak in
                                       each run
``top_r21_noise_detection_rate``       pass, 17 failed headers and 17 entries to
                                       acquire in 5,000 symbol periods (one
                                       detection per 294), none decoded (65 s of
                                       processor time)
=====================================  ===========================================

