============================
Equalizer (sir_equalizer)
============================

1 Design
========

The equalizer is an eight-tap complex FIR filter on the T/2 symbol pairs of
the issue bus. It emits one Q3.12 symbol per input pair and adapts its taps
per carrier, by CMA until carrier recovery reports decision-directed
operation and by decision-directed LMS afterwards. Leakage is applied on every
update, and updates stop while saturation is flagged. The taps are kept
centred on the centre tap w3 (section 4.5). They are moved one symbol back
towards it when the centre of their in-band energy leaves w3 by more than
1.125 taps, and the window of input samples moves with them by one symbol,
so every output keeps its symbol and the output sequence neither drops nor
repeats one. In decision-directed operation a leakage on the outer taps holds
a small drift short of that limit, so a shift in lock is made only for a
drift that the leakage cannot hold. The tap with the most energy is reported
for the loop status register ``EQ_MAIN``.

The unit is a seven-stage pipeline without stalls behind a port register.
Every input except ``rf_stat_car`` is registered at the port (of ``rf_cfg``
only the fields ``EQ_CMA``, ``EQ_LMS`` and ``EQ_LEAK``) and used from the next
clock, so the unit sees its pairs, records, barriers, restarts, generations
and settings one clock after its ports, all in the same order. In this
document a pair is accepted in the clock after it is on the port. Only the
reads of the context stores are addressed from the port itself (section 7).
The issue rules give the unit at most one pair every two clocks and one pair
of a carrier every eight clocks.
The filter and the tap update each use 16 real multipliers for four taps and
handle taps 0 to 3 in the first clock after an input and taps 4 to 7 in the
second.
The context of a carrier is read with the carrier of the pair on the port,
one clock before the pair is accepted, and written back within seven clocks
of the acceptance. Every per-carrier recursion therefore closes before the
next input of that carrier. The LMS error needs the phase that carrier
recovery used on an earlier output, and the taps are adapted with a fixed
delay of five symbols for that reason. The output of a carrier is therefore a function of its own inputs,
its own feedback records, its own barriers and its own settings only.

All arithmetic is integer. In this document ``>>`` is an arithmetic shift
right (floor division by a power of two), ``sat16`` limits a value to -32768
to 32767 and ``sat24`` to -2^23 to 2^23 - 1.

2 Ports
=======

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

======================  ======  ========================================================
Port                    Dir     Meaning
======================  ======  ========================================================
``rf_cfg``              in      settings, ``EQ_CMA``, ``EQ_LMS`` and ``EQ_LEAK`` used
``rf_gen``              in      current generation of every carrier
``rf_restart_valid``    in      restart pulse, carrier in ``rf_restart_car``
``acq_state``           in      not used (section 4.7)
``iss_valid``           in      one symbol pair
``iss_tag``             in      tag of the pair, ``seq`` set
``iss_mid_i/q``         in      midpoint sample, between symbols s-1 and s
``iss_on_i/q``          in      on-time sample of symbol s
``cr_fb_valid``         in      one feedback record
``cr_fb_tag``           in      tag of the symbol the record belongs to
``cr_fb_phase``         in      phase used by carrier recovery, U16 cycles
``cr_fb_dd``            in      the symbol was processed decision-directed
``cr_fb_mod``           in      modulation in which it was decided
``fs_bar_valid``        in      barrier set by the frame synchronizer (section 3.3)
``fs_bar_car/gen/seq``  in      its carrier, generation and barrier pair B
``rf_stat_car``         in      carrier of the main tap readout
``eq_stat_main``        out     main tap of that carrier, ``SIR_STAT_LAT`` clocks later
``eq_valid``            out     one output symbol
``eq_tag``              out     tag of the input pair of symbol s, with ``SIR_TAG_EQLAT``
                                set and ``SIR_TAG_EQRANGE`` as in section 4.6
``eq_i``, ``eq_q``      out     output symbol, Q3.12
``eq_range_valid``      out     one-clock pulse per shift past the window range
``eq_range_car``        out     carrier of that shift, for the ``EQ_RANGE`` counter
======================  ======  ========================================================

3 Filter
========

Each carrier has eight taps w0 to w7. A tap is a signed 24-bit complex value
with 2^20 as unity. The filter for symbol s uses the eight samples of the
input pairs s-1+o to s+2+o in time order, o being the carrier's window
offset (section 3.1):

::

  x0 = mid(s-1+o)  x1 = on(s-1+o)  x2 = mid(s+o)    x3 = on(s+o)
  x4 = mid(s+1+o)  x5 = on(s+1+o)  x6 = mid(s+2+o)  x7 = on(s+2+o)

  y(s) = sat16((sum over k of (w_k >> 6) * x_k + 2^13) >> 14)

The centre tap is w3, on the on-time sample of symbol s + o. The output y(s)
is computed when the pair with ``seq`` s + 3 (``SIR_EQ_LOOKAHEAD``) arrives
and leaves 6 clocks after that pair is accepted (7 clocks after it is on
the port), with the tag of pair s. The first three pairs after a restart
produce no output. A restart sets w3 to
one, every other tap to zero and the offset to zero. The first output of a
carrier then equals the on-time sample of its first pair.

3.1 Window Offset and Latency
-----------------------------

A tap shift (section 4.5) moves the taps by one symbol and the window by one
symbol the other way, so the filter response stays on the same input
samples. The per-carrier offset o counts these moves. A shift towards later
taps reads older samples (o falls), which the history of 12 pairs holds for
the window and for the regressor of the update. A shift towards earlier taps
reads newer samples (o rises). The offset range and the latency are listed
in the following table.

=====================================  =================================================
Quantity                               Value
=====================================  =================================================
window offset o                        -3 to +1 symbols, 0 after a restart
latency, input pair to output symbol   3 symbols (output s when pair s + 3 arrives),
                                       plus 7 clocks from the port, at every offset
latency in the tag                     ``SIR_TAG_EQLAT`` set on every output
look-ahead for the header barrier      ``SIR_EQ_LOOKAHEAD`` = 3 symbols
shifts within the range                3 towards older and 1 towards newer samples
                                       from a restart, any number back and forth
=====================================  =================================================

The window moves only once the carrier is framed, which it is from the
first pair of its first deferral window (section 3.3) until its next restart.
Before that its outputs have no frame alignment, so a shift moves the taps
alone, the output repeats or skips one symbol and the offset stays at 0,
with no range flag and no count. Shifts made by CMA in search would
otherwise spend the single symbol of range towards newer samples before
the carrier locks.

The offset +1 needs the pair s + 3, so the carrier waits one symbol slot for
it. That slot is taken once, at restart, and every carrier runs at the
longer latency from its first output on. A design that starts at a latency
of 2 and waits its slot at the first shift towards newer samples was
considered and not chosen. Its latency can only grow, because returning to 2
would need two outputs from one input pair while the filter is busy for the
two clocks of every pair. While the latency can change, the barrier would
also have to follow the latency of the detecting symbol. The price of the
fixed latency is one symbol of latency and one more symbol in the symbol
queue during a header wait.

3.2 Header Barrier
------------------

The frame synchronizer sets the barrier at the first data symbol plus
``SIR_EQ_LOOKAHEAD``, so issue stops before the pair with ``seq`` B = FD + 3,
FD being the first data symbol. The last header symbol FD - 1 needs the pair
FD + 2, which is issued, and FD needs FD + 3, which is held until the header
result or the header-wait timeout. Every output carries ``SIR_TAG_EQLAT``,
and the bound checker requires it, so the latency of the detecting symbol is
always the one the barrier was placed at. A shift changes neither the
latency nor the count of outputs, so the flywheel, the symbol store and the
header slicing of the frame synchronizer see every symbol exactly once and
in order, whatever shifts within the range are made inside a frame. A shift
past the range is described in section 4.6.

3.3 Shift Deferral
------------------

A shift is not made between the detection of a header and the release of
its barrier, so the header is equalized with one set of taps and the first
data symbol leaves with its header result. The equalizer takes the barrier
from ``fs_bar`` and keeps, per carrier, a window of pairs by ``seq``. The
write-back of a pair inside the window makes no shift and no shift past the
range. The decision stays pending, is formed again after every write-back
from the unshifted taps, and is made by the first update from pair B on if
the centre still calls for it. The barrier pair is issued only after the
release (or after the wait has expired), so a deferred shift takes
effect at the release and applies from output FD + 1. The window is listed
in the following table.

======================================  ==========================================
Quantity                                Value
======================================  ==========================================
first deferred pair                     B - 34
last deferred pair                      B - 1
pair that makes a deferred shift        first update from pair B on
window closed                           at pair B, and by a restart
======================================  ==========================================

The detection is completed by the first header symbol FD - 36, the output of
pair B - 36, and ``fs_bar`` follows that output by the 10 clocks of the frame
synchronizer and reaches the unit one clock later, through the port
register. The next pair of the carrier can reach its write-back 8 clocks
after that output, before the barrier, so the window starts one pair later,
at B - 34, which always follows the barrier. Deferring pair B - 35 only when
the barrier has already arrived would make the taps depend on the traffic of
other carriers (section 1). A shift made at the write-back of pair B - 36 or
B - 35 therefore stands, and header symbols 0 and 1 can be equalized with
the taps before it and symbols 2 to 35 with the taps after it. The bound
checker requires every barrier to arrive before pair B - 34 of its carrier
reaches stage 4, where the window is checked.

A barrier that replaces an open barrier of the carrier (Frame Synchronizer,
section 7) moves the end of the window to its own B - 1. When the open
window still holds the new pair B - 35, the window keeps its start, so that
pair is deferred whether it is checked before or after the new barrier.
Otherwise the window starts at the new B - 34.

4 Adaptation
============

4.1 Schedule
------------

Every input pair n = s + 3 that produces an output also does the following
two steps for its carrier:

* The error of the earlier output y(s-4) is formed and stored. It uses the
  feedback record of symbol s-4 (``SIR_FB_DELAY`` before s).
* The taps are updated with the error stored at the previous pair, which is
  the error of y(s-5), and with the samples that produced y(s-5), pairs
  s-6+o to s-3+o.

The taps used for y(s) include the updates made at all earlier pairs of the
carrier. The update loop thus has a delay of five symbols.

4.2 Error
---------

The error uses LMS when the record of symbol s-4 is present and has
``cr_fb_dd`` set. A record is present when it was received since the last
restart of the carrier and its ``seq`` equals s-4. In every other case,
including a missing record after a restart or a gap, the error uses CMA.

CMA drives the modulus towards the unit symbol ``SIR_SYM_ONE``:

::

  p = (yi^2 + yq^2) >> 12
  r = 4096 - p, or -32768 when p > 36864
  e = sat16((y * r + 2^11) >> 12)

LMS uses the decision in the record's modulation after removing the record's
phase. The phase is rounded to 10 bits (``(phase + 32) >> 6``) and looked up
in the Q1.14 sine table of carrier recovery, giving c and s:

::

  z   = sat16((y * (c - js) + 2^13) >> 14)
  k   = decision of z as a multiple of pi/4
  d   = (c + js) * exp(j*k*pi/4), Q1.14
  e   = sat16((d >> 2) - y)

The decision k follows the slicer of carrier recovery, with parity zero for
pi/2-BPSK, because the phase that carrier recovery reports for a pi/2-BPSK
symbol with odd index already contains the quarter turn. QPSK points lie at
odd multiples of pi/4 and 8PSK points at every multiple of pi/4. For odd k
the rotation multiplies ``c - s`` and ``c + s`` by 181/256 (floor).

4.3 Update
----------

The update of tap k is

::

  g_k  = e * conj(x_k)
  d_k  = clip((g_k + 2^(h-1)) >> h),  h = 4 + step
  w_k  = sat24(w_k - (w_k >> leak) + d_k)

where ``step`` is ``EQ_CMA`` for a CMA error and ``EQ_LMS`` for an LMS error,
``clip`` limits d_k to the range of a tap, and the leak term is zero when
``EQ_LEAK`` is 0. The step size is thus 2^-step in natural units. Leakage
applies at every update, with or without an error. For a CMA error ``leak``
is ``EQ_LEAK``. For an LMS error it is ``EQ_LEAK + a`` (section 4.3.1).

The LMS step sets the excess error of decision-directed operation, which
dominates the 8PSK implementation loss at large steps. The tests therefore
use ``EQ_LMS`` 9 (Carrier Recovery, section 11).

An input pair makes no update when it produces no output, or when the sat
tag is set on any pair from s-6+o to s+3. These are the pairs of the
regressor, the pairs between it and the current input, and the current
input. A carrier under saturation keeps its taps and its leakage stops.

4.3.1 Leakage and Input Level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The LMS update acts on the taps at a rate proportional to the power of the
input, while the leakage acts at its own fixed rate. Against a fixed leakage
the taps settle with a gain short of their unit by about
2^-leak / (2^-step P), P being the input power in natural units, so a
carrier 6 dB lower would settle with four times the deficit. For an LMS
error the leakage is therefore lowered by one step for every halving of the
input power below samples of about 4096, the output unit, which holds the
deficit between a half and the whole of its value at that level. Above it
the leakage is ``EQ_LEAK``, and the deficit is smaller. CMA acts only until
decision-directed operation and keeps ``EQ_LEAK``, because on noise in search
the leakage of CMA sets the statistics that the SOF detector sees
(``top_r21_noise_detection_rate`` needs at least 10 detections and counts 9
with the scaling applied to CMA updates too).

The level is a per-carrier average over both samples of the input pairs,
kept in the history word. Both samples are taken because the LMS step
follows the power of the whole regressor, which a timing offset moves
between the midpoint and the on-time sample. With |x| = max(|i|, |q|) +
(min(|i|, |q|) >> 1) for a sample x:

::

  m = (|mid| + |on|) >> 1
  A = A - (A >> 6) + m                      pair without sat
  A unchanged                               pair with sat

A is 0 after a restart and is updated by every accepted pair. The update of
the pair uses A as read, before the pair's own term. With E the position of
the leading one of A (E at least 3, L = 0 for A below 8) and h set when the
three bits below it are at least 011 (a mantissa of 1.375, near the square
root of two), L = 2E + h is about twice the base-2 logarithm of A, and

::

  a = min(7, max(0, 36 - L))

An average of 2^18 corresponds to samples of about 4096 in magnitude. The tap
update applies the leak with the shift ``EQ_LEAK + a`` (up to 22), so every
value of ``EQ_LEAK`` from 1 to 15 gives a leakage, and 0 gives none at any
level. The outer-tap leakage of section 4.5 is not scaled.

4.4 Feedback timing
-------------------

The record of output s-4 is read when the pair s+3 is accepted. Records must
therefore reach the port at least one clock before that pair. Because a
carrier's pairs are at least 8 clocks apart and its output s-4 leaves 7
clocks after pair s-1 is on the port, the path from ``eq_valid`` through the
frame synchronizer and carrier recovery to ``cr_fb_valid`` must take at most
24 clocks. It takes 16, the 10 clocks of the frame synchronizer and the 6
of carrier recovery. A later record is treated as absent, and which records are late would then depend on
the traffic of other carriers.

Records are kept in 8 slots per carrier, addressed by the low three bits of
``seq``, with a valid bit per slot. A record whose generation differs from
``rf_gen`` is dropped.

4.5 Centring
------------

The eight taps span four symbols, and the updates can move their energy
along them by any amount. When the timing loop ahead of the queue drifts, LMS and
CMA follow it, and the energy would reach the end of the taps after a drift
of about one symbol. The centre is therefore held near w3 by a tap shift of
one symbol with a window move (section 3.1), and in decision-directed
operation a leakage on the outer taps keeps a small drift from reaching the
shift. The timing loop is not told, because it sits ahead of the symbol
queue.

After every write-back the centre of the taps is measured on the taps
smoothed by [1 2 1]:

::

  v_k = w_(k-1) + 2 w_k + w_(k+1),    w_(-1) = w_8 = 0
  E_k = |v_k|^2
  c   = sum over k of (k - 3) E_k / sum over k of E_k

The smoothing has a zero at half the T/2 rate. The signal has no energy
near that frequency, so LMS does not control the part of the taps there, and
only the leakage removes it. After a search with the wide filter that part
can be as large as the in-band taps, and the plain energy would move the
centre without moving the response. E_k uses bits 23 to 10 of each tap part,
and then bits 15 to 5 of the magnitude of each part of v_k, with the one's
complement standing in for the magnitude. The division is not formed: c is
compared with 1.125 as 8 M against 9 S, M and S being the two sums, and
|c| with 1.0625 as 16 |M| against 17 S. The top tap bits are taken from a
register loaded with the written taps, and the decisions on c leave the
measurement from registers.

When c > 1.125, the next update of the carrier writes its new taps one
symbol earlier, w_k = w_(k+2) for k up to 5 and w6 = w7 = 0, and raises the
offset by one. When c < -1.125 they are written one symbol later,
w_k = w_(k-2) for k from 2 and w0 = w1 = 0, and the offset falls by one. A
shift by one T/2 tap would place the output between two symbols, so the
shift is always two taps. Each output keeps its symbol, because the taps
and the window have moved by the same symbol. Afterwards c is near -0.875
or 0.875, so a shift back needs a further drift of a quarter of a symbol in
the opposite direction.

A shift still costs the five updates after it (below) and leaves the taps a
quarter of a symbol from the other shift limit. An LMS update (an update
whose error is the LMS error of section 4.2) therefore also leaks the taps
two or more positions from w3 on the side of the centre (w5 to w7 for
c > 0, w0 and w1 for c < 0) when |c| is past 1.0625 taps. The leakage
follows the update of section 4.3:

::

  w_k = w_k - (w_k >> 11)

The leakage makes a tail away from w3 costly, so LMS settles with the
centre below the shift limit, at the price of some residual ISI while the
delay has really moved. A drift that the leakage can hold never shifts. In
the unit test a drift of 0.6 symbol, which would take the centre to about
1.2 taps, leaves it at 1.09 taps with no shift and no symbol error
(section 8). A larger drift overcomes the leakage and shifts, so a drift of
one symbol makes exactly one shift, with no symbol error either. The leakage starts near the
limit and has a single weak level because its residual ISI adds to the
decision error wherever it acts, and most of all just before a shift. CMA
updates make no outer leakage, and the shift rule is the same for CMA and
LMS updates.

An input pair that makes no update (section 4.3) makes no shift and no
outer leakage either, and the decision waits for the next update. The
outputs made before the shift have errors that belong to the old taps, so
the five updates after a shift are skipped, with their leakage. The decision
is formed from the taps written by the previous update of the carrier,
together with the leakage flag and its side, and is stored in per-carrier
flops 6 clocks after that write-back, before the next pair of the carrier
reaches its write-back. The shift thus happens at a fixed symbol of the carrier's own
stream, or at the first update after the deferral window of section 3.3.

4.6 Shift Past the Range
------------------------

A shift towards newer samples at offset +1, or towards older samples at
offset -3, moves the taps and leaves the window where it is. The output then
repeats one symbol (c > 1.125) or skips one (c < -1.125). Such a shift is
never silent:

* ``eq_range_valid`` pulses for one clock with the carrier on
  ``eq_range_car``, one clock after the write-back of the shift, for the
  ``EQ_RANGE`` counter of the register file.
* ``SIR_TAG_EQRANGE`` is set on the first output made with the shifted taps
  and on the 68 outputs after it. An SOF and a header take 68 symbols, so at
  least one data symbol of the frame in which the slip lands carries the
  flag, and the data of the next frame is never reached. The output buffer
  keeps the flag in the frame's descriptor and sets TUSER bit
  ``SIR_TUSER_EQRANGE`` from the beat that holds the first LLR of the first
  flagged symbol of a frame to the end of that frame (Interface, section
  3.3). Other frames of the carrier are never flagged, however many are
  stored at once.

The count of outputs is unchanged, so the flywheel's symbol count stays
exact. The rest of the frame is delivered one symbol off until the next SOF
re-centres it, and that SOF is still found, because the flywheel tests one
symbol either side of where it expects it (Frame Synchronizer, section 8).

4.7 CMA, LMS and the Acquisition State
--------------------------------------

The equalizer does not read ``acq_state``. The choice between CMA and LMS is
made per symbol from the feedback record of symbol s-4 (section 4.2), and
its ``cr_fb_dd`` is set by carrier recovery from that symbol's own
annotations and from whether carrier recovery is active for the carrier
(Carrier Recovery, section 4). The record is read at a fixed symbol count,
and the bound checker requires every record to be stored before the pair that
reads it, so which error is used is a function of the carrier's own stream.
It inherits any dependence that carrier recovery's active flag has on the
timing of ``acq_state`` (Carrier Recovery, section 9.1).

5 Main Tap Readout
==================

The main tap of a carrier is the index of the tap with the largest
|re| + |im|, taken from bits 23 to 10 of each part with the one's complement
standing in for the magnitude. Among equal values the lower index is
reported. A per-carrier 3-bit register holds it. It is written 6 clocks after
every write-back of the carrier's taps, from the taps written, and it is set
to 3 by reset and by a restart of the carrier. ``eq_stat_main`` returns the
register of carrier ``rf_stat_car`` ``SIR_STAT_LAT`` (2) clocks after the
index is presented. It is read as ``EQ_MAIN`` (Interface, section 5.6).

6 Restart and Generations
=========================

A restart of carrier k clears, in the clock after ``rf_restart_valid``, in
which it leaves the port register, the count of its inputs and the valid bits of its record slots. A clear wins over
an update in the same clock. Items of k that are in the pipeline are dropped
at every stage and write nothing back. The next pair of k reads the default
context: unit centre tap, zero history and input level, zero past outputs, no pending
error, no skipped updates, window offset 0 and no range flag. The shift decision and leakage flag of k are
cleared, its deferral window is closed, it is no longer framed and its main
tap is set to 3 in the same clock. A barrier of another generation is ignored. Pairs whose generation differs from
``rf_gen`` are dropped, as is a pair of k in the restart clock, which still
carries the old generation.

7 Storage
=========

The context of a carrier is held in three RAM words, all read at the carrier
of the pair on the port, so that stage 1 takes them from the RAM registers.
The error word of a carrier's previous pair can be written in the clock of
that read, because a carrier's pairs may be exactly eight clocks apart. The
written word is then held for a clock and taken instead of the RAM word. The
stores are listed in the following table.

===============  ==============  ====================================  ==========
Store            Size            Contents                              Written
===============  ==============  ====================================  ==========
history          16 x 874 bits   pairs s-9 to s+2, tags of s to s+2,   stage 1
                                 sat flags of the pairs, input level
                                 A
taps             16 x 397 bits   eight complex 24-bit taps, count of   stage 6
                                 updates still skipped after a shift,
                                 window offset, count of outputs
                                 still flagged after a shift past
                                 the range
error            16 x 161 bits   outputs s-4 to s-1, pending error,    stage 7
                                 its mode
records          128 x 31 bits   seq, phase, dd, modulation            on arrival
===============  ==============  ====================================  ==========

Flops hold the input count (2 bits), the 8 record valid bits, the shift
decision (2 bits), the leakage flag and its side, the main tap (3 bits) and
the deferral window (a valid bit and two 12-bit ``seq`` bounds) and the
framed bit of each carrier.

8 Verification
==============

The testbench ``dv/unit/equalizer`` (``make unit-equalizer``) drives seeded
QPSK streams through a T/2 pulse with ISI-free on-time samples, a gain, a
carrier phase and an optional echo at T/2. Pairs are issued at random times
within the issue rules, and a responder returns feedback records 14 clocks
after each output. The measured results are listed in the following table.
Modulus error is the rms of ``|y| - 1``, symbol error the rms of
``|y * exp(-j*phase) - a|`` against the sent symbol a.

=====================  ==============================================  ===============================
Test                   Condition                                       Result (bound)
=====================  ==============================================  ===============================
restart                40 pairs, steps 2^-15                           37 outputs, tags of pair s with
                                                                       ``SIR_TAG_EQLAT``, output within
                                                                       1 LSB of on(s)
CMA gain               gain 0.5, CMA 2^-6, 2500 symbols                modulus error 0.485 to 0.0043
                                                                       (below 0.02)
CMA two-ray            echo 0.4 at 1.1 rad, CMA 2^-7, 6000 symbols     modulus error 0.080 to 0.0022
                                                                       (below 0.01)
DD-LMS                 gain 0.8, echo 0.3 at 2.0 rad, phase 0.5 rad,   symbol error 0.318 without
                       LMS 2^-6, CMA 2^-15, 3000 symbols               records, 0.0050 with records
                                                                       (below 0.03), no wrong decision
leakage                zero input, leak 2^-4, probe after 40 updates   exact integer value
saturation             gain 0.5, sat on the first 1000 pairs           output equals on(s) exactly
                                                                       during the burst, modulus
                                                                       error 0.027 after it with leak
                                                                       2^-12 (below 0.04)
isolation              two carriers (CMA, DD-LMS), alone and           bit-identical outputs
                       interleaved at random spacing
restart in traffic     restart with a new generation after 600 clocks  no output of the old generation
drift, later and       roll-off 0.05 raised-cosine pulse, Es/N0 30     one shift each, every output on
earlier                dB, LMS 2^-9, CMA 2^-9, leak 2^-12, records     its own symbol (no symbol error
                       from the first output, delay constant for 1000  in 22,997 outputs), main tap
                       symbols, then ramped by +1 or -1 symbol over    read on w2 to w4 only (w2 and w4
                       20000 (50 ppm), 23000 symbols                   both seen), every read within
                                                                       10% of the largest |re| + |im|
                                                                       of the taps written before it,
                                                                       idle carrier reads 3, centre at
                                                                       most 1.11 and 1.12 taps off
                                                                       (below 1.5), decision error at
                                                                       most 0.143 and 0.145 per 250
                                                                       outputs (below 0.15), the later
                                                                       case bit-identical when run
                                                                       again beside carrier 3 at
                                                                       another spacing
held, later and        as drift, ramped by +0.6 or -0.6 symbol over    no shift, no symbol error in
earlier                10000 symbols, 16000 symbols                    15,997 outputs, readout as for
                                                                       drift, centre at most 1.09 and
                                                                       1.08 taps off (below 1.125),
                                                                       decision error at most 0.133
                                                                       and 0.123 (below 0.15)
scripted shifts        unit tap, symbols on the axes at exactly        8 shifts, all 397 outputs equal
                       4096 (zero CMA error), random midpoints,        to the model, sequence numbers
                       CMA 2^-6, shift decisions set by the            continuous, every output before
                       testbench after pairs 40 (towards newer         the last shift equal to its own
                       samples), 80, 120 and 130 (towards older,       on-time sample, offsets +1 and
                       twice in a row), 170, 180 and 220 (newer),      -2 reached, the last shift flags
                       260 (newer, past the range), 400 pairs          outputs 259 to 327 and gives one
                                                                       range pulse
range drift            as drift, ramped by +2 symbols over 40000       two shifts, the second past the
                       symbols, 43000 symbols                          range: one range pulse, outputs
                                                                       33588 to 33656 flagged, output
                                                                       n on symbol n before the flag
                                                                       and on n - 1 from it on, no
                                                                       other symbol error (at most 1)
range at -3            as scripted shifts, decisions after pairs 40,   4 shifts, all 237 outputs equal
                       60, 80 (towards older samples, offset -3) and   to the model, sequence numbers
                       120 (past the range), 240 pairs                 continuous, the last shift flags
                                                                       outputs 119 to 187 and gives one
                                                                       range pulse
deferred shift         as scripted shifts, barrier pair B = 200 sent   shifts made at pairs 101, 165
                       10 clocks after output 161, decisions after     and 200, all 297 outputs equal
                       pairs 100 (newer), 164 (older) and 180          to the model and on their own
                       (newer, inside the window), 300 pairs           symbol, sequence numbers
                                                                       continuous, no range pulse
replacing barrier      as deferred shift, a second barrier at pair     shifts made at pairs 165 and
                       215 sent 10 clocks after output 176,            215, all 297 outputs equal to
                       decisions after pairs 164 (older) and 178       the model and on their own
                       (newer), 300 pairs                              symbol, no range pulse
unframed               as scripted shifts, carrier not framed,         2 shifts, all 197 outputs equal
                       decisions after pairs 40 (newer) and 80         to the model, outputs 39 to 78
                       (older), 200 pairs                              repeat the symbol before them,
                                                                       no flag and no range pulse
level                  QPSK, input gains 0.5, 1.0 and 1.8, CMA 2^-7,   mean modulus 0.980, 0.981 and
                       LMS 2^-9, leak 2^-13, records from the first    0.988 over the last 2000
                       output, 16000 symbols each                      outputs (each above 0.95, gain
                                                                       0.5 within 0.02 of gain 1.0)
=====================  ==============================================  ===============================

The drift and held cases run in DD-LMS from the first output, so every
shift they see is made in lock. They are one parameterized task of the
testbench. In the drift case the leakage holds the centre below 1.125 taps
until the delay has moved by about 0.63 symbol, and the single shift
follows, with the window moved so that no output leaves its symbol.

The scripted case checks the window move without adaptation. The testbench
overwrites the shift decisions of the carrier after every centre write, so
only the scripted shifts are made, and its model takes each output as the
sample under the unit tap at the model's offset, the tap and the offset
moving as sections 3.1 and 4.6 state. A shift past the range at offset +1
moves the unit tap off the span, so the outputs after it are zero in the
model and in the block. The range drift case makes the same shift past the
range with adapting taps, so the slip and its flag are seen in lock. A
unit tap leaves the span at offset -3, so in the range case at -3 the model
and the block give zero outputs from output 79 on. That case checks the
flag, the pulse and the sequence of the shift past the range, not the
skipped symbol. A drift of four symbols would take over 80,000 symbols at
the ramp of the drift cases.

Every case except the unframed one marks its carrier as framed after the
restart, as if it had seen a barrier, because those cases model a carrier in
lock.

In the deferred case the testbench sends ``fs_bar`` 10 clocks after the
output of the first header symbol, as the frame synchronizer does, and keeps
a scripted decision set until the shift is made. The decision after pair 164
is made at pair 165 (B - 35), the last pair before the window, and the one
after pair 180 waits for pair 200.

The decision error of the drift and held cases is the rms of y minus its
own QPSK decision. Most of it is the gain deficit of about 12% that a leakage of
2^-12 leaves against an LMS step of 2^-9, and it is there at a constant
delay too. The outer leakage adds residual ISI while it acts, which is
largest just before the shift of the drift case. The ramp is slow because LMS at 2^-9 follows the taps with a time
constant of about 300 symbols, so a faster drift leaves a lag that no
centring rule removes. While the readout is checked, the index
``rf_stat_car`` alternates every clock between the watched carrier and an
idle one, which checks the latency of 2 clocks as well.

The top-level tests that depend on the latency and the header barrier were
run on the design before the shift deferral of section 3.3 in one
``make test-top TOP_TESTS="<tests>" TOP_JOBS=2``, and were not run again on
this design. Their results are listed in the following table.

========================================  ===========================================  ==========
Test                                      Result                                       Bound
========================================  ===========================================  ==========
``top_link_50m_qpsk_pilots``              4 frames, 0 bit errors in 16,384 bits        7 errors
``top_link_10m_8psk_pilots``              2 frames, 1 bit error in 12,288 bits         7 errors
``top_header_back_to_back``               12 frames, 1 bit error in 31,744 bits        7 errors
``top_header_wait_timeout``               pass                                         pass
``top_link_50m_long_frame_rolloff_0p05``  8 frames, 0 bit errors in 79,872 bits        13 errors
``top_impair_multipath_1p5_6db``          14 frames, 56 bit errors in 28,672 bits      125 errors
``top_impair_leo_drift``                  4 frames, 116 bit errors in 65,536 bits      252 errors
``top_multi_isolation``                   every alone run a prefix of the shared run   bit-exact
========================================  ===========================================  ==========

The tests of the shift deferral were run in one ``make test-top
TOP_TESTS="<tests>" TOP_JOBS=2`` on the design before the port register and
the level-scaled leakage. Their results are listed in the following table.

=========================================  ==========================================================
Test                                       Result
=========================================  ==========================================================
``top_eq_shift_drift``                     pass, 7 frames, 1 bit error in 14,336 bits (bound 72),
                                           ``EQ_RANGE`` 0
``top_eq_shift_in_header``                 pass, 7 frames, 1 bit error in 14,336 bits (bound 72),
                                           frames 3 and 5 delivered, ``EQ_RANGE`` 0, no header
                                           failure
``top_impair_multipath_1p5_6db``           pass, 14 frames, 56 bit errors in 28,672 bits (bound 125)
``top_acq_confirm_early_late``             pass
``top_link_1m_all_mods_mixed_pilots``      pass, 0, 0 and 2 bit errors in 3,072, 6,144 and
                                           9,216 bits (bounds 5, 6 and 6)
=========================================  ==========================================================

Without the framed rule, ``top_eq_shift_in_header`` failed with
``EQ_RANGE`` 5 because its carrier left search with the offset at +1, so the
deferred shift of the first move passed the range.

The implementation-loss target (Test Plan, section 4) was measured on this
design with ``make impl-loss LONG_JOBS=2 TOP_JOBS=2``, six seeds pooled a
point at the test plan's settings (``EQ_LEAK`` 13). The results are listed in
the following table.

==========================================  ======================================================
Point                                       Loss (95% interval), errors in bits
==========================================  ======================================================
``top_impl_loss_target_qpsk``               0.16 dB (0.11 to 0.21), 1,311 in 1,081,344
``top_impl_loss_target_8psk``               0.25 dB (0.20 to 0.30), 1,451 in 1,102,848
``top_impl_loss_target_qpsk_rolloff_0p05``  0.17 dB (0.12 to 0.22), 1,325 in 1,081,344
``top_impl_loss_target_8psk_rolloff_0p05``  0.26 dB (0.21 to 0.31), 1,462 in 1,105,920
``top_impl_loss_target_8psk_rms250``        0.26 dB (0.21 to 0.31), 1,461 in 1,105,920
``top_impl_loss_target_8psk_rms125``        0.25 dB (0.20 to 0.30), 1,455 in 1,105,920
==========================================  ======================================================

Every point meets the target of 0.4 dB.

The top-level tests that depend on the equalizer's latency, its leakage or
the noise seen in search were run on this design in one ``make test-top
TOP_TESTS="<tests>" TOP_JOBS=2``. Their results are listed in the following
table.

=====================================  ===========================================================
Test                                   Result
=====================================  ===========================================================
``top_eq_shift_drift``                 pass, 7 frames, 4 bit errors in 14,336 bits (bound 72)
``top_eq_shift_in_header``             pass, 7 frames, 1 bit error in 14,336 bits (bound 72), no
                                       header failure
``top_impl_loss_qpsk``                 pass (smoke check), 0.02 dB
``top_impl_loss_8psk``                 pass (smoke check), 0.24 dB
``top_impl_loss_qpsk_rolloff_0p05``    pass (smoke check), 0.08 dB
``top_impl_loss_8psk_rolloff_0p05``    pass (smoke check), 0.27 dB
``top_impl_loss_8psk_sources`` (long)  pass, 0.24 dB at the default, leakage halved -0.05 dB,
                                       step doubled +0.04 dB, step 2^-7 +0.29 dB
``top_r21_noise_detection_rate``       pass, 13 failed headers in 5,000 symbol periods (at least
                                       10 needed)
``top_header_wait_sample_gaps``        pass, 2 frames, 0 bit errors in 4,096 bits with gaps,
                                       ``HDR_FAIL`` 3 in both runs
=====================================  ===========================================================

The detection count of ``top_r21_noise_detection_rate`` depends on the
leakage that CMA applies on noise. On a version of this design that referred
the scaling to samples of about 8192 it was 17 with ``EQ_LEAK`` 12 and 13
with ``EQ_LEAK`` 13.

The bound checker ``dv/sva/sir_equalizer_sva.sv`` checks the issue rules, that
no item of a carrier is in the pipeline when its next pair is accepted, the
input count bound, that no pair of an old generation or of a carrier
restarted in that clock is accepted, the output generation, the output
order per carrier and
that every feedback record arrives before the pair that reads it. It also
checks that the shift decision of a carrier is stored before the next
write-back of that carrier, and that after the first LMS update of a carrier
a shift is written only from a centre past both the leakage limit and the
shift limit, that every output carries ``SIR_TAG_EQLAT``, that the window
offset written back stays within -3 to +1 and that ``eq_range_valid`` is a
one-clock pulse. For the deferral it checks that no shift is written from a
pair inside the window and that every barrier arrives before pair B - 34 of
its carrier is checked at stage 4. The unit testbench also binds
``sir_eq_context_sva``, which requires the history, tap and error stores to be
written only for a live item.
