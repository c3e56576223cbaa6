=========================
Sirsa-DEMOD Design Review
=========================

1 Method
========

Each fault found in the design is listed below with its fix and the test or
run that covers it. Section 2 lists the first findings, section 3 the
cases added later, section 4 the review of the timing, acquisition and
budget changes, section 5 the loop budgets and section 6 the review of the
first release candidate. "Not yet covered" means that no test of the project
exercises the case yet. A test marked as a known issue runs in the suite and
fails, as listed in the README. A run marked as missed has been made and
does not reach its target.

2 First Review
==============

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Issue held at the first data symbol starves the equalizer of the two
       look-ahead symbols it needs for the last header symbols, so the
       header never completes and the queue fills.
     - Serious
     - Issue stops at the first data symbol plus the look-ahead. The mode
       switch happens at the equalizer output of the first data symbol,
       marked in its tag. A header-wait timeout releases with the frame
       discarded.
     - ``top_header_back_to_back``, ``top_header_wait_timeout``, ``unit-acq`` (barrier)
   * - R2
     - One full symbol queue stalls timing recovery, which stalls the shared
       engine, and every input buffer overflows.
     - Serious
     - A burst of a carrier starts only when its symbol queue has room for
       the most symbols the burst can produce (``acq_room``).
     - ``unit-acq`` (room accounting), ``unit-filter`` (room gating), ``top_multi_hol_full_queue``, ``top_multi_full_plan`` (16 carriers at the rate limit with every header wait at once)
   * - R3
     - A weight-4 error with S1 = S3 = 0 raises the register length to 4,
       and a locator cut to four coefficients passes as one correction.
     - Serious
     - The x^4 coefficient is kept. Failure when L > 3, when the degree
       differs from L or from the number of roots in the 36 kept positions.
     - ``unit-header`` (all 325 patterns from galois), ``top_header_three_and_four_errors``, proof ``header``
   * - R4
     - SOF-only derotation leaves 0.44 rad rms at the last header symbol at
       Es/N0 = 4 dB, so the header error rate exceeds 1%.
     - Serious
     - In frame lock and track the header is derotated with the tracked
       frequency and the SOF phase. In search and acquire the SOF estimate
       is refined decision-directed over the header.
     - ``unit-frame_sync`` (estimator at 4 dB), ``make header-error-rate`` (4 dB in track, at least 3,000 headers; its 95% upper bound is missed)
   * - R5
     - Small retunes were not marked, the marker could be lost by
       decimation, two writers shared one NCO add port, and a retune at
       detection corrupted the header in flight.
     - Serious
     - Every frame-sync retune is marked and ORed through decimation. The
       NCO has two add inputs. The retune is sent after the detected
       frame's header has passed and decoded. A settle timeout returns to search.
     - ``unit-mixer`` (both add ports in one clock, marker), ``unit-frame_sync`` (search retune), ``top_retune_two_carriers_same_clock``, ``top_retune_settle_timeout``, ``top_retune_clears_steering``, ``top_acq_trials_subset`` (known issue) and ``make acq-trials`` (offsets to +10% and -10%, missed). Directed acquisition at 0 and +-0.2% is not yet covered.
   * - R6
     - Behind the matched filter at a 10% offset the Gardner detector and
       the SOF correlator lose the band edge, so the first SOF is missed.
     - Serious
     - A search filter replaces the RRC in alternate search dwells. At
       roll-offs 0.10 to 0.35 it is a lowpass wider than the band by 10% of
       the symbol rate on each side, and at roll-off 0.05 it is the RRC of
       roll-off 0.35. At roll-off 0.05 the first dwell after a restart ends
       after 804 symbols, so the search filter takes effect before the SOF
       of frame 1.
     - ``unit-filter`` (search filter sets, the RRC 0.35 response at roll-off 0.05), ``unit-acq`` (wide select), ``make acq-trials`` (200 trials, roll-off 0.05 and 0.35 alternating, 195 of 200 on the design at commit 15f6e2d, 96 and 99 of 100 at roll-off 0.05 and 0.35)
   * - R7
     - Nearest-bin RRC selection from 8 bins costs about 0.33 dB for 8PSK at
       roll-off 0.05.
     - Serious
     - RRC taps are interpolated at restart between grid tables, so the
       mismatch costs at most 0.05 dB.
     - ``unit-filter`` (sps midway between grid points), ``tools/gen_filter_tables.py --report`` (0.012 dB). Loss at the top level at such sps is not yet covered.
   * - R8
     - Credits summing past the buffer let a stall empty the free list with
       no carrier over its credit, so frames stay open or mix. A restart
       leaked pages.
     - Serious
     - Credit sums past the buffer are refused. An empty free list counts as
       an exhausted credit. The terminator is a pending flag that needs no
       slot. A restart returns its pages.
     - ``unit-outbuf``, ``unit-regfile`` (credit sums), proofs ``outbuf_pages`` and ``outbuf_frames``, ``top_multi_output_stall``
   * - R9
     - A write-back of the old generation after a restart revives old state,
       and a 2-bit generation can wrap while old items are live.
     - Serious
     - The generation is stored with every context and carried by every
       write-back, and stale ones are dropped. A clear wins in the same
       clock. Restarts of one carrier are held for ``SIR_RESTART_GUARD``
       clocks.
     - restart cases of every unit testbench, ``top_multi_restart_under_traffic``, ``top_retune_others_bit_exact``
   * - R10
     - A clipping burst over a pilot block or an SOF rotates the PLL, counts
       false slips or loads a biased frequency.
     - Serious
     - Every data-aided update is gated on the saturation flags of the
       symbols it uses, and each skip is counted.
     - ``unit-carrier``, ``unit-frame_sync`` and ``unit-demapper`` (skips counted), ``top_review_s2_clip_over_sof``, ``top_impair_clip_in_track`` (burst over a pilot block in track)
   * - R11
     - A failed header in track left the barrier and the flywheel undefined.
     - Minor
     - The barrier is released with the frame discarded, carrier recovery
       holds until the next SOF, and the flywheel accepts the next SOF at any
       legal frame end.
     - ``unit-frame_sync`` (failed header, next SOF at a legal frame end)
   * - R12
     - Three carriers at R = 2 and thirteen at R = 34 sum to exactly
       400 MS/s but round-up table entries push the sum past the limit.
     - Minor
     - The requirement is to refuse every plan past 400 MS/s, so the limit
       stays floor(65536 x 800 / 425) and the entries round up. A plan
       within 0.052 MS/s below 400 MS/s, such as this one, is refused too,
       and the interface specification says so.
     - ``unit-regfile`` (3 x R = 2 and 13 x R = 34, exactly 400 MS/s, refused), ``top_register_map``, ``top_multi_plan_refused`` (16-carrier plan closest below the limit accepted, one ratio step more refused)
   * - R13
     - A full-scale input at 45 degrees needs a 13th bit in the mixer.
     - Minor
     - The product saturates and ORs into the saturation flag.
     - ``unit-mixer`` (45 degree full-scale product clamped and flagged)
   * - R14
     - Header symbols pass the demapper before they are decoded, so their
       noise cannot be measured there.
     - Minor
     - The frame synchronizer measures the header noise from its store.
     - ``unit-frame_sync`` (header noise), ``unit-demapper`` (header variance)
   * - R15
     - A slip found at the next SOF of a frame without pilots comes after
       the frame's TLAST.
     - Minor
     - It is flagged on the next frame and counted.
     - ``unit-carrier`` (slip at an SOF flagged on the next frame)

3 Second Review
===============

The later cases are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A truncated frame's terminator waits behind the next frame's beats
       when a stall frees a page while the terminator is pending, so frames
       mix, and one flag stands for two terminators.
     - Serious
     - A carrier accepts no new frame until its pending terminator has been
       sent. A frame that starts meanwhile is dropped whole and counted as
       truncated.
     - ``unit-outbuf`` (page freed while a terminator is pending), proof ``outbuf_frames``, ``top_multi_output_stall``
   * - S2
     - A clipping burst over the SOF and header of a frame of unknown length
       leaves the flywheel coasting on the previous length, so every
       prediction misses and lock is lost.
     - Serious
     - After a lost header the carrier stays locked and accepts an SOF within
       one symbol of any legal frame end, counted from the lost frame, beside
       the window of the last decoded length, whose misses are coasted up to
       MISS.
     - ``unit-frame_sync`` (``miss``, ``lost_window``, ``faded``), ``top_review_s2_clip_over_sof``
   * - S3
     - False SOF detections in search add random retunes that accumulate in
       the steering offset and push the NCO outside the search range.
     - Serious
     - Every entry to search sets the steering offset to zero and marks it
       as a retune.
     - ``unit-acq`` (clear on entry to search), ``unit-mixer`` (clear precedence), ``top_review_s3_vanish_in_search``
   * - S4
     - Isolated clipped samples flag every symbol of a slow carrier, because
       the flag is held for the long filter span, so its loops never run.
     - Serious
     - The engine counts flagged CIC pairs over its span and sets the flag
       only above a per-carrier share.
     - ``unit-filter`` (saturation share), ``top_review_s4_isolated_clips``
   * - S5
     - With a neighbour 20 dB stronger at the band edge, a search filter
       wider than the band admits enough of it that no SOF threshold works.
     - Serious
     - Search starts on the matched filter and alternates with the search
       filter at every dwell until a header decodes. At roll-off 0.05 the
       search filter passes such a neighbour at an ISR of 4.3 dB.
     - ``unit-acq`` (wide and matched alternation), ``top_review_s5_strong_neighbour``, ``top_impair_weak_band_edge`` (roll-off 0.05)

4 Review of the Timing, Acquisition and Budget Changes
======================================================

A later review read the changed timing, frame-synchronizer and budget
passages of the design. Its findings are listed in the following table.
R16 and R17 change the fix of R5: the retune is made at the confirmation
of a header found in search, not at its first decode.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R16
     - Steering off, carrier 0 at 10 Msym/s alone and beside carrier 1 at
       50 Msym/s. Frame lock is decided behind the symbol queue, and a gear
       shift placed on carrier 0's next front-end sample takes effect after
       a number of its symbols that depends on carrier 1's traffic, so the
       two runs differ.
     - Serious
     - A mode decided behind the queue carries the carrier's own symbol
       index n + 256, where the timing unit applies it, and the timing unit
       passes the filter choice to the engine for the carrier's own burst
       four bursts on. The equalizer's centre is held by a constraint in
       its own tap update.
     - ``top_review_r16_gear_isolation``, ``top_multi_isolation``, ``unit-timing`` (mode events), ``unit-filter`` (mode relay)
   * - R17
     - Steering 0, true offset +2%, a false pending retune of +5%. The
       replacing detection was mixed after the false retune and measures
       -3%, so steering set to 0 - 3% leaves the carrier 5% off.
     - Serious
     - No retune is made for a pending header. At confirmation the retune
       is measured against the steering that mixed the confirming frame's
       own samples.
     - ``top_review_r17_false_header_near``, ``unit-acq`` (pending header)
   * - R18
     - True offset +8%, a false estimate of -7%. The true SOF arrives 15%
       off, behind the matched filter and beyond the estimator's range, so
       the carrier waits up to 33,828 symbols for the false window.
     - Serious
     - While a header is pending the carrier keeps its steering and the
       search filter. The retune and the filter switch happen at
       confirmation, and the first delivered frame is the one after the
       confirming frame.
     - ``top_review_r18_false_header_far``, ``top_acq_trials_subset``, ``make acq-trials``
   * - R19
     - Three 50 Msym/s carriers at R = 2 and one at R = 3 pass the 400 MS/s
       rule. Two of the fast carriers share a lane of the estimator job
       engine with equal deadlines, so the second waits 55.9 symbol periods
       against 48.
     - Serious
     - The plan check also refuses symbol rates that sum past 128 Msym/s,
       and the job engine schedules by deadline.
     - ``top_multi_plan_refused``, ``top_multi_worst_plan_fast_pair``, ``top_multi_worst_plan_aligned`` (long), ``top_multi_fast_same_lane``, ``unit-frame_sync`` (deadline cases, worst 2x50 lane 0+14x2), ``unit-regfile`` (third carrier at 50 Msym/s refused)
   * - R20
     - Layout at 2 to 4 carriers drops two or three compare-select levels of
       the arbiters, the engine scheduler, the timing unit's context file,
       issue, the AXI round robin and the APB page mux, so their placed
       timing at 16 carriers is never seen.
     - Serious
     - Layout runs keep 16 carriers. A unit past about 50,000 cells is laid
       out as its submodules, and a replicated lane once.
     - ``make pnr``

5 Loop Budgets
==============

The floating-point loop models of the reference model recompute the loop
budgets of the design. Their finding is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - 8PSK at Es/N0 = 12 dB under the phase noise of the cycle-slip target.
       With the tracking gains (``PLL_KPT`` 9, ``PLL_KIT`` 12, Bn*T 0.0036)
       the linear estimate of the tracking error is about 0.08 rad rms, and
       the carrier-loop model alone shows 34 rotated runs in 10^6 data
       symbols. 16 of them end inside a data block, where no block estimate
       sees them, and 2 are kept across a pilot block.
     - Serious
     - The tracking gains are now ``PLL_KPT`` 8 and ``PLL_KIT`` 11 (double
       the bandwidth), which removes every slip in the model and in the
       block. The slip window of the block estimate is the whole decision
       sector of the nearest multiple.
     - ``make test-model`` (``loop_carrier_slips``), ``make cycle-slips``, ``unit-carrier`` (slips under phase noise)

6 Review of the First Release Candidate
=======================================

A review of the RTL, the known issues and the figures of the first release
candidate, and a second reading of the revised design, found the cases
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R21
     - ``THRESH`` at 8, a value that the register accepts.
       ``make noise-search-long`` stopped on the barrier checker of symbol
       issue, and in the full plan a pi/2-BPSK carrier at 7.093 Msym/s
       failed 22 headers where true headers were due.
     - Serious
     - Every threshold keeps the invariants, and false detections cost
       acquisition time only.
     - ``top_r21_low_thresh_sixteen``, ``top_r21_noise_detection_rate``, ``top_cover_confirming_header_fail_thresh8``, ``top_cover_reacquire_timeout_in_header_thresh8``, ``top_multi_full_plan_thresh8`` (long, known issue), ``top_multi_full_plan_thresh6`` (long, not run), ``SIR_THRESH=8 make noise-search-long`` (missed, a checker fires)
   * - R22
     - A false detection a few symbols ahead of the true SOF of the same
       carrier. Its window overlaps the true SOF, which is never taken, so
       the carrier waits for the false header and misses the frame.
     - Serious
     - A detection with the larger metric inside the window of a pending or
       in-header detection of the same carrier replaces it.
     - ``top_r22_decoy_before_sof``, ``top_r22_decoy_detected``
   * - R23
     - The centre of the equalizer's energy drifts past 1.125 taps in lock.
       The taps shift one symbol and the output drops or repeats a symbol,
       so every LLR after it in the frame sits one position off until the
       next SOF.
     - Serious
     - The window of input samples moves with the taps, so every output
       keeps its symbol. A per-carrier window offset of -3 to +1 symbols
       has 12 pairs of history, and the carrier runs at the longer
       latency of 3 symbols from restart. A shift past the range is
       flagged on the frame in TUSER and pulsed for the ``EQ_RANGE``
       counter.
     - ``top_eq_shift_drift``, ``unit-equalizer`` (drift, held, scripted
       shifts and range drift)
   * - R24
     - The first SOF, 256 symbols after the signal appears, is missed and
       the header of the second frame decodes. The requirement counts the
       trial, and the rule of confirmation by the second frame failed it.
     - Serious
     - A trial passes when the header of the first or the second frame
       decodes to the sent word, seen at the ports through the header
       status or ``TUSER``, and the share confirmed by the second frame is
       reported beside it.
     - ``top_acq_trials_subset`` (known issue), ``make acq-trials`` (195 of 200 on the design at commit 15f6e2d, 96 and 99 of 100 at roll-off 0.05 and 0.35), ``top_header_status``
   * - R25
     - The CI run took 172 minutes of processor time on eight cores, so two
       cores would need about 90 minutes, with little margin before the
       two-hour limit.
     - Serious
     - ``.ci/run`` prints the processor time of each stage and of the run.
       The full plan and the long drift run moved to their own make targets
       with a subset kept in ``make test``, the unit testbenches build at
       -O0 through ccache, and each planted fault runs only the cases it
       needs, reuses its unit's build through ccache and stops at its
       first failed check.
     - ``.ci/run`` limited to two cores (missed: 88 minutes of wall time
       and 140 minutes of processor time, against about an hour and 120)
   * - R26
     - A barrier placed at the largest equalizer latency lets the first
       data symbol of a carrier at its smaller latency leave before its
       header result.
     - Serious
     - The latency is the same on every output and carried in the tag
       (``SIR_TAG_EQLAT``), and the barrier is placed at it
       (``SIR_EQ_LOOKAHEAD`` = 3). A shift that falls between a detection
       and the release of its barrier waits for the release, and a shift
       before the carrier's first barrier moves the taps alone, so the
       window keeps its range for the frames.
     - ``top_eq_shift_in_header``, ``top_header_back_to_back``,
       ``top_header_wait_timeout``, ``unit-equalizer`` (scripted shifts,
       deferred shift, replacing barrier, shift past the range at -3)
   * - R27
     - Carriers 0 and 2 at 50 Msym/s on one job lane, carrier 0 on noise at
       a threshold near zero, so it detects about every 32 symbols and
       starts an estimator job each time, while carrier 2 waits for its
       header past 48 symbol periods. Carrier 2's stream then depends on
       carrier 0's register.
     - Serious
     - Each carrier's detections take a bounded share of the job engine,
       and the deadline analysis of the worst plan assumes every carrier
       detects as often as the rules allow.
     - ``top_r27_noise_carrier_share``
   * - R28
     - QPSK with frames of 32 blocks at a threshold near zero. About 2% of
       the false detections decode, so some two dozen replace the pending
       true header before its confirming SOF, and the carrier is never
       confirmed.
     - Serious
     - A carrier keeps the strongest replaced header beside the latest one
       until one is confirmed by its own SOF.
     - ``top_r28_long_frames_low_thresh`` (known issue), ``unit-frame_sync`` (``false_headers``), ``top_review_r17_false_header_near``, ``top_review_r18_false_header_far``, ``top_review_r17_pending_steering``, ``top_review_r18_pending_steering``
   * - R29
     - A noise peak detected at 8 times the noise estimate, then a 6 dB level
       step down. The true SOF inside the false header has a raw metric of
       one sixteenth of its normalized size and never replaces the false
       one.
     - Serious
     - Replacement compares the metric normalized as the threshold tests
       it.
     - ``top_r29_decoy_level_step``, ``top_r22_decoy_detected``
