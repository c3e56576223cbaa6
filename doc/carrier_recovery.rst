========================================
Carrier Recovery (sir_carrier_rec)
========================================

1 Design
========

Carrier recovery derotates every symbol of the frame synchronizer output with
a per-carrier second-order PLL. The phase detector is decision-directed on
header and data symbols and is chosen by modulation. The loop is loaded from
the frame synchronizer at the first data symbol of a frame whose SOF was
found, which resolves the phase ambiguity. A frame coasted behind a missed
SOF keeps the loop's own phase and frequency when the loop was active and
locked from its header symbol 0 to its first data symbol and its header and
SOF estimate confirm that phase, and is otherwise marked discard (section 4). At the end of every pilot block and of every SOF a
data-aided estimate from the 32 known symbols is blended into the phase, and a
difference close to a nonzero multiple of 2*pi/M is repaired and counted as a
cycle slip. A lock detector, a slow offload of the frequency integrator into
the NCO steering and the feedback records for the equalizer complete the
unit.

The unit is a seven-stage pipeline without stalls that accepts one symbol
every two clocks and one symbol of a carrier every eight clocks. The context
of a carrier is read in the clock of its input and written back in stage 7,
before the next symbol of that carrier. The phase detector output of a symbol
is applied to the loop at the next symbol of the carrier, which is a fixed
loop delay of one symbol. Block corrections are applied at the second symbol
after the block. The output of a carrier is therefore a function of its own
symbols and settings only.

All arithmetic is integer. ``>>`` is an arithmetic shift right (floor
division by a power of two) and ``sat16`` limits a value to -32768 to 32767.

The unit is split into the modules listed in the following table. The top
module holds the context store and the symbol classes of stage 1, and
connects the others by name. The derotator takes its phase and sample from
stage-2 registers, and its output register holds the derotated symbol of
stage 6, which the decision uses and the top module drives onto ``cr_i`` and
``cr_q``. The layouts of the context word and of the
annotations that follow a symbol through stages 2 to 7 are shared by the top
and the pipeline through ``sir_cr_defs.vh``.

======================  ==========================================================
Module                  Contents
======================  ==========================================================
``sir_carrier_rec``     input acceptance, context RAM, symbol classes, derotation
``sir_cr_pipeline``     annotations of stages 2 to 7, decision at stage 6,
                        output valid and feedback record, write-back
``sir_cr_loop``         loop state, proportional and integral terms, phase
                        detector (sections 3.2 and 3.3)
``sir_cr_corr``         block bookkeeping of stage 1, pending corrections and
                        slip flags (section 5)
``sir_cr_blend``        known-point products of stage 6, block sums, block
                        estimate ``sir_cr_block`` (section 5)
``sir_cr_lock``         gear select and lock detector (sections 3.2 and 6)
``sir_cr_offload``      share of the loop frequency and NCO scaling
                        (section 7)
``sir_cr_mode``         pending mode event and applied mode bits per carrier
                        (section 9.1)
``sir_cr_derotate``     sine table and complex derotation, shared with the equalizer
``sir_cr_slicer``       decision by modulation, shared with the equalizer
``sir_cr_rotate``       rotation by a multiple of pi/4, shared with the equalizer
======================  ==========================================================

2 Ports
=======

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

==============================  ======  ==========================================================
Port                            Dir     Meaning
==============================  ======  ==========================================================
``rf_cfg``                      in      settings, PLL gains, ``FOFF`` and ``SCALE`` used
``rf_gen``                      in      current generation of every carrier
``rf_restart_valid``            in      restart pulse, carrier in ``rf_restart_car``
``rf_steer_en``                 in      offloads are made only while set
``acq_mode_*``                  in      mode event with carrier, generation, index and mode bits
                                        (section 9.1)
``fs_*``                        in      symbol with tag, kind, index, modulation, last, discard,
                                        load phase (U16) and load frequency (2^-20 cycles/symbol)
``fs_coast``                    in      header symbol 0 of a frame coasted behind a missed SOF
``cr_valid`` to ``cr_discard``  out     derotated symbol, Q3.12, with the annotations of ``fs``
``cr_slip``                     out     a slip was repaired in this frame or carried over to it
``cr_lost``                     out     lock was lost earlier in this frame
``cr_fb_*``                     out     feedback record, in the clock of ``cr_valid``
``cr_freq``                     out     loop frequency per carrier, 2^-20 cycles/symbol
``cr_lock``                     out     lock detector per carrier
``cr_lock_seq``                 out     per carrier, seq of the symbol that last raised ``cr_lock``
``cr_off_*``                    out     frequency offload in NCO units, with carrier and generation
``cr_slip_valid``               out     one repaired slip, carrier in ``cr_slip_car``
``cr_skip_valid``               out     one block estimate skipped for saturation
==============================  ======  ==========================================================

3 Loop
======

3.1 Formats
-----------

The loop phase theta is an unsigned 32-bit value with 2^32 as one cycle, and
the loop frequency f a signed 32-bit value in 2^-32 cycles per symbol.
``cr_freq`` is ``f >> 12``. The phase detector output e is a signed 16-bit
value with 4096 as one radian for small errors at unit amplitude.

3.2 Equations
-------------

For a symbol y of the carrier:

::

  theta_u = load ? load_phase << 16 : theta
  f_u     = load ? load_freq << 12  : f
  e_u     = (load or sat) ? 0 : e_prev
  a       = ((theta_u + 2^21) >> 22) mod 1024
  z       = sat16((y * (cos[a] - j sin[a]) + 2^13) >> 14)
  theta   = theta_u + f_u + ((e_u << 20) >> KP) + corr     (mod 2^32)
  f       = f_u + ((e_u << 14) >> KI) - offload

``e_prev`` is the phase detector output of the carrier's previous symbol, zero
when that symbol had none. ``cos`` and ``sin`` come from a 1024-point table in
Q1.14 (``tools/gen_cr_sincos.py``). ``corr`` is a block correction (section
5) and ``offload`` is described in section 7.

The gains are 4-bit shifts. KP and KI are ``PLL_KPA`` and ``PLL_KIA`` in
acquisition and ``PLL_KPT`` and ``PLL_KIT`` while the applied tracking bit of
the carrier is set (section 9.1). In radians per radian, the gains are kp = 2*pi * 2^-KP and
ki = 2*pi * 2^-(KI+6). The values used in the tests, with the resulting loop,
are listed in the following table.

=============  ====  ====  ========  ======  ======  =========
Gear           KP    KI    kp        ki      zeta    Bn*T
=============  ====  ====  ========  ======  ======  =========
acquisition    7     8     0.0491    3.8e-4  1.25    0.0142
tracking       8     11    0.0245    4.8e-5  1.77    0.0066
=============  ====  ====  ========  ======  ======  =========

3.3 Phase detector
------------------

The derotated symbol is sliced to a point k, a multiple of pi/4, and the
detector output is ``e = sat16(Im(z * exp(-j*k*pi/4)))``. For odd k the
rotation multiplies ``zq - zi`` and ``zq + zi`` by 181/256 (floor). The
slicer is listed in the following table, where r is ``fs_index[0]``, the
parity of the symbol's position.

===========  ==============================================================
Modulation   Decision
===========  ==============================================================
pi/2-BPSK    r = 0: k = 1 if zi + zq >= 0, else 5. r = 1: k = 3 if
             zq - zi >= 0, else 7.
QPSK         k = 1, 3, 5, 7 by the quadrant of z
8PSK         k = 0 or 4 when 256 * abs(zq) < 106 * abs(zi), k = 2 or 6
             when 256 * abs(zi) < 106 * abs(zq), else the diagonal by
             quadrant
===========  ==============================================================

The known symbols of SOF and pilot blocks map bit b at parity r to the point
k = 1 + 2r + 4b, as in the demapper. The SOF bit of index n is
``SIR_SOF_WORD[31-n]`` and the pilot bit ``SIR_PILOT_WORD[31-n]``.

4 Symbol Classes
================

The action taken for a symbol depends on the state of the carrier and on the
annotations, as listed in the following table. A carrier is active from the
first load after its restart. A symbol that arrives while the applied found
bit of the carrier is clear (section 9.1) makes it inactive again until its
next load, so that the first SOF after a reacquisition is not compared with
the phase held before the loss. It holds from a symbol marked ``fs_discard``
until the next SOF symbol with index 0 or header symbol 0 of a coasted frame.

==================================  ================================================
Symbol                              Action
==================================  ================================================
carrier not active                  derotated by theta = 0, no loop update
first data symbol, not discard,     load theta and f, decision-directed in ``fs_mod``
not coasted
first data symbol of a coasted      keep theta and f, decision-directed in ``fs_mod``
frame, phase confirmed
first data symbol of a coasted      holding, data and pilots marked ``cr_discard`` up to
frame, phase not confirmed          the next SOF symbol with index 0 or first data symbol
holding, or kind NONE               theta advances by f, no detector
SOF or PILOT                        theta advances by f, no detector, block sum
HDR                                 decision-directed, pi/2-BPSK
DATA                                decision-directed in ``fs_mod``
sat tag set                         theta advances by f, no detector, no offload,
                                    e_prev dropped
==================================  ================================================

SOF and pilot symbols are used only for the block estimate, so that the
estimate sees the phase error of the decision-directed loop. Header symbols
keep the loop running between the SOF and the next load.

A frame is coasted from ``fs_coast`` on header symbol 0 until its first data
symbol, a symbol marked ``fs_discard`` or the next header symbol 0. The
estimate of a missed SOF is mostly noise, so the loop's own phase is
confirmed at the first data symbol only when all of the following hold:

- the carrier was active and the lock detector set at every symbol from
  header symbol 0,
- the sums E of the decision-directed error and L of the level over header
  symbols 0 to 34 meet ``256 * abs(E) < T * L``, with T = 68, 147 and 443
  for 8PSK, QPSK and pi/2-BPSK data, a mean header error below 15, 30 and 60
  degrees,
- the load phase of the SOF estimate lies within a quarter cycle of theta.

The lock detector alone is not enough, because a carrier that is absent for
fewer decision-directed symbols than the detector needs to fall and returns with a new phase keeps it set. The header sees that phase modulo
pi, because pi/2-BPSK decisions are ambiguous by pi, and the estimate
resolves the ambiguity. The estimate is close behind a faded SOF but random
when the carrier was absent during the SOF, so a return turned by close to
pi is then caught only half of the time. The loop runs during the header, so a turned phase reads
smaller than it is, but the phase at the first data symbol is closer still.
In the tracking gear (``PLL_KPT`` 9) an 8PSK frame at 20 dB is not delivered
after a turn of 25 degrees or more (``make unit-carrier``).

Each limit is two thirds of half the decision sector of the data
modulation, so the 8PSK limit leaves a margin of 7.5 degrees. The spread of
the mean error of a held phase over the 35 summed symbols, from the
floating-point model of ``make unit-carrier``, is listed in the following
table.

==========  ============  ========================
Es/N0       rms error     trials above 15 degrees
==========  ============  ========================
4 dB        4.31 deg      12 of 20000
20 dB       0.69 deg      0 of 20000
==========  ============  ========================

A frame that is not confirmed is not delivered, as for a carrier that lost
lock or is not active.

5 Block Estimate and Cycle Slips
================================

Over a block of 32 known symbols (index 0 to 31) the sum

::

  acc = sum of sqrt(2) * z * conj(p)

is formed exactly in 24 bits, where p is the known point. A block is used
only when its 32 symbols reach the unit as consecutive known symbols with
index 0 to 31. At index 31 the nearest multiple k of 2*pi/M is found, M
being the data modulation of the frame (2, 4 or 8). For an SOF it is the modulation of the previous frame.
8PSK uses the slicer on ``sat16(acc >> 4)``, QPSK the nearest axis, pi/2-BPSK
the sign of the real part. With ``rot = acc * exp(-j*k*pi/4)`` the estimate is
near when

::

  Re(rot) >= 0  and  256 * abs(Im(rot)) <= T * Re(rot),  T = 106, 256

for M = 8, 4, which is tan(pi/M), and when ``Re(rot) >= 0`` for M = 2. The
window is thus the whole decision sector of k. A slip can be partly pulled
back while its block is summed, for instance by the equalizer, which adapts
on the known symbols with its own pi/2-BPSK decisions. With a window of half
the sector (tan(pi/(2M))) such a block gave no correction, so the slip was
neither repaired nor counted. The block of an SOF followed by ``fs_coast`` gives no correction, because
that SOF was not found. A near estimate gives the correction
``corr = k * 2^29 + Im(rot) * 1844 (mod 2^32)``, a rotation by k times pi/4
plus half of the residual for a block of unit amplitude. A nonzero k is a
cycle slip. An estimate that is not near gives no correction. A block with
the sat tag on any of its symbols gives no correction and is counted on
``cr_skip_valid``.

The tracking gains of section 3.2 are set by the cycle-slip target. Under the
Wiener phase noise of the test plan (0.01 rad per symbol) a tracking loop of
Bn*T 0.0036 (``PLL_KPT`` 9, ``PLL_KIT`` 12) slips so often that some slips
turn back inside a data block, where no block estimate can see them. The
results of ``make cycle-slips`` (8PSK at Es/N0 = 12 dB, pilots on) with the
sector-wide window are listed in the following table.

=====================  ==========================  =======================  ============
Tracking gains         Data symbols                Rotated runs             Uncorrected
=====================  ==========================  =======================  ============
KP 9, KI 12            1,015,808 in 124 frames     4 (1 repaired, 2 ended   3
                                                   inside a block, 1 not
                                                   seen at a pilot block)
KP 8, KI 11            1,015,808 in 124 frames     0 (slip counter 0)       0
=====================  ==========================  =======================  ============

The requirement is no uncorrected slip in 10^6 symbols. With KP 8 and KI 11
the run had 46,069 bit errors in 3,047,424 bits (bound 56,646) against 50,243
with KP 9 and KI 12. Note that this run had no slip, so the repair itself is
covered by the unit tests of section 10.

The correction is added to theta at the second symbol after index 31. A slip
is counted on ``cr_slip_valid`` when its correction is applied, 2 clocks
after ``fs_valid`` of that symbol, so a correction that is dropped is not
counted. ``cr_slip`` is set from the symbol that applies the repair until
the next SOF symbol with index 0. A slip found at a pilot block is thus
flagged on the rest of its frame. A slip found at an SOF is flagged from the
second header symbol on, which is the next frame, because the last beat of
the previous frame may already have left. Blocks are not used before the
first load after a restart. Note that the load at the next first data symbol
replaces theta, except in a coasted frame.

The flywheel accepts an SOF one symbol before or after its predicted end
(frame synchronizer specification, section 8). By then the SOF symbols ahead
of the hit have left with the indices of the predicted position, and the hit
itself leaves as SOF index 31. The symbols then reach this unit as listed in
the following table. A block summed one place off gives an estimate near a
quarter turn, which would be repaired and flagged as a slip on a frame that
has none.

=========  ==============================================  ==================================
SOF        Annotation of the symbols                       Action
=========  ==============================================  ==================================
on time    SOF 0 to 31 with index 0 to 31                  block used
early      SOF 0 as the last data symbol, SOF 1 to 30      no block, index 30 is missing
           with index 0 to 29, SOF 31 with index 31
late       the symbol before the SOF with index 0, SOF     a block ends at the first index
           0 to 30 with index 1 to 31, SOF 31 with index   31, and the second index 31 drops
           31 again                                        its correction before it is
                                                           applied
=========  ==============================================  ==================================

Neither moved SOF gives a correction or a slip. The header that follows keeps
the loop phase, and the load at the first data symbol sets it as usual.

6 Lock Detector
===============

The detector compares the smoothed magnitude of the phase detector output
with the smoothed signal level, so that its thresholds mean the same at any
symbol amplitude. Both are taken from decision-directed symbols. The level r
is the in-phase part of the derotated symbol on its decision,
``Re(z * exp(-j*k*pi/4))``, which is never negative for the nearest point. For
the error of symbol n-1, taken with the symbol n that follows it:

::

  u = min((abs(e_prev) * N) >> 5, 65535),  N = 32, 77, 160
  L = L + ((u - L + 64) >> 7)
  A = A + ((r_prev - A + 64) >> 7)

N is chosen by the modulation of the detector output (pi/2-BPSK, QPSK,
8PSK) so that uniformly random phases give L = A, since the mean of
abs(e) over the mean of r is tan(pi/(2M)) for a decision sector of 2*pi/M.
The smoothing steps are rounded, because a floor biases both averages by
about 64 and moves their ratio at small levels. ``cr_lock`` is set when
5 L < 4 A (0.8 of random) and cleared when 10 L > 9 A (0.9). Both values are
updated only on symbols that have a detector output and no sat tag. After a
restart L and A are 4096 and ``cr_lock`` is clear. ``cr_lock`` changes in the
clock after the write-back of the symbol and follows ``cr_lost`` by one
symbol. When it rises, ``cr_lock_seq`` of the carrier takes the seq of that
symbol, so that the acquisition controller can stamp the change to track by
the stream (acquisition specification, section 5.4). ``cr_lost`` is set from the symbol at which lock is lost until the
next SOF symbol with index 0.

7 Frequency Offload
===================

While ``rf_steer_en`` is set, every symbol of an active, not holding carrier
that has no sat tag moves a share of the loop frequency into the NCO
steering:

::

  o            = f_u >> (10 + FOFF)                (2^-32 cycles/symbol)
  f            = f - o
  cr_off_delta = (o * SCALE + 2^25) >> 26          (NCO units, mod 2^32)

``SCALE`` is U10.14 NCO units per 2^-20 cycles per symbol, so the delta is
the share in NCO units, rounded to the nearest unit. The loop gives away o
exactly, and the difference of at most half an NCO unit per symbol is taken
up by its integrator. ``cr_off_valid`` is asserted 5 clocks after the symbol
is accepted, with its carrier and generation. The offload loop has a
bandwidth of about 2^-FOFF / 4096 per symbol. To keep it below a hundredth of
the PLL bandwidth, FOFF must be at least 2 with the tracking gains of section
3.2.

The mixer bank applies a delta to the samples that follow it, and these
reach the loop L symbols after the symbol that sent the delta, L being the
latency of the front end, the symbol queue and the filters. An offload sets
no marker (front-end specification, section 1.4), and L changes with the
backlog of the symbol queue, which every header wait raises by up to 49 pairs
(acquisition controller specification, section 3.3). The share is
therefore taken from every symbol, so that the shares on their way, about
L * o, change only as slowly as f. They act on the loop as a frequency error
that its integrator takes up, and the loop phase is off by about

::

  2 * pi * L * f * 2^-(10 + FOFF) / kp     (rad, f in cycles/symbol)

while it does. A load sets f from the frame synchronizer's estimate, which
was measured with the steering in effect at the SOF, and the integrator then
takes up the shares on their way again. For L = 48, FOFF 4, a loop frequency
of 2.4% of the symbol rate and the tracking gains the estimate is 0.018 rad,
and the worst loop phase rms over 32 symbols at 20 dB is 0.018 rad (steered
offload of ``make unit-carrier``, section 10). The error doubles with every
step of FOFF below that, so a small FOFF with a large loop frequency can cost
decisions.

8 Feedback Record
=================

Every accepted symbol gives one record with ``cr_valid``. Its fields are
listed in the following table.

=================  ==============================================================
Field              Value
=================  ==============================================================
``cr_fb_tag``      ``cr_tag``
``cr_fb_phase``    ``theta_u >> 16``, plus 16384 for a pi/2-BPSK symbol with odd
                   index, so that the equalizer slices plain BPSK
``cr_fb_dd``       carrier active, not holding, kind SOF, HDR, DATA or PILOT
``cr_fb_mod``      ``fs_mod`` for data symbols, pi/2-BPSK otherwise
=================  ==============================================================

9 Timing, Restart and Generations
=================================

``cr_valid`` and the record follow ``fs_valid`` by 6 clocks. ``cr_freq`` and
``cr_lock`` change 8 clocks after the symbol is accepted. A restart of
carrier k clears, in the clock of ``rf_restart_valid``, the valid bit of its
context, ``cr_freq``, ``cr_lock`` and its pending block correction. A clear
wins over a write in the same clock. Items of k in the pipeline or in the
block estimate are dropped and write nothing. Symbols whose generation
differs from ``rf_gen`` are dropped.

The context (244 bits per carrier) is held in a 16-word RAM. Flops hold the
context valid bits, ``cr_freq``, ``cr_lock``, the pending block corrections
and the mode state of section 9.1. A restart also clears the carrier's
pending mode event and sets its mode bits to 0.

9.1 Mode Bits
-------------

The gear of section 3.2 and the found bit of section 4 are two bits of the
mode events of the acquisition controller (acquisition controller
specification, section 5.4), which this unit applies at the carrier's own
symbol index. They are listed in the following table.

=====================  ===  ============================================  ====================================
Bit                    Pos  Set by the acquisition controller in          Use in this unit
=====================  ===  ============================================  ====================================
``SIR_MODE_CR_TRACK``  2    track, and a hold that returns to track       gains ``PLL_KPT`` and ``PLL_KIT``
``SIR_MODE_FOUND``     3    every state except search                     clear: carrier inactive until its
                                                                          next load
=====================  ===  ============================================  ====================================

An event carries the carrier, its generation, the index n + 256
(``SIR_MODE_DELAY``), where n is the carrier's symbol that caused the change,
and all four mode bits. Bits 0 and 1 serve the units ahead of the symbol
queue and are not used here. The unit keeps one pending event per carrier.
An event of a stale generation, or one in the clock of a restart of its
carrier, is dropped. So is an event that leaves bits 2 and 3 as the pending
event, or the applied bits when none is pending, will have them, so that an
event for the other units never pushes back a pending change. Any other
event replaces the pending one.

The pending event applies at the first accepted symbol of the carrier whose
tag ``seq`` s satisfies (s - index) mod 4096 < 2048. That is the stamped
symbol itself, or the next symbol when the event arrives less than half the
range after its index has passed. That symbol and every later one use the new
bits. A restart clears the pending event and both bits, which is the mode of
search.

The bits used by a symbol are thus a function of its ``seq`` and of the
events of its own carrier, whose indices the acquisition controller takes
from that carrier's symbols, whatever the load of the other carriers. The
one exception is a change caused by the header-wait timeout, which is
stamped the same way but whose firing depends on the load (acquisition
controller specification, section 5.4). The index lies 256 symbols after its
cause, above the latency of any decision, so the event is pending before its
symbol reaches this unit. The gear and the inactive flag therefore change
256 symbols after the state does. A change that is replaced by a later one
before it applies is never seen by this unit, which can happen only for a
state that lasts fewer than about 256 symbols.

The bound checker asserts that every event applies at exactly the symbol
given by this rule, computed from the ports (``a_mode_at_index``), and that
an applied index is never more than half the range behind the symbol
(``a_mode_behind``).

10 Verification
===============

The testbench ``dv/unit/carrier`` (``make unit-carrier``) drives seeded
frames with AWGN, a frequency offset and phase steps at random times within
the input rules. Phase error is measured against the sent symbols. The
measured results are listed in the following table.

====================  ==============================================  ===============================
Test                  Condition                                       Result (bound)
====================  ==============================================  ===============================
load                  20 symbols before the first data symbol         unchanged, phase error 0.002 rad
                                                                      after the load (below 0.01)
pull-in               1e-3 cycles/symbol, Es/N0 25 dB, acquisition    frequency error 7.1e-6, 5.5e-7,
                      gains, loaded with zero frequency, 4000         1.5e-6 cycles/symbol (below
                      symbols of pi/2-BPSK, QPSK, 8PSK                2e-5), phase rms 0.041, 0.040,
                                                                      0.040 rad (below 0.05), no wrong
                                                                      decision, lock set
slip at pilots        8PSK, 30 dB, step of 2*pi/8 at symbol 900       1 slip, flag from the second
                                                                      symbol after the block, phase
                                                                      rms 0.787 before, 0.023 after
slip at SOF           8PSK without pilots, step of -2*pi/8            1 slip, flag from header index 1
slips under phase     8PSK 12 dB, tracking gains, Wiener phase noise  2 slips, data unrotated after each
noise                 of 0.01 rad per symbol, steps of -2*pi/8        block, flags from the second
                      before a pilot block and +2*pi/8 before an SOF  symbol after each block
slip pulled back      as above, step of -2*pi/8 before an SOF that    1 slip, flag from header index 1
                      turns back by 0.5 rad over the SOF              (0 with the half-sector window)
lock                  QPSK 20 dB, then random phases                  lock falls after 271 symbols,
                                                                      lost until the next SOF
lock level            as above at 1/4, 1 and 2 of ``SIR_SYM_ONE``     locked at each level, falls after
                                                                      307, 271 and 215 symbols, within
                                                                      4 of a floating-point model of
                                                                      section 6, L/A on random phases
                                                                      0.972, 0.966, 0.960 (0.9 to 1.1)
offload               FOFF 2, SCALE 481.9 (8.5 samples per symbol),   one offload per symbol, delta
                      3000 symbols                                    exact
steered offload       8PSK 20 dB, 2.4% of the symbol rate loaded,     worst 32-symbol loop phase rms
                      tracking gains, FOFF 4, each delta applied to   0.018 rad (below 0.05), no
                      the input 48 symbols after its symbol, 4000     wrong decision, 21.5% of the
                      symbols                                         offset steered
saturation            sat on 100 data symbols and one pilot           f unchanged, 1 skip, no slip
discard               discarded frame between two frames              f unchanged, no record with dd
isolation             two carriers alone and interleaved              bit-identical outputs and phases
restart in traffic    restart after 2000 clocks                       equal to a restart when idle
gears                 QPSK 10 dB, 2e-4 cycles/symbol, tracking bit    loop phase rms 0.037 and 0.021
                      clear and set from the first symbol             rad (tracking below 0.6 times
                                                                      acquisition)
mode events           QPSK 12 dB, 2400 symbols, tracking bit at       feedback phase equal to a run
                      symbol 1200 and mode 0 at symbol 1700, the      without events up to symbol
                      same events sent at other times next to a       1200 and not at 1201, detector
                      busy carrier, and an event sent 500 symbols     off from symbol 1700, outputs
                      after its index                                 bit-identical, late event
                                                                      applied at the next symbol
moved SOF             8PSK 25 dB, an SOF one symbol early and one     no slip counted or flagged,
                      late, annotated as the flywheel sends them      header phase rms 0.039 and
                                                                      0.036 rad (below 0.05)
coasted frame         8PSK 20 dB, SOF turned by 2*pi/8, load values   locked: no rotation, no wrong
                      2*pi/8 + 0.15 rad off, locked, and unlocked     decision, no slip. Unlocked:
                      by 1000 random QPSK phases before the SOF       1024 data symbols marked
                                                                      discard, next frame unmarked
coast, new phase      8PSK 20 dB, tracking gear, SOF 40 dB down,      1024 data symbols marked
                      carrier turned by 25, 30, 40, 100 and 170       discard, lock still set, next
                      degrees from header symbol 0, load values       frame unmarked with no wrong
                      0.3 rad from the new phase                      decision
coast, faded SOF      8PSK 20 dB, tracking gear, SOF 25 dB down,      no rotation, no wrong
                      phase unchanged, load values 25 and -40         decision, no slip, nothing
                      degrees off                                     marked discard
header error          floating-point model of the summed header       3 times the rms at 4 dB
                      error, 20000 trials at 4 and 20 dB              below the 8PSK limit
====================  ==============================================  ===============================

The fall times of the lock level test differ because the loop gain follows
the level, so each run derotates the random part differently. The model
takes the same outputs and places the fall within 4 symbols of the RTL.

The loop phase rms of the gear test agrees with the linear estimate
sqrt(2 * Bn*T / (2 * Es/N0)) of 0.038 and 0.019 rad.

The bound checker ``dv/sva/sir_carrier_rec_sva.sv`` checks the input rules,
that no item of a carrier is in the pipeline when its next symbol is
accepted, that a block correction is stored before the symbol that applies
it and that a slip is counted only by that symbol, the output generation and
order, that offloads follow ``rf_steer_en``, the mode rule of section 9.1,
and that ``fs_coast`` comes only on header symbol 0, that the first data
symbol of a coasted frame is not loaded, that the SOF before the flag
gives no correction and that a coasted frame keeps the loop phase only when
its own sums of the header error and the estimate meet the rule of
section 4.

11 Implementation Loss
======================

The loss is measured on one carrier at 50 Msym/s with roll-off 0.35, a
frequency offset of 1% of the symbol rate and a symbol-clock error of
100 ppm, over 30 frames of 1024 data symbols. It is the difference between
the Es/N0 of the channel (14.78 dB for 8PSK, 9.80 dB for QPSK) and the Es/N0
at which the theoretical AWGN hard-decision BER equals the measured BER.
The requirement is at most 0.4 dB at BER 10^-3. The totals with the settings
of the test plan are listed in the following table.

=====================================================  ==========  ==========  =========
Target                                                 BER         Loss        Required
=====================================================  ==========  ==========  =========
``make test-top TOP_TESTS=top_impl_loss_8psk``         1.32e-3     0.26 dB     0.4 dB
``make test-top TOP_TESTS=top_impl_loss_qpsk``         9.65e-4     -0.03 dB    0.4 dB
=====================================================  ==========  ==========  =========

The 8PSK run counts 130 bit errors in 32 frames and the QPSK run 81 bit
errors in 41 frames. With the gear read from the acquisition state at each
symbol instead of the mode events of section 9.1, the same runs counted 135
and 81 (0.29 and -0.03 dB). It checks two frames fewer
than the same seed did without the equalizer's centring, because a tap shift
while the first header waited for its confirming SOF cost that confirmation
(Equalizer, section 4.5). Each run counts 80 to 200 bit errors, so the loss
of one run is known to about 0.1 dB.

The decision-directed LMS of the equalizer was the main source of 8PSK loss
with the previous step of 2^-7 (``EQ_LMS`` 7), which missed the target (first
row of the next table). Its eight T/2 taps see an input power near one per
tap and update with a delay of five symbols, so a step of 2^-7 leaves an
excess error that is a sizeable part of the noise at the 8PSK operating
point, equally in phase and in amplitude. The test plan therefore sets
``EQ_LMS`` to 9. The test plan sets ``EQ_LEAK`` to 13 (equalizer
specification, section 4.3.1).

The share of each source is found by running the 8PSK test channel, with the
same seeds, once with the default settings and once with one source changed.
Doubling the noise bandwidth of a loop adds about as much loss as that loop
costs at its default setting. The results of
``make test-top TOP_TESTS=top_impl_loss_8psk_sources`` (a long run, left out
of ``all``) are listed in the following table.

==========================  ========================================  ============
Source                      Change from the default                   Loss change
==========================  ========================================  ============
equalizer LMS step          step 2^-7 (``EQ_LMS`` 7)                  +0.30 dB
equalizer misadjustment     step doubled (``EQ_LMS`` 8)               -0.05 dB
equalizer leakage           leakage halved (``EQ_LEAK`` 13)           -0.08 dB
carrier loop phase jitter   tracking bandwidth doubled (``PLL_KPT``   +0.01 dB
                            8, ``PLL_KIT`` 10)
timing jitter               loop bandwidth doubled (``TIM_KPA`` 6,     -0.02 dB
                            ``TIM_KIA`` 12)
demapper scaling            gain halved (``DGAIN`` 8)                 0.00 dB
==========================  ========================================  ============

The sources were measured with the former tracking gains (``PLL_KPT`` 9,
``PLL_KIT`` 12), and the row "leakage halved (``EQ_LEAK`` 13)" against a
default ``EQ_LEAK`` of 12. With those gains and the present RTL the two totals above
were 0.32 dB and 0.20 dB, so the wider tracking loop of section 3.2 changes
them by 0.01 dB.

Each run counts 130 to 200 bit errors, so a change of a few hundredths of a dB
is within the spread of a single seed. At the defaults the tap leakage thus
costs about 0.08 dB, while the carrier loop, the timing loop and the
misadjustment of the LMS step each cost less than that spread. The demapper
scaling cannot change a hard decision, because every LLR keeps the sign of
the max-log decision, and the run with half the gain gives the same bit
errors. The rest of the 8PSK loss in these runs, about 0.25 dB, does not follow any loop
setting and was not split further by this test.
