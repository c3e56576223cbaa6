=========================================
SNR Estimator and Demapper (sir_demapper)
=========================================

1 Design
========

The demapper turns each derotated data symbol of a kept frame into one, two
or three 6-bit max-log LLRs. The LLRs are scaled by the reciprocal of the
carrier's noise variance and by the carrier's gain setting. The noise
variance is tracked per carrier by a first-order recursion, data-aided on SOF
and pilot symbols, decision-directed on data symbols and fed once per frame
with the header noise that the frame synchronizer measures after decoding.

The unit is a feed-forward pipeline that accepts one symbol per clock. The
only per-carrier state is the noise variance and a pending header value, both
in flops. The variance is read, updated and written in a single pipeline
stage, so the recursion closes in one clock and any spacing of one carrier's
symbols gives the same result. Every symbol of a carrier therefore sees the
variance left by that carrier's previous symbol, whatever the traffic of the
other carriers.

All arithmetic is integer. In this document ``>>`` is an arithmetic shift
right (floor division by a power of two), ``clamp(x, lo, hi)`` limits x to
the closed interval, and every intermediate value is exact at the widths
given unless a step says otherwise.

2 Ports
=======

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

====================  ======  ==========================================================
Port                  Dir     Meaning
====================  ======  ==========================================================
``rf_cfg``            in      settings, ``DGAIN`` (bits 136 to 143 of the carrier) used
``rf_gen``            in      current generation of every carrier
``rf_restart_valid``  in      restart pulse, carrier in ``rf_restart_car``
``cr_*``              in      derotated symbol with tag, kind, index, modulation, flags
``fs_nv_*``           in      header noise variance of one carrier, with its generation
``dm_valid``          out     one emitted data symbol
``dm_tag``            out     ``cr_tag`` of that symbol, unchanged
``dm_llr``            out     LLR of bit b0 in bits 5:0, b1 in 11:6, b2 in 17:12
``dm_nllr``           out     1 (pi/2-BPSK), 2 (QPSK) or 3 (8PSK)
``dm_last``           out     ``cr_last`` of that symbol
``dm_slip``           out     ``cr_slip`` of that symbol
``dm_lost``           out     ``cr_lost`` of that symbol
``dm_skip_valid``     out     one skipped variance update, carrier in ``dm_skip_car``
====================  ======  ==========================================================

LLR slots above ``dm_nllr`` are driven to zero.

3 Symbol Classes
================

A ``cr_valid`` item is accepted only when its tag generation equals
``rf_gen`` of its carrier. Accepted items are classed by kind as shown in the
following table. ``I`` and ``Q`` are ``cr_i`` and ``cr_q`` as signed 16-bit
integers (Q3.12, 4096 is the unit symbol).

===================================  ===========  ==================  =========
Condition                            Reference    Variance update     Emitted
===================================  ===========  ==================  =========
kind SOF, ``cr_index`` below 32      known bit    data-aided          no
kind PILOT, ``cr_index`` below 32    known bit    data-aided          no
kind DATA, not discard, mod 0 to 2   decision     decision-directed   yes
any other item                       none         none                no
===================================  ===========  ==================  =========

The known bit of an SOF symbol is ``SIR_SOF_WORD[31 - n]`` and that of a
pilot symbol ``SIR_PILOT_WORD[31 - n]``, where n is ``cr_index``. SOF and
pilot symbols are pi/2-BPSK. Note that ``cr_discard`` does not affect SOF and
pilot symbols.

4 Constellations
================

Points are given with the constant ``C = 2896`` (4096 divided by the square
root of two, rounded). The pi/2-BPSK point of a symbol depends on the parity
``r = cr_index[0]`` and on its bit b0, as shown in the following table. The
same rule is used for SOF and pilot symbols with their known bit.

======  ========  ==========  ==========
r       b0        I           Q
======  ========  ==========  ==========
0       0         C           C
0       1         -C          -C
1       0         -C          C
1       1         C           -C
======  ========  ==========  ==========

QPSK has ``I = C`` for b0 = 0 and ``I = -C`` for b0 = 1, and ``Q = C`` for
b1 = 0 and ``Q = -C`` for b1 = 1.

The 8PSK points are listed in the following table, with the bits written as
b0 b1 b2.

=======  ========  =========  =========
Bits     Angle     I          Q
=======  ========  =========  =========
000      pi/4      C          C
001      0         4096       0
010      pi        -4096      0
011      5pi/4     -C         -C
100      pi/2      0          4096
101      7pi/4     C          -C
110      3pi/4     -C         C
111      3pi/2     0          -4096
=======  ========  =========  =========

5 Metrics and Hard Decisions
============================

The projections of the symbol on the eight directions of the 8PSK grid are
formed at a scale of 2^20 per unit symbol:

::

  A  = 256 * I
  B  = 256 * Q
  Cp = 181 * (I + Q)
  Dp = 181 * (Q - I)

For each bit a metric difference D (signed, at most 26 bits) is formed. D is
the difference of the largest projection among the points with the bit at 0
and the largest among the points with the bit at 1.

==========  ====  ===========================================================================
Mod         Bit   D
==========  ====  ===========================================================================
pi/2-BPSK   b0    ``2 * Cp`` when r = 0, ``2 * Dp`` when r = 1
QPSK        b0    ``362 * I``
QPSK        b1    ``362 * Q``
8PSK        b0    ``max(|A|, |Cp|) - max(|B|, |Dp|)``
8PSK        b1    ``max(A, Cp, B, -Dp) - max(-A, -Cp, Dp, -B)``
8PSK        b2    ``max(Cp, -A, B, Dp) - max(A, -Cp, -Dp, -B)``
==========  ====  ===========================================================================

The hard decision of each bit is 1 when D < 0 and 0 when D >= 0. The decided
point of a data symbol is the point of section 4 whose bits are the hard
decisions. This holds for ties as well, so the decided point is always
consistent with the LLR signs.

6 Noise Variance
================

6.1 Measurement
---------------

The reference point (RI, RQ) is the known point for SOF and pilot symbols and
the decided point for data symbols. The error energy sample x (16 bits
unsigned, 65536 is the squared unit symbol) is

::

  eI = clamp(I - RI, -4096, 4096)
  eQ = clamp(Q - RQ, -4096, 4096)
  x  = min(65535, (eI*eI + eQ*eQ) >> 8)

The clamp does not change x, because a component beyond 4096 already gives
the saturated value.

6.2 Recursion
-------------

Each carrier holds its noise variance ``nv`` (16 bits unsigned, 65536 is the
squared unit symbol) and a pending header value ``hnv`` (16 bits) with its
flag ``hpend``. At reset and at a restart of the carrier the values are set
as shown in the following table.

==========  =========  ================================
State       Initial    Meaning
==========  =========  ================================
``nv``      16384      0.25, Es/N0 of 6 dB
``hpend``   0          no header value waiting
``hnv``     any        not used while ``hpend`` is 0
==========  =========  ================================

Every accepted item goes through exactly one of the following steps, in
order of priority:

1. The item has the ``first`` tag bit and ``hpend`` is 1. Then
   ``nv = nv + ((hnv - nv) >> 2)`` and ``hpend`` is cleared. The item's own
   measurement is not used, and no skip is counted, even with ``sat`` set.
2. The item has a variance update in section 3 and its ``sat`` tag bit is
   set. Then ``nv`` is unchanged and one ``dm_skip_valid`` pulse is sent with
   the carrier.
3. The item has a variance update in section 3. Then
   ``nv = nv + ((x - nv) >> 6)``.
4. Otherwise ``nv`` is unchanged.

The difference is formed as a signed 17-bit value before the shift. The
result always lies between the old ``nv`` and the sample, so it never leaves
16 bits.

An ``fs_nv`` input is accepted when ``fs_nv_gen`` equals ``rf_gen`` of
``fs_nv_car``. It sets ``hnv = fs_nv`` and ``hpend = 1`` for that carrier,
overwriting any value still pending. If the same clock also consumes the
pending value of that carrier in step 1, the step uses the old value and the
new value stays pending.

The LLRs of a symbol use ``nv`` after that symbol's own step.

The header value is applied at the first data symbol so that its place in the
recursion does not depend on when ``fs_nv`` arrives. The frame synchronizer
must therefore send ``fs_nv`` before the first data symbol of the frame
reaches the demapper. A value that comes later waits for the first data
symbol of the next frame.

6.3 Restart
-----------

A restart of carrier k sets its state to the initial values in the clock of
``rf_restart_valid``, and wins over an update or an ``fs_nv`` write of k in
the same clock. An item of k still in the pipeline at that point changes no
state and is not emitted. Items of other carriers are not affected.

7 Reciprocal
============

The reciprocal of the variance is formed from a 32-entry seed table and one
Newton step:

::

  v  = max(nv, 64)
  p  = position of the leading one of v (6 to 15)
  m  = v << (15 - p)                       16 bits, bit 15 set
  y0 = T[m[14:10]]                         12 bits
  u  = m * y0                              28 bits
  t  = (2^28 - u) >> 12                    16 bits
  y1 = (y0 * t) >> 12                      16 bits, about 2^30 / m

The seed table holds ``T[i] = floor((2^19 + 65 + 2i) / (130 + 4i))``, the
reciprocal of the centre of the segment rounded to nearest. Its contents are
listed in the following table.

=====  ====  ====  ====  ====  ====  ====  ====  ====
i      +0    +1    +2    +3    +4    +5    +6    +7
=====  ====  ====  ====  ====  ====  ====  ====  ====
0      4033  3913  3799  3692  3591  3495  3404  3318
8      3236  3158  3084  3013  2945  2881  2819  2759
16     2703  2648  2595  2545  2497  2450  2405  2362
24     2320  2280  2241  2203  2166  2131  2097  2064
=====  ====  ====  ====  ====  ====  ====  ====  ====

Then ``y1 * 2^-(15 + p)`` approximates ``1 / v`` with a relative error below
0.03%.

8 LLR Scaling
=============

The gain G is the carrier's ``DGAIN`` field (U4.4, 16 is unity). An LLR of
one unit is half a nat at unity gain, that is the output is G/8 times the
natural max-log LLR ``2 D / N0``. Each LLR is formed as follows:

::

  S   = (G * y1) >> 8                      16 bits
  M   = |D| >> 9                           16 bits
  P   = M * S                              32 bits
  mag = (P + 2^(3 + p)) >> (4 + p)
  mag = clamp(mag, 1, 31)
  LLR = -mag when D < 0, +mag otherwise

A positive LLR means bit 0. The magnitude is never zero, so every LLR has the
sign of the hard decision, including a gain of zero, which gives plus or
minus one.

9 Timing
========

The pipeline has fixed delays, counted from the clock n in which an item is
presented on ``cr``. They are given in the following table. Emitted symbols
leave in input order, and the relative timing of ``fs_nv`` and ``rf_restart``
against the variance step follows from these clocks and the rules of
section 6.

======================================================  ==========
Event                                                   Clock
======================================================  ==========
generation check against ``rf_gen`` at the input        n
variance step, generation and restart check             n + 11
``dm_skip_valid``                                       n + 12
generation and restart check before output              n + 19
``dm_valid``                                            n + 20
======================================================  ==========

An ``fs_nv`` input in clock m is written at the end of clock m, so a variance
step in clock m still sees the previous pending value. A restart in clock m
clears the state at the end of clock m, after any step or ``fs_nv`` write of
that clock.

10 Verification
===============

The unit testbench (``make unit-demapper``) runs 160,000 clocks of framed
traffic on 16 carriers. The traffic contains SOF, header, data and pilot
symbols, gaps of kind NONE, all three modulations and the reserved one,
Es/N0 from 0 to 30 dB with amplitude errors, clean carriers that drive the
variance below the reciprocal floor, random full-scale symbols, saturation
bursts, discarded frames, items and header variances of stale generations,
restarts with new gains, windows in which one carrier comes in consecutive
clocks, and a reset in mid-traffic. Every output and every skip pulse is
compared bit-exactly, in its clock, with a model written from this document.
The reciprocal is also compared for all 65536 variance values. The bound
checker asserts that every LLR is nonzero, within 31 and of the sign of the
hard decision, that unused slots are zero and that each item makes at most
one variance step. The last run gave 104384 passed and 0 failed.
