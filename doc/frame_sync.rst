=====================
Frame Synchronizer
=====================

1 Design
========

The frame synchronizer (``sir_frame_sync``) sits between the equalizer and
carrier recovery. Every equalizer output passes through it with a fixed
latency of 10 clocks (``eq_valid`` to ``fs_valid``) and leaves on the ``fs``
bus with its kind, index, modulation and frame flags. Alongside the symbol
path the unit finds the start of each frame, estimates frequency and phase,
slices the header for the header decoder, holds the symbol issue at a barrier
until the header result is known, and predicts the next frame.

The unit is built from the submodules listed in the following table. The
flywheel (``sir_fs_fly``) and the job engine (``sir_fs_est``) are each split
into the steps of one symbol or one job, and the rows under them name these
steps.

==================  ================================================================
Module              Function
==================  ================================================================
sir_fs_corr         previous-symbol store and differential product
sir_fs_corr_window  product gain, lag history, lag group sums
sir_fs_corr_detect  correlation metric, noise estimate, threshold, peak
sir_fs_fly          per-carrier flywheel context, its snapshot and update
sir_fs_cursor       frame cursor, settle wait, legal frame ends, miss counting
sir_fs_lock         free detection, settle timeout and loss of lock
sir_fs_annotate     symbol annotation, job requests, events and barrier set
sir_fs_est          job engine: store banks, two lanes, checked commits, load values
sir_fs_lane         one lane, the jobs of the eight carriers of one store bank
sir_fs_jobs         job slots, deadlines, grants, store read address, update sums
sir_fs_slot         one carrier's requests, pass program and job state
sir_fs_derot        ramp derotation of the read symbol, CORDIC input
sir_fs_lag          per-slot block means, lag products, slicer
sir_fs_mac          complex multiply and per-slot accumulators
sir_fs_norm         scaling of the two vectors of a pass for the CORDIC
sir_fs_seq          pass ends, update operands, ramp start and commit stages
sir_fs_retune       retune and noise scaling, parked search retunes
sir_fs_hdr          header wait timers, results, release and event arbitration
sir_cordic          pipelined CORDIC (16 iterations, rotation and vectoring)
==================  ================================================================

The inputs are rated for at most one symbol every two clocks and at most one
symbol of a carrier every 8 clocks. Every per-carrier recursion of the symbol
path closes within that spacing. The unit keeps the last 128 equalizer outputs
of every carrier (I, Q and the ``sat`` tag bit) in a symbol store of two
banks of 1024 x 33 bits behind ``sir_ram_1r1w``, even carriers in bank 0 and
odd carriers in bank 1. The store is deeper than one SOF and
header (68 symbols) so that the header noise can still be measured after the
first data symbols of the frame have arrived.

2 Ports
=======

The ports are those of the instance in ``rtl/sir_demod.v``. Their widths come
from ``sir_defs.vh``. The following table lists them by group.

====================  =========  ==============================================
Port group            Direction  Use
====================  =========  ==============================================
clk, rst_n            in         clock and asynchronous active-low reset
rf_cfg                in         THRESH, MISS, HDRTO, SETTLE, SCALE per carrier
rf_gen, rf_restart_*  in         generation check and per-carrier clear
rf_steer_en           in         retunes are sent only while high
acq_state             in         selects the header mode and search behaviour
mix_clr_*             in         steering clears taken by the mixer bank
eq_*                  in         equalizer output symbols
cr_freq               in         tracked frequency used in frame lock and track
fs_*                  out        annotated symbols to carrier recovery
hd_in_*               out        36 registered header bits to the decoder
hd_out_*              in         header result, in order, fixed latency
fs_bar_*, fs_rel_*    out        barrier set and release to the symbol issue
acq_pass_*            in         barrier passed by the symbol issue
fs_evt_*              out        events to the acquisition controller
fs_evt_seq            out        seq of the symbol that raised the event
fs_ret_*              out        frequency retune to the mixer bank
fs_nv_*               out        header noise variance to the demapper
fs_skip_*             out        one pulse per skipped data-aided update
====================  =========  ==============================================

3 Start-of-Frame Word
=====================

The SOF is ``SIR_SOF_WORD`` = 0x65D02A49, sent as 32 π/2-BPSK symbols with
bit 31 first. Symbol n of a part with bit b is (1 - 2b) e^(jπ/4) j^(n mod 2),
as in the interface specification. The differential product of consecutive
SOF symbols is (1 - 2b_n)(1 - 2b_(n-1)) times j for odd n and times -j for
even n, so the correlator uses the 31-element sequence
p_n = (-1)^(n+1) (1 - 2b_n)(1 - 2b_(n-1)), n = 1 to 31. The alternating sign
changes no magnitude of its aperiodic autocorrelation, which has a peak of 31
and sidelobes of at most 3 at every nonzero shift.

4 Correlator
============

For each symbol the correlator forms d_n = y_n conj(y_(n-1)) from the
previous output of the same carrier. Each rail of d_n is multiplied by the
carrier's product gain 2^g, rounded to a step of 1/4 of the unit product
(Q3.12 squared, 2^24) and saturated to ±7. The last
30 quantized products of every carrier are kept in a 16 x 240-bit RAM, the
previous symbol in a 16 x 32-bit RAM. The correlation C is the sum of the
newest 31 products weighted by p, and the metric is M = ``|C|^2``.

The gain g runs from 0 to 12 and keeps the quantized products in use when
the equalizer output is far below unit amplitude, as it is in search for a
slow carrier (at 1 Msym/s and 4 dB the products lie near 0.1 step, and
without gain nearly all of them round to zero). The mean of
``|re| + |im|`` of the quantized products is averaged with a weight of 1/16
per symbol. When it falls below 1.75 steps g is raised by one, and when it
rises above 5.5 steps g is lowered by one, the mean being doubled or halved
with it. After a change g is held for 15 symbols. A unit-amplitude QPSK
carrier at 4 dB keeps g at 0. A restart sets g, the mean and the hold to
zero.

A change of g takes effect from the next product of the carrier. With that
product the 30 stored products are doubled (saturated to ±7) or halved
(rounded half away from zero), and the noise estimate and the energy
reference (below) are multiplied or divided by 4, so that no metric mixes
two gains and a change of g moves neither the metric against the estimate
nor the false-detection rate.

The window energy E of a symbol is the sum of re^2 + im^2 over the 31
quantized products of its correlation, in squared steps. For data or noise
at the input the mean metric equals the mean of E, and an ideal SOF gives a
metric of 31 E. The noise estimate N and the energy reference R of a carrier
are learned together, counting symbols from the last restart, as listed in
the following table.

==============  =================================  ==========================
Symbols         Noise estimate N                   Energy reference R
==============  =================================  ==========================
1 to 31         no metric (history not full)       no metric
32 to 63        block average of the first 32      block average of the first
                metrics                            32 energies
64 onward       N += (M - N) / 32 while M is       R += (E - R) / 32 while M
                below the threshold, and           is below the threshold,
                N += N / 128 + 2^-4 while it is    unchanged while it is
                above                              above
==============  =================================  ==========================

N is held in U17.4 and R in U12.4.

A symbol is above the threshold when M x R > (THRESH / 16) x N x E, with
THRESH the U4.4 field ``SIR_CFG_THRESH``. The threshold is thus the learned
ratio N / R of metric to energy, applied to the energy of the current window.
Thresholds are evaluated from the 128th symbol after a restart. A detection
is the local peak: the symbol whose metric was above the threshold and is not
exceeded by the metric of the next symbol of the carrier. That next symbol is
the first header symbol, and it leaves already annotated as header symbol 0.
THRESH values between 8 and 16 are practical, and the reset value is 12 (0xC0)
(acquisition controller specification, section 5.3).

The timing unit scales every carrier in steps of 6 dB, up for a weak
carrier and down for a strong one, and a step takes effect at one symbol
(timing recovery specification, section 7). A step can come in any state,
and a restart, a return to search or an entry to reacquire is followed by
a new warm-up and new step decisions. Every product after the step is 4
times larger or smaller and the metric 16 times, while N still holds the
old level and adapts only over some 100 symbols. E changes with the metric
as the step moves through the 31 products of the window, so the test above
is not moved by the step and needs no marker of it. A test against N alone
would see every metric 16 times too high for that time after a raise and
detect on noise, and would miss SOFs after a lower.

The estimate creeps up while the metric is above the threshold. An SOF holds
the metric above for a few symbols and raises N by a few percent. An estimate
formed while the input was still silent (for example a carrier that appears
after its restart) rests on few metrics, and the creep keeps it from holding
later symbols above the threshold.

A second comparison at half the threshold, M x R > (THRESH / 32) x N x E,
is used only for the SOF that confirms a header found in search (section 8).
At
Es/N0 = 4 dB a settled receiver gives an SOF a mean metric of about
31 (S / (S + N))^2 + 1 = 17 times the estimate, computed with S and N the
signal and noise power of a symbol. Because of the noise on that metric,
THRESH = 12 misses about one SOF in four, and the half threshold misses
about one in fifty. THRESH = 8 misses fewer SOFs and detects more often on
data and noise. The cost of these false detections, and why the test plan
keeps 12, are given in the acquisition specification, section 5.3.

The checker ``sir_fs_corr_sva`` asserts the gain range, gain changes of one
step, that a metric above the threshold is above half of it too, that E
stays within 31 x 98 and that no metric is above half the threshold without
a nonzero E and R. With the
plusarg ``+sir_probe`` it prints one line per carrier at the end::

  SIR_PROBE corr carrier=<k> armed=<n> above=<n> near=<n> peaks=<n>

with the armed symbols, those above the threshold and above half of it, and
the local peaks above the threshold.

5 Annotation
============

Each output symbol carries the fields listed in the following table.

==============  ===============================================================
Field           Value
==============  ===============================================================
fs_kind         SOF, HDR, DATA or PILOT while the frame position is known,
                NONE otherwise
fs_index        position in the SOF (0-31), header (0-35) or pilot block
                (0-31), for data the low 6 bits of the data index counted
                from 0 at the first data symbol
fs_mod          the frame's modulation on data symbols, 0 on all others
fs_tag[first]   first data symbol of a frame whose header decoded
fs_last         last data symbol of such a frame
fs_discard      data and pilots of a frame detected in the search or acquire
                state, and
                every symbol from the first data symbol of a lost header up to
                the next detection
fs_load_phase   phase at the first data symbol, only with ``first``
fs_load_freq    frequency, 2^-20 cycle per symbol, only with ``first``
fs_coast        header symbol 0 of a frame coasted after a missed SOF
                (section 8)
==============  ===============================================================

SOF symbols are annotated only when the flywheel expects them. After a free
detection the SOF has already left with kind NONE. The load phase θ is
referred to the SOF constellation, so that SOF symbol n is close to
(1 - 2b) e^(jπ/4) j^(n mod 2) e^(jθ). The frame's modulation and the data and
pilot structure are taken from the header result when the first data symbol
arrives. A frame whose header has no result at that point is treated as lost.

A symbol that a detection, a window decision or a settle timeout takes over
leaves with the kind that these give it, never as data. When this happens
to the first or last data symbol of a frame, ``fs_tag[first]`` and
``fs_last`` are cleared with the data kind, ``fs_mod`` is 0, no load values go out and
carrier recovery is not loaded. In search and acquire a free detection can
be confirmed at the first data symbol of a frame whose header decoded, when
the last 32 header symbols correlate with the SOF. This depends only on
the carrier's own stream. That symbol then leaves as header symbol 0 of the
new detection.

6 Frequency and Phase Estimation
================================

On a detection the carrier's EST job is queued. The engine removes the known
SOF modulation from the 32 stored symbols and runs three passes over them, each
derotating with the current estimate and correlating block means at a lag.

=========  ========  ===============  =========================================
Pass       Lag       Range            Result
=========  ========  ===============  =========================================
coarse     1         ±0.5 cycle       frequency from the lag-1 product
fine 1     4         ±0.125 cycle     correction from 8 blocks of 4
fine 2     16        ±0.031 cycle     correction from 2 blocks of 16, phase
                                      at the SOF centre
=========  ========  ===============  =========================================

The coarse range covers ±10% of the symbol rate with a wide margin for the
estimator's own error. At Es/N0 = 4 dB the expected rms error of the coarse
stage is about 0.02 cycle per symbol, well inside the range of the next stage.

The HDR job slices the header. In frame lock, track and hold
the header is derotated with the SOF phase and with ``cr_freq`` of the
carrier, latched at detection, and that frequency is also the load frequency.
In frame lock this holds only once carrier recovery has been loaded, which
happens at the first data symbol of a delivered frame (``first`` without
``fs_discard``). Until then the header is refined as in search, because the
first frame after a search detection is discarded and ``cr_freq`` has never
been set. The loaded flag is cleared by a restart, by a detection while the
flywheel is off and by the loss of the frame position.
In search, acquire and reacquire the header is refined before it is sliced
for the decoder. A fourth pass runs over symbols 4 to 67 with the SOF
estimate and correlates two blocks of 32 symbols (symbols 4 to 35 and 36 to
67, lag 32, range ±0.016 cycle). The SOF symbols enter the blocks with their
known values removed. Each header symbol is sliced in the same pass and
enters its block turned by its own decision, so the first slicing costs no
pass of its own. The refined frequency and the phase at the frame centre
then slice the header a second time. The accuracy at the first data symbol,
measured by the ``estimator`` test of ``make unit-frame_sync`` (16 frames per
offset at 4 dB), is listed in the following table.

===========  ========================  ===================================
Es/N0        Frequency error           Phase error at the first data symbol
===========  ========================  ===================================
ideal        below 1.2e-6 cycle/sym    below 6e-5 cycle
4 dB         rms 4.6e-4 to 7.6e-4,     rms 0.017 to 0.025 cycle
             max 1.7e-3 cycle/sym
===========  ========================  ===================================

These values hold at offsets of 0, ±5% and ±10% of the symbol rate. The
Cramér-Rao bound for 68 symbols at 4 dB is 4.4e-4 cycle per symbol.

6.1 Job Engine
--------------

Every carrier has a job slot (``sir_fs_slot``) that queues its requests (EST
and HDR at detection, noise after a decoded header), keeps the values of its
detection and runs one job at a time. A slot starts a queued noise job
first, then EST, then HDR, and an HDR job waits while an EST of the same
carrier is queued. The HDR job therefore starts before the header is
complete, reads each header symbol once it is in the store, and hands its
results to the decoder only after the end of the header. A detection during
an EST or HDR job of its carrier ends that job without results. The job
issues no further reads, waits for its reads in flight and leaves its slot,
and the new detection's EST job follows. The slot holds the job's pass program,
symbol index, ramp phase, estimate (frequency, phase and reference symbol),
the 36 header decisions and the saturation flag. The estimate left by one
job seeds the next job of the carrier.

The end of a header reaches the slots with the symbol count of its SOF
symbol 0 (the count at the last header symbol less 67), and a slot takes it
only when that count equals the one of its own detection. A detection can
fall on the last header symbol of an earlier detection of the same carrier,
for example when the confirming SOF is found in the window (section 8)
during the header of a free detection in acquire. The earlier detection's
header end then reaches the slot in the same clock as the new detection and
is ignored, so the new HDR job waits for the end of its own header.

The engine has two lanes (``sir_fs_lane``), one per store bank, so lane 0
serves the even carriers and lane 1 the odd ones. Each lane takes one symbol
operation per clock from any of its eight slots: a store read, the
derotation in the CORDIC, the block means and lag products, and the slicer.
The read address leaves a register in the lane's job block, and the store
word is registered once more behind the bank select, so it reaches the lane
two clocks after the issue. The operation carries its slot through the
pipeline, and the block sums,
mean sums and product accumulators are kept per slot, so the passes of
different carriers interleave clock by clock and the latency from one pass
into the next is filled with other carriers' work.

A pass ends in shared steps, each granted to one slot of the lane at a time.
The two vectors of a frequency pass are scaled and turned to angles in the
lane's CORDIC, which takes two issue clocks, and the estimate update then
applies the step. The ramp start of the next pass is one multiply. The
commit sends a job's results (header to the decoder, noise, HDR_FAIL, skip,
parked retune and load values), one job per clock, with the lanes taking
alternate clocks. Each lane presents its commit stages as registers, and the
engine checks their generation and restart, merges the lanes and registers
the results.

Grants go by deadline. A header wait is bounded in the carrier's own
symbols, so at detection the engine turns the bound into a clock: the slot's
deadline is the detection clock plus 87 symbol periods (36 header symbols,
the equalizer look-ahead of 3 and the 48 symbols of the wait). The period
follows from the carrier's active settings as R (512 + SPSFRAC) / 128
clocks, one multiply per detection, so the deadline does not depend on the
other carriers. A pass is due at the deadline less the work that still
follows it on the carrier's own chain, taken from the following table, and
each grant goes to the requesting slot whose pass is due first, the lower
slot on a tie. The remaining work is that of a fast carrier, for which the
order matters. A noise job is ordered like any other pass. The release waits
for it (section 7), so the demapper still receives the header noise ahead of
the first data symbol.

=========================  ==========================
Pass                       Clocks before the deadline
=========================  ==========================
EST pass s (0 to 2)        527 - 86 s
refined header pass        269
header slicing             151
noise                      66
=========================  ==========================

The order of every pair of slots is registered one clock after their due
times, so a grant is a single AND-OR level over eight requests. Deadlines
are compared modulo 2^20 clocks, which exceeds twice the longest horizon
(65,962 clocks at R = 128 and SPSFRAC = 255).

The latency of each step is listed in the following table. A job alone in its
lane runs in these times. With other jobs in the lane, only the symbol
operations and the two vectoring clocks of each frequency pass take issue
clocks, and the latencies overlap with other slots' passes.

=============================================  ============
Step                                           Clocks
=============================================  ============
request to the first store read                8
one pass                                       1 per symbol
last read of a frequency pass to the next      54
last read of a job to its header or ``fs_nv``  28 to 29
header to ``hd_in`` (port register)            1
EST alone (96 reads)                           263
refined HDR alone (100 reads)                  190
HDR in frame lock and noise (36 reads each)    72 to 73
=============================================  ============

The issue clocks of one job are 102 for EST, 102 for a refined HDR (64 reads
of the refined header pass, its two vectoring clocks and 36 reads of the
slicing) and 36 for an HDR in lock and for noise.

6.2 Worst Case
--------------

A held header wait ends at its release, and expires only after 56 of the
carrier's symbol periods (acquisition controller specification, section
3.3). The engine's bound is ``SIR_SQ_HOLD_MAX`` (48) of the carrier's own
symbol periods after the first data symbol, 408 clocks at 50 Msym/s and
20,400 clocks at 1 Msym/s, which leaves the pipeline to the issue within
the expiry. The wait includes the header
decoder and the noise job, which the release waits for (section 7).

The plan check refuses plans whose symbol rates sum past 128 Msym/s
(interface specification, section 5.5), so an accepted plan holds at most
two carriers at 50 Msym/s. The worst accepted plan for the engine puts both
on one lane, lets every header end in the same clock and keeps every carrier
in acquire, where the header is refined. The other fourteen carriers share
the remaining 28 Msym/s, at most 2 Msym/s each when all run at the same rate
(R = 50 and SPSFRAC = 32, which puts the plan exactly at 128 Msym/s and
272 MS/s). Their passes are due thousands of clocks after those of the fast
pair, so they take only issue clocks that the pair leaves free, apart from
single steps that are not preempted (a commit, a ramp start, the two
vectoring clocks of a pass end).

The analysis below takes the pair at the issue limit of 8 clocks per symbol
(53 Msym/s), which any carrier of a plan can reach while its queue drains,
so the bound is 384 clocks. The header lasts 288 clocks after the detection.
The two EST jobs (102 issue clocks each) interleave, each filling the pass
ends of the other, and both end about 274 clocks after the detection, before
the header ends. The work that the lane owes the pair after the header end
is listed in the following table, with the delays of the second carrier's
own chain that the first carrier's work cannot fill.

========================================================  ======
Item                                                      Clocks
========================================================  ======
refined header passes, 2 x (64 reads + 2 vectoring)       132
header slicing, 2 x 36 reads                              72
noise jobs, 2 x 36 reads                                  72
second pass end (54) less the first slicing (36)          18
slicing to noise request (28 + 1 + 8 + 8) less 36         9
last noise read to the release (28 + 17)                  45
total                                                     348
========================================================  ======

As long as both EST jobs end before the header, the sum bounds the wait of
the second carrier: 348 clocks, 43.5 periods of 8 clocks and 40.9 periods
at 50 Msym/s, against 48. Lanes are not chosen by
load, because the pair meets the bound on one lane.

The bound also holds when every carrier detects as often as the
replacement rules of section 8 allow, at any threshold. Grants go by
deadline, and each detection moves its carrier's deadline to its own clock.
A detection also ends the EST or HDR job of its carrier (section 6.1). Of
the work that is due before the deadline of a header, each other carrier
therefore owes the lane at most the jobs of its latest detection ahead of
that header (EST, refined HDR and noise, 240 issue clocks) and one noise job
of an earlier decoded header, whatever number of detections it has made.
Later detections of another carrier are due after that header. This is the
load of the aligned case above, where the other fast carrier's jobs are due
first, with one noise job more (36 clocks) for a carrier whose header decoded
just before, so the sum above grows to at most 384 clocks, 48.0 periods of 8
clocks, which meets the bound of 48 with no margin. At 50 Msym/s it is 45.2
periods. A carrier with many
detections therefore delays only its own jobs beyond that share. The ``deadline`` test measures the worst accepted plan with fifteen
carriers searching noise at ``THRESH`` = 1/16, carrier 0 among them on lane 0,
beside carrier 2 with aligned frames (following table).

Aligned frames of several plans were measured with the ``deadline`` test of
``make unit-frame_sync`` (section 13), which holds the first data symbol at
the barrier and times the wait to the release. The stub decoder takes 10
clocks, and each carrier's ratio and SPSFRAC are set to match its period.
The results are listed in the following table. Carriers of equal rate are
split over both lanes, except in the plans that put both fast carriers (0
and 2) on lane 0. The first frames start in the same clock, except in the
worst accepted plan, whose first headers end in the same clock. Carriers at
periods up to 60 clocks send a second frame, which starts after their own
first header wait.

==============================================  ==========  =====================  =========
Plan (state)                                    Period      Longest wait           Margin
==============================================  ==========  =====================  =========
2 at 53 Msym/s, 14 at 1.6 (acquire)             8 clocks    239 clocks, 29.9       38%
2 at 53 Msym/s on lane 0, 14 at 1.6 (acquire)   8 clocks    307 clocks, 38.4       20%
worst accepted plan, above (acquire)            8 clocks    261 clocks, 32.6       32%
1 at 53 Msym/s, 15 at 5 (acquire)               8 clocks    229 clocks, 28.6       40%
4 at 32 Msym/s (acquire)                        13 clocks   228 clocks, 17.5       63%
16 at 8 Msym/s (acquire)                        53 clocks   586 clocks, 11.1       77%
16 at 8 Msym/s (track)                          53 clocks   290 clocks, 5.5        89%
worst accepted plan, 15 searching noise         8 clocks    259 clocks, 32.4       33%
==============================================  ==========  =====================  =========

The longest wait is that of carrier 2 in the second plan, whose first frame
is detected 4 clocks after that of carrier 0, so that carrier 0's passes are
due first throughout. In the worst accepted plan the shared symbol issue of
the testbench lets the pair's detections drift 62 clocks apart, and the
second carrier waits less. In the last plan carrier 0 made 315 detections,
and the wait is that of carrier 2, the only carrier with frames. The
top-level test ``top_multi_fast_same_lane`` runs two fast carriers on one
lane in the block (test plan, section 2.1).

7 Header, Barrier and Header Wait
=================================

The 36 header decisions go out on ``hd_in`` with bit i equal to c_i, so
header symbol n sets bit 35 - n. The ``hd_in`` outputs are registered, so a
header reaches the decoder one clock after the engine sends it, and its
result returns 9 clocks after it was sent. The header wait counts the header
as sent from the engine's clock, and the HDRTO timer starts at ``hd_in``. A
header of a carrier restarted in between still leaves with its old
generation, and its result is dropped. The barrier is sent at detection with
``fs_bar_seq`` = ``seq`` of the first data symbol + ``SIR_EQ_LOOKAHEAD``.
In search, acquire and reacquire a later detection can replace an open barrier of its
carrier, and any release still queued for the earlier header is then
dropped, so only the later header's result releases the carrier.

The result on ``hd_out`` is accepted only for a carrier with a header in
flight and only with the current generation. Any other result is dropped. A
result with ``ok`` and a modulation other than 3 is a success and raises
HDR_OK, except for a coasted frame, whose result must also meet the rule of
section 8. A failed result, a header that could not
be sliced (section 11), and HDRTO clocks after ``hd_in`` without a result
all raise HDR_FAIL. So does a
header that still has no result when its first data symbol reaches the
flywheel, which treats that frame as lost (section 5), and a later result
for it is dropped. A barrier that the acquisition controller passes comes
back on ``acq_pass`` five clocks after ``fs_bar``, while the header's own
symbols are still to come. Any decoder result for that header is then
dropped, so it fails at its first data symbol, or before it by the HDRTO
timeout or as a header that could not be sliced. A header wait that the
controller did not hold, or that expired there, therefore reaches both
units as a failed header, whenever the carrier's samples arrive. ``fs_bar_free`` is set
with a barrier whose detection is free, that is neither a window hit nor a
coasted frame. The annotation step registers it in every clock from the free
flag that the carrier's flywheel context holds after that clock's update. A failure
releases the barrier at once. A success releases it once the header noise of
the frame has been sent or dropped (section 10), because the demapper applies
that value only if it arrives before the first data symbol. Releases and
events are queued per carrier and sent round robin, one of each per clock, so
each leaves within 17 clocks of its cause. The barrier leaves in the same
clock as the ``fs`` output of the symbol that completed the detection.

Every event carries ``fs_evt_seq``, the ``seq`` of the symbol whose
processing raised it. For a flywheel event (SOF, SOF_MISS, LOCK_LOST,
SETTLE_TO) this is the symbol of the flywheel step that raised it. For a
header result it is the first data symbol of that frame (``fs_bar_seq`` -
``SIR_EQ_LOOKAHEAD``), also when the result comes from the HDRTO timeout.
Events of one carrier that are still queued merge into one multi-hot
``fs_evt``, which carries the later of their seqs, compared modulo 4096
over half the range.

8 Flywheel
==========

A decoded header gives the frame length 32 + 36 + (L + 1) x 1024 symbols,
plus L x 32 with pilots. When the first data symbol of such a frame arrives,
the flywheel sets its expectation: the last symbol E of the next SOF. It
annotates the next 32 symbols up to E as the SOF and tests the correlator
metric in a window of three symbols, E - 1, E and E + 1, because the
carrier's symbol count can drift by a symbol against the frame over a long
frame. The first symbol of the window whose metric passes the test is taken
as the last SOF symbol, and the header is taken to start at the symbol
after it. The test is the threshold, and the half threshold (section 4) for
a confirming SOF. A hit raises SOF and clears the miss count.

The decision on a miss is made at E + 1. A miss raises SOF_MISS and the
frame is coasted from E: the barrier is set, the estimate is made and the
header is decoded as for a hit at E, and ``fs_coast`` on header symbol 0
tells carrier recovery not to load the estimate (carrier recovery
specification, section 4). When the miss count would exceed MISS,
the event is SOF_MISS and LOCK_LOST together, no frame is processed, and the
carrier searches anywhere. An early hit at E - 1 is taken even when E would
also pass, and a symbol outside the window never counts as the expected SOF.

A coasted header is sliced where no SOF was found. The carrier may be gone
there, or the window may lie in the data of a longer lost frame, and a word
sliced from noise or data decodes by chance (p_h = 0.0223, acquisition
controller specification, section 5.3). The result of a coasted header is
therefore a success only when it names the last decoded length and pilot
flag, the grid on which the frame was coasted, and was decoded with at most
one correction. The rule holds for every coasted frame, whether the miss
followed a decoded or a lost header. Any other result fails with HDR_FAIL,
so no frame is delivered and no length is taken from it, and the frame is
lost like one whose header failed. The window of the last decoded length
and the legal ends of the lost frame then follow (below), so a carrier that
is absent over one SOF is found again at its return. Of the 7,807 words
that decode to one codeword, 37 lie within one bit of it, so a word sliced
from noise or data passes with probability p_h x 37 / 7807 / 64 = 1.7e-6
(computed), and at most MISS coasted headers are tried between two
detections. A true header behind a faded SOF passes when its frame has the
last decoded length and pilot flag. At Es/N0 = 4 dB it has two or more bit
errors in 7.4% of frames (computed). Such a header, and one whose frame
changed its length or pilot flag behind the faded SOF, is lost like a
failed header, and the next frame is found in the window or at a legal end.

A header that decodes while ``acq_state`` reads search or acquire is a
header found in search, and its expected SOF confirms it (acquisition
controller specification, section 5.2). It is tested at the half threshold
and never coasted. A miss gives SOF_MISS and LOCK_LOST together, whatever
MISS is set to. While ``acq_state`` reads acquire, the correlator keeps
searching and free detections are accepted anywhere, except at a symbol of
the window that gives a hit. Their SOF is not reported, because in acquire
SOF means the confirming SOF. A free detection whose header decodes sets
the expectation anew, and the pending header is held or dropped as
described below. This holds also
when its first data symbol is E + 1 of the pending header's window, where
the new expectation is kept and no miss is decided for the old window. One
whose header fails leaves the expectation as it was. While ``acq_state`` reads search, a
hit in the window is an ordinary detection at the threshold, a miss ends the
frame without an event, and a free detection is accepted anywhere and clears
the expectation.

In search, acquire and reacquire a free detection is also accepted on a
header symbol of an earlier detection whose result is still awaited, when
one of the conditions in the following table holds. It ends the earlier
header's job without a result, so only the later header is decoded and only
its result is raised. Its barrier replaces the earlier one (section 7).

=====================  ==================================================
Earlier detection      The later peak replaces it
=====================  ==================================================
free detection         when its normalized metric is larger, at any
                       spacing, or in search and acquire when its SOF does
                       not overlap the earlier SOF (at least 32 symbols
                       after the earlier detection) and its normalized
                       metric is less than one octave below the earlier one
window hit             when its normalized metric is larger and the
                       detection comes at most three symbols after the
                       hit, so the peak lies at E + 1 at the latest for a
                       hit at E - 1
=====================  ==================================================

The normalized metric is the quantity that the threshold tests,
M x R / (N x E), so a replacement is decided as the detection is, also across
a level step (section 4). It is formed in the correlator as the sum of
base-2 logarithms of M, R, N and E, each taken by Mitchell's approximation
(the position of the leading one and the next four bits), so it is held in
steps of 1/16 of an octave and its error is below 0.09 of an octave. Each
carrier keeps the value of its latest detection, a peak or a window hit. The
peak of an SOF exceeds every sidelobe that its own header gives, so a true
SOF is not replaced by its header, and a false peak a few symbols ahead of
a true SOF is replaced by it. A peak more than one octave (16 steps) below
the earlier detection does not replace it. At a threshold near zero nearly
every true header holds a noise peak on its last four symbols, which would
otherwise replace the true detection before its header is sliced. A hit replaced in the window in acquire passes
its confirmation to the replacing detection, which then keeps the retune of
section 9, so an early hit on noise at E - 1 no longer costs the confirming
header. In frame lock, track and hold no detection is accepted while a
header is in flight.

The replacing detection ends the EST or HDR job of the earlier one (section
6.1), so a run of replacements never owes the lane more than the jobs of
the latest detection.
The false-frame rate of the acquisition controller specification, section
5.3, is not raised by the rule, because a replacing detection is itself a
detection counted in r, and its header must still decode and be confirmed.

After a lost header (failed, timed out or skipped, section 11) in frame
lock, track, hold or reacquire the length of the lost frame is not known,
and the flywheel stays locked without it. Its successor is taken wherever a
frame of any legal length ends, with the tolerance of the window. A
detection is accepted when its peak (the last SOF symbol) lies one symbol
before, on or one symbol after the last symbol of a frame of 1092 + 1024 L
or 1092 + 1056 L symbols (L from 0 to 31, without and with pilots) that
starts at the lost frame's first SOF symbol. These legal ends are counted
from the first lost frame of a run, across the frames coasted after it,
until the longest frame (33,828 symbols) has passed, and no other free
detection is accepted.

Misses are still counted and coasted at the rhythm of the last decoded
length. The flywheel tests a window where a frame of that length would end,
and treats it as one set by a decoded header, so a hit is an SOF and a miss
raises SOF_MISS and coasts a frame from E, whose header is decoded. A run of
faded SOFs in a stream of the last decoded length is therefore coasted up to
MISS and found again at its next SOF. Two rules keep such a window from
costing the lost frame's successor. A miss whose coasted header would still
be in flight at a legal end (to the coasted frame's first data symbol)
raises SOF_MISS and is counted, but no frame is coasted, because no
detection is accepted while a header is in flight. This is the case of a
frame of L 1 with pilots after one of L 1 without, whose legal end lies 32
symbols after the window. A miss that would exceed MISS is not counted while
a legal end can still come, so no frame is coasted and the windows go on
without events, and lock is kept whatever the length of the lost frame was.
A lost frame that is longer than the last decoded one therefore costs at
most MISS coasted frames inside its data, and its successor is still found.
The first window miss after the last legal end raises SOF_MISS and LOCK_LOST
together, and the carrier then searches anywhere. After a lost header the
SOF symbols before a window leave with kind NONE, and a window hit annotates
only its own symbol, as SOF symbol 31.

A header lost while ``acq_state`` still read acquire sets no expectation. If
the carrier then reads a lock state, the legal ends are accepted alone, a
miss is counted once the longest frame has passed with no detection, and
from then on a detection is accepted anywhere and a further miss is counted
every 33,830 symbols. A carrier that was not yet locked searches anywhere
after a lost header, and so does every carrier while ``acq_state`` reads
search. A detection in search starts afresh, with the flywheel off and
carrier recovery not loaded. Free detections are ignored while the flywheel
knows the frame length, except in acquire.

A carrier in acquire keeps two pending expectations, the latest and the
held one. A header that decodes in acquire becomes the latest. The
expectation that it replaces becomes the held one when its detection's
normalized metric is larger than that of the held expectation, or when none
is held, and is dropped otherwise. A replaced expectation whose window has
reached E + 1 at that symbol is dropped as before. Each expectation counts
down to its own E and is tested in its own window in the same way. The
first window that gives a hit confirms its header, and both expectations
are dropped with it. A window that passes with no hit drops its
expectation, and SOF_MISS and LOCK_LOST are raised only when no other
expectation is left. A hit in one window is not taken while the other
expectation is pending and its detection's normalized metric exceeds that
of the hit by more than one octave. At a threshold near zero every window
passes on noise, and the window of a false latest expectation that comes
first would otherwise confirm it and drop the true held one. The held
expectation is dropped by a restart, a settle
timeout, a free detection outside acquire and every symbol that reads
another state than acquire. The state of both expectations is kept per
carrier in the flywheel context (``sir_fs_fly``), as listed in the
following table.

================  ======  ==========================================
Register          Bits    Content
================  ======  ==========================================
exp_left_r        16      symbols to E of the latest expectation
exp_score_r       11      normalized metric of its detection
held_act_r        1       a held expectation is pending
held_left_r       16      symbols to E of the held expectation
held_score_r      11      normalized metric of its detection
================  ======  ==========================================

The held expectation is the strongest of the headers replaced since the
carrier entered acquire, so a run of false detections whose headers decode
no longer replaces a true pending header (``false_headers`` test, section
13). At a threshold near zero about one false header in 45 decodes, so a
frame of 32 blocks meets some two dozen of them, and the true header, whose
SOF has by far the largest normalized metric, stays held until its
confirming SOF. A noise hit in the window of a false latest expectation is
more than an octave below the held detection and is not taken
(``false_window`` test). ``top_r28_long_frames_low_thresh`` still fails at
``THRESH`` = 0, as listed in ``dv/tests/known_issues.txt``.

A second expectation adds a second confirmation window for a false pending
header, so it roughly doubles the chance that one is confirmed by a false
SOF. The effect on the false-frame rate is given in the acquisition
controller specification, section 5.3.

The window adds two symbols in which noise can pass the test, so it
triples the chance that a false pending header is confirmed (acquisition
controller specification, section 5.3), and it adds the same chance of an
early hit one symbol before a true SOF, after which that frame's header is
sliced one symbol off and fails.

9 Search Retune and Settle
==========================

No retune is made for a header found in search. The retune is made for the
frame whose SOF confirms it. The detection of a confirming SOF is marked,
and its HDR job ends by computing a retune delta. The delta is the
estimated frequency f (2^-20 cycle per symbol, signed) times SCALE (U10.14),
shifted right by 14, as a 32-bit two's complement value. A positive
frequency gives a positive delta. The estimate is measured on the confirming
frame, whose samples were mixed with the carrier's steering of the search
state, because no retune was made while the header was pending. The delta
is held per carrier until the header result of that frame returns, and it
is sent on ``fs_ret`` only when the result is a success as defined in
section 7 (``hd_out_ok`` with a legal modulation, for the carrier and
generation of the detection). ``fs_ret_valid`` is asserted two clocks after
that ``hd_out`` result if ``rf_steer_en`` is high in the clock after the
result. The header goes to the decoder only once it has been sliced, so the
retune always leaves after the last header symbol of the confirming frame
has left on ``fs``.

A failed header, a result with the reserved modulation, a header that could
not be sliced and a header-wait timeout send no retune. A result that
arrives after the timeout is dropped as in section 7. A held delta is
discarded by a new detection or a restart of the carrier, so at most one
retune is sent per confirmation. Whatever the outcome, the header of the
frame raises its event as in section 7. The data of a frame detected while
``acq_state`` reads search or acquire, the confirming frame included, is
discarded, so the first frame delivered after a search is the one after the
confirming frame.

After a retune, free detections and flywheel hits are ignored until the
symbol with the ``retune`` tag bit has passed and 64 further symbols have
arrived. If SETTLE symbols arrive after the retune before that point,
SETTLE_TO is raised and the carrier searches anywhere. A steering clear
that the mixer bank has taken (``mix_clr``, front-end specification,
section 1.4) moves the NCO like a retune and starts the same wait. Without
the wait, a detection whose SOF was mixed before the clear would send a
delta measured against the old offset, and the carrier would be retuned away
from its signal. Without a retune or a clear there is no settle wait, and a
clear that the mixer bank drops (steering off, a stale generation or a
restart of the carrier in the same clock) starts none.

The ``retune`` tag bit serves only this wait. The filter engine does not
act on it. The choice between the search filter and the matched filter
follows the mode events of the acquisition controller (acquisition
controller specification, section 5.4), so after a confirmation the matched
filter takes over at the burst named by the mode event of the confirming
header's ``HDR_OK``, not at the retune.

10 Header Noise
===============

After a successful decode the noise job derotates the 36 stored header
symbols with the final estimate, removes the corrected codeword from
``hd_out_code`` and sends the mean squared error on ``fs_nv`` in the format of
the noise variance (65536 is the squared unit symbol). The job is dropped
without a result when more than 140 symbols have arrived since the frame's
SOF, because the store would no longer hold the header. The release of the
header's barrier waits for this job (section 7).

11 Saturation
=============

Every data-aided update is skipped when any symbol it uses has the ``sat``
tag bit, and each skip gives one ``fs_skip_valid`` pulse. A saturated SOF
symbol skips the estimate, no header is sent, and the frame ends as a failed
header. A saturated header symbol ends the frame in the same way in every
state, because decisions taken under a clipping burst can decode to a word
that was never sent. The header is not sent to the decoder, the refinement
and the header noise are skipped with it, one skip is counted and HDR_FAIL
is raised. A frame on a grid that the flywheel knows then keeps the grid by
the lost-header rule (section 8). One detected without a grid (in search,
in acquire or in reacquire after a loss of lock) fails as one with a
saturated SOF does.

12 Restart and Generations
==========================

``rf_restart_valid`` clears every per-carrier state of the unit in one clock,
including queued jobs, events, releases, the flywheel's expectation and a
held retune, and a job in
progress for that carrier completes without results. Input symbols and ``hd_out`` results whose
generation differs from ``rf_gen`` are dropped. After a restart the correlator
needs 128 symbols before its first detection.

13 Verification
===============

The unit testbench (``make unit-frame_sync``) generates π/2-BPSK SOF, header
and pilot symbols and QPSK data from a seeded generator, applies frequency,
phase and Gaussian noise, honours the barrier and answers ``hd_in`` with a
stub decoder. The run stops with a failing status at the first failed check
or assertion. A watchdog fails the run when one case, counted from its
reset, lasts longer than 400,000 clocks (the longest case takes 309,206). A deadline plan listed in ``dv/tests/known_issues.txt``
(as ``unit-frame_sync deadline`` and the plan's name) reports a wait past
the bound without failing the run. The tests are listed in the following
table.

=============  ==================================================================
Test           Checks
=============  ==================================================================
lock           five frames of lengths 0 to 2 with and without pilots, every
               annotation, barrier, header bits, load values, header noise at
               13.5 dB within 20%
multi          16 interleaved carriers, three frames each, random spacing
search         retune delta and sign, scale, discard, flywheel after the retune,
               no retune with steering disabled, settle timeout
retune         no retune after a failed header (behind a stale ok result) or
               a timed-out header (with a late ok result), exactly one retune
               two clocks after a decoded header with the scaled delta, and a
               restart between slicing and the result, next to a carrier
               that retunes, also in the clock the header leaves the engine
               (old generation at ``hd_in``)
miss           coasting over a miss into a lost frame longer than the last
               decoded one, whose window ends 32 symbols before its legal end
               and coasts no frame, lock loss at MISS = 0, a lost header
               followed by no SOF, coasted up to MISS and lock lost at the
               first window miss after the last legal end
fail           failed header, header-wait timeout within HDRTO + 20 clocks,
               reserved modulation, a result of a stale generation,
               detection at a legal frame end and in the window of the last
               decoded length
sat            skips of the estimate, the refinement and the header noise,
               a saturated SOF and a saturated header lost in frame lock and
               in reacquire
sat_header     a burst from header symbol 24 into the data in frame lock,
               track and hold: no header sent, HDR_FAIL and one skip, the
               next SOF a hit in its window; the same in frame lock before
               carrier recovery is loaded; in search, acquire and reacquire
               the header lost in the same way and the next SOF found anywhere
lost_window    after a failed header the next SOF one symbol early or late,
               for a lost frame of the last decoded length (window hit) and
               a longer one (one coasted frame, then a detection at its legal
               end)
faded          the SOFs of three frames replaced by data and their headers
               failed: at MISS = 3 three frames coasted and the next SOF a
               hit, at MISS = 2 two coasted, the third miss not counted and
               the next SOF a hit, frames of L = 0 and of L = 1 with pilots
lost_legal     a failed header on a longer frame (L = 3 with pilots, 6, 31 and
               31 with pilots) at MISS = 0, 1 and 15, the next SOF one symbol
               early or late: frames coasted up to MISS, the further misses
               not counted, no LOCK_LOST, and the next SOF taken at the legal
               end, on the last legal detection symbol for the longest frame
lost_inside    a lost frame longer than the last decoded one: the successor
               32 symbols after the window of that length (L = 1 with pilots
               after L = 1, no frame coasted), and seven windows in a frame of
               L = 7 at MISS = 3 after a missed SOF (two coasted, no
               LOCK_LOST); the successor taken at the legal end
coast_word     a lost frame of L = 7 whose data at the first coasted header
               hold a weak SOF and a header word that decodes, naming L = 31
               with no correction or the last decoded length with three: no
               HDR_OK, no frame loaded and the successor taken at the legal
               end; a frame of the last decoded length with a weak SOF after
               a lost header: its coasted header taken and the frame loaded
coast_miss     a weak SOF after two decoded frames of L = 0, its window missed
               and its frame coasted, with a header word that decodes with
               two corrections, naming L = 20 in frame lock, track, hold and
               reacquire, or the last decoded length: HDR_FAIL, no frame
               loaded and the next SOF a hit in the window; the same word in
               a longer frame (L = 1 with pilots): one more coast in its data
               and the next SOF taken at its legal end; the frame's true
               header of the last decoded length taken and the frame loaded
restart        restart of one carrier under traffic, the other unaffected
estimator      error bounds at offsets of 0, ±5% and ±10%, ideal and 4 dB
stages         coarse and fine SOF estimates at 4 dB against a float model of
               the passes and against the true offset, section 13.1
order          releases and HDR_FAIL events of all 16 carriers due in one
               clock leave in round-robin order, each within 17 clocks
range          estimates at ±0.3 and ±0.42 cycle per symbol and at full scale
mac            the estimator's normalization keeps the sign of negative sums
deadline       header waits of frames aligned on every carrier of seven plans
               in acquire and track, the worst plan that the plan check accepts
               among them, each below 48 symbol periods, and the worst plan
               with fifteen carriers searching noise at ``THRESH`` = 1/16
               beside carrier 2's frames (section 6.2)
pending        a header found in search confirmed by the next SOF with one
               retune, for the confirming frame, whose data is discarded; a
               lone header naming the longest frame replaced by a true stream,
               retuned by the true stream's estimate; a pending window that
               passes (SOF_MISS and LOCK_LOST, no retune); event stamps
hdr_end        a free detection in acquire whose last header symbol is the
               pending header's expected SOF, where the confirming SOF is
               found: the confirming header decodes, with one retune and
               frame lock, and its HDR job ignores the earlier header end
late_edge      a replacing header whose first data symbol is E + 1 of the
               pending window: no SOF_MISS or LOCK_LOST, and the new
               expectation is confirmed by the next SOF with one retune
hdr_window     a free detection in search replaced by a stream whose SOF
               starts at its header symbol 1, 33 symbols after it: no
               HDR_FAIL, the stream's header decodes and the next SOF
               confirms it with one retune
decoy          a partial SOF whose peak is 24, 26 or 28 symbols ahead of a true
               SOF at ``THRESH`` = 12, alone and with the true stream 6 dB
               below the decoy: the true SOF replaces the decoy, no HDR_FAIL,
               one retune and frame lock
window         the next SOF one symbol early, on time, one late and two late,
               as a confirming SOF and in track with MISS = 0
level          no detection over eight 6 dB raises of noise and data at 4 dB,
               and an SOF found 40 symbols after a 6 dB lower (section 4)
first_peak     a header whose last 32 symbols carry the SOF word, in search and
               in acquire: the free detection on the first data symbol makes
               it header symbol 0, with no ``fs_tag[first]``, ``fs_last`` or
               ``fs_mod`` on any symbol other than data
false_headers  three false SOFs with decodable headers naming the longest
               frame inside the data of a true frame found in search, their
               normalized metric near 17 against 31: the true header is held,
               the next SOF confirms it with one retune for that frame, and
               the frame after it is delivered
header_tail    a true header whose symbols 0 to 31 correlate with the SOF
               word to 19 or 21 of 31 at ``THRESH`` = 10, a peak more than an
               octave below the true SOF and detected on header symbol 32:
               the true header is not replaced, and the next SOF confirms it
               with one retune
false_window   a false decodable header naming the shortest frame in the data
               of a true frame found in search, and a weak SOF (metric near 7)
               ending on its expected SOF at ``THRESH`` = 12: the hit is not
               taken, no SOF_MISS or LOCK_LOST, and the next SOF confirms the
               held true header with one retune
bar            two lone headers in acquire, the issue passing the first barrier
               once: the first header fails at its first data symbol, the
               second barrier holds the issue until the second header's
               result, and at least one second detection finds the first
               release queued (listed as a known issue, none does)
=============  ==================================================================

The ``search``, ``retune`` and ``pending`` tests drive ``acq_state`` from the
events with a reduced copy of the acquisition state machine. The
``estimator``, ``stages`` and ``range`` tests run in reacquire, which
refines the header like search and acquire and delivers every frame.

13.1 Estimate Bounds
--------------------

The ``stages`` test sends 24 frames at Es/N0 = 4 dB for each offset of 0,
±0.2%, ±5% and ±10% of the symbol rate. After the coarse pass and after the
last SOF pass the engine's estimate is compared with a floating-point model
of the same passes, computed by the testbench from the symbols it sent, and
the model's estimate is compared with the true offset. The bounds are listed
in the following table (cycles per symbol).

===========  ====================  =====================================
Estimate     Deviation from model  Error against the offset
===========  ====================  =====================================
coarse       3e-5                  rms 0.03, max 0.1
fine         1e-5                  rms 2.4e-3, max 8e-3
===========  ====================  =====================================

The error bounds are 1.5 times the expected rms and 5 times it for the
maximum. The coarse stage expects about 0.02 cycle per symbol (section 6),
and the last pass, the phase difference of two means of 16 symbols divided
by 16, expects 1.6e-3 cycle per symbol at 4 dB.

The checkers ``sir_frame_sync_sva``, ``sir_fs_retune_sva`` and
``sir_fs_hdr_sva`` cover the input rate, the fixed latency, annotation
invariants, barrier pairing, one header per barrier, the release or
replacement of every barrier within 2^17 clocks, the header wait states,
the frame length and pilot flag that a coasted header leaves as they were,
the one correction at most that it is taken with, and the retune rule (a
decoded header of the same carrier and generation, at most one retune per header, steering enabled,
and no held retune after a restart). The retune rule is bound to ``sir_fs_retune``, which holds the
parked retunes. ``sir_fs_slot_sva`` checks every job slot: a header or noise
request never finds the same request still queued, a header end that comes
with a detection is not taken for it, every request starts and
every job ends within 8192 clocks, grants and results reach a slot only in
the state that waits for them, each job is committed once, and no header
with a saturated symbol is sent to the decoder.
``sir_fs_est_sva`` checks every lane: one CORDIC source per clock, a store
read only for an issued symbol, no issue while vectoring inputs are on their
way, tails at least two clocks apart, and load values only after a header.
``sir_fs_fly_sva`` checks that an expectation is held only in acquire, that a
confirmation leaves no expectation of its carrier and that a restart drops
the held one, and its cover point ``c_held_confirm`` records a confirmation
in the held window.
The unit testbench also binds ``sir_fs_mac_norm_sva``, which checks that the
scaling of each pass keeps the sign of both vectors, and
``sir_fs_bar_free_sva``, which checks in every clock that ``fs_bar_free``
equals the free flag of the context of ``fs_bar_car``.
