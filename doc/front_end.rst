==========================
Sirsa-DEMOD Front End
==========================

The front end converts the complex input stream into 16 decimated carrier
streams. The mixer bank (``sir_mixer_bank``) shifts each carrier to DC with its
own NCO, and the CIC bank (``sir_cic_bank``) decimates each carrier by its
ratio R and hands pairs of consecutive outputs to the filter engine. Both banks
run all 16 lanes on every valid input sample and never stall.

1 Mixer Bank
============

1.1 Operation
-------------

Each lane k holds a 32-bit phase, a 32-bit steering offset and a pending
retune marker. Input sample n of lane k (counted from the last restart of k)
is mixed with the phase

.. math::

   \phi_k(n) = \sum_{m<n} \left( F_k + O_k(m) \right) \bmod 2^{32}

where F is the frequency word (settings field ``SIR_CFG_FREQ_LSB``) and O(m)
is the steering offset in effect for sample m. The output is
y = x exp(-j 2 pi phi / 2^32), so a tone at +f lands at DC when
F = f / fs x 2^32. The phase advances only on valid samples. A clock without
``smp_valid`` changes no lane state and gives no ``mix_valid``. Every lane
runs whether its carrier is enabled or not.

The ports are listed in the following table. Vectors carry lane k at bits
``k*W`` upward.

====================  ========  ================================================
Port                  Width     Function
====================  ========  ================================================
smp_valid             1         input sample valid
smp_i, smp_q          12        input sample, two's complement
smp_sat               1         ADC saturation of the input sample
rf_cfg                5120      active settings, frequency word used
rf_gen                32        current generation per carrier
rf_restart_valid/car  1, 4      restart of one carrier
rf_steer_en           1         global steering enable
fs_ret_*              1+4+2+32  retune: valid, carrier, generation, delta
cr_off_*              1+4+2+32  offload: valid, carrier, generation, delta
acq_clr_*             1+4+2     steering clear: valid, carrier, generation
mix_valid             1         one output per valid input, all lanes
mix_i, mix_q          192       12 bits per lane
mix_sat               16        input flag or product saturation, per lane
mix_retune            16        retune marker, per lane
mix_gen               32        generation of the sample, per lane
mix_clr_valid/car     1, 4      steering clear taken, with its carrier
====================  ========  ================================================

1.2 NCO Table
-------------

The NCO uses the top 16 bits of the phase. Bits 31:30 give the quadrant q,
bits 29:24 the index i and bits 23:16 the fine offset f. A quarter-wave table
of 64 entries holds T[i] = round(32767 sin(pi/2 (i + 0.5) / 64)), 15 bits
unsigned, so each entry is the value at the centre of its step. The cosine
of the same point is T[63 - i]. With S = T[i] and C = T[63 - i], the
residual angle from the step centre is, in units of 2^-19 rad,

.. math::

   r = \left\lfloor (f - 128) \cdot 3217 / 2^{6} \right\rfloor

where 3217 is round(pi 2^10). The first-quadrant values are corrected to
first order, sin(a + d) = sin a + d cos a and cos(a + d) = cos a - d sin a:

.. math::

   s = \mathrm{clamp}\left(S + \left\lfloor (r C + 2^{18}) / 2^{19} \right\rfloor\right), \quad
   c = \mathrm{clamp}\left(C + \left\lfloor (-r S + 2^{18}) / 2^{19} \right\rfloor\right)

with the clamp to 0..32767. The quadrants follow as in the following table.

=========  ======  ======
Quadrant   sine    cosine
=========  ======  ======
0          +s      +c
1          +c      -s
2          -s      -c
3          -c      +s
=========  ======  ======

The table is written by ``tools/gen_nco_table.py`` into
``rtl/mixer/sir_nco_table.v``, and each NCO reads it at i and at 63 - i.
The NCO has three stages after the phase register: the two table reads, the
residual and the quadrant fold, then the two 15 x 16 correction products,
then the sum, clamp and sign.

Phase truncation to 16 bits puts its spurs about 96 dB below the carrier, so
the residual error of the correction and the amplitude quantization set the
spur level. The spur
test of ``tb_mixer`` (``make unit-mixer``) captures 65536 consecutive NCO
outputs of all 16 lanes with coherent frequency words and finds the largest
non-carrier bin by FFT. The measured worst spur is 94.21 dB below the carrier
against a requirement of 66 dB.

1.3 Mixer Arithmetic
--------------------

With c and s the signed table values of the sample's phase, the lane output is

.. math::

   y_I = \mathrm{sat}_{12}\left(\left\lfloor (x_I c + x_Q s + 2^{14}) / 2^{15} \right\rfloor\right), \quad
   y_Q = \mathrm{sat}_{12}\left(\left\lfloor (x_Q c - x_I s + 2^{14}) / 2^{15} \right\rfloor\right)

which is rounding half up. The gain is 32767/32768. The clamp to -2048..2047
is needed because a full-scale input at 45 degrees reaches 2895. If either
component is clamped, ``mix_sat`` of that lane is set. ``mix_sat`` also
carries ``smp_sat`` of the sample in every lane. The complex multiplier forms
the flag in the register of its stage-6 result, so ``mix_sat`` leaves a flop
together with its sample.

1.4 Steering
------------

The steering offset has three writers: the retune ``fs_ret`` and the offload
``cr_off``, which both add their delta, and the clear ``acq_clr``, which sets
the offset to zero. All three are ignored while ``rf_steer_en`` is low, and a
write whose generation differs from ``rf_gen`` of its carrier is dropped. The
rules for writes that meet in one clock are listed in the following table.

===================================  =========================================
Writes in one clock to carrier k     Result
===================================  =========================================
retune and offload                   both deltas are added
clear with retune or offload         offset is zero, the adds are lost
restart of k with any write          restart wins, every write is dropped
===================================  =========================================

A write presented in clock t is applied to the phase advance of every sample
presented from clock t+1 on. A retune or a clear sets the pending marker. The
marker is emitted in ``mix_retune`` of that lane with the next sample
presented from clock t+1 on, and is then cleared. A marker set while an older
one is being emitted is kept for the following sample. An offload sets no
marker.

Every clear that is taken is reported on ``mix_clr_valid`` and
``mix_clr_car`` in the clock in which it is applied to the offset, clock t+1
for a clear presented in clock t. A clear that is dropped (steering off, a
stale generation or a restart of its carrier in the same clock) gives no
pulse. The frame synchronizer starts its settle wait from these pulses.

1.5 Restart
-----------

``rf_restart_valid`` for carrier k in clock r clears its phase, offset and
marker. The sample presented in clock r is the first sample of the new
generation. It is mixed with phase 0 and tagged with ``rf_gen`` of clock r.
Each NCO compares ``rf_restart_car`` with its own carrier number, so the
restart takes effect in clock r without a register in between. This assumes
that the register file presents the new generation and the new frequency
word in the restart clock itself.

1.6 Pipeline
------------

The stages of every lane are listed in the following table. An input sample
presented in clock t appears on the ``mix`` bus in clock t+7.

=====  ==================================================================
Stage  Work
=====  ==================================================================
s0     input register, generation sampled
s1     phase read, phase + F + O by carry-save and one 32-bit adder
s2     quadrant mirror and table read
s3     sign
s4     four 12 x 16 products
s5     two sums with rounding constant, bits above 2^15 kept
s6     clamp to 12 bits, saturation flag
=====  ==================================================================

The offset update (offset + retune + offload) uses the same carry-save form
one clock after the write is registered. Each lane registers its frequency
word F from ``rf_cfg`` before the adder, because the word crosses the chip
from the register file. F changes only in a restart clock, and the restart
also clears the phase, so the extra register changes no output.

2 CIC Bank
==========

2.1 Operation
-------------

Lane k accepts a ``mix`` sample when its enable bit (``SIR_CFG_ENABLE``) is
set, ``mix_gen`` equals ``rf_gen`` of k and no restart of k is presented in
that clock. A disabled carrier accepts nothing and produces nothing. The
accepted samples of k pass four integrators at the input rate. The output of
the fourth integrator is taken at the last sample of every window of R
accepted samples (R from ``SIR_CFG_RATIO_LSB``, 2 to 128), and passes four
combs with a delay of one decimated sample. All arithmetic is modulo 2^40, so
the wraps of the integrators cancel in the combs because the growth is at
most 4 log2(128) = 28 bits over the 12-bit input.

Each 40-bit integrator adds its low 20 bits in one clock and its high 20 bits,
with the registered carry, in the next. The four stages overlap, so an
accepted sample reaches the decimation register five clocks later, and the
integrators accept one sample per clock. The combs run one per clock in
series, which is fast enough because decimated samples arrive at most every
second clock.

2.2 Scaling
-----------

The comb output v (40 bits, signed) is scaled by the shift s of
``SIR_CFG_SHIFT_LSB``, rounded half up and clamped:

.. math::

   \mathrm{out} = \mathrm{sat}_{16}\left(\left\lfloor (v + 2^{s-1}) / 2^{s} \right\rfloor\right)
   \text{ for } s > 0, \qquad \mathrm{out} = \mathrm{sat}_{16}(v) \text{ for } s = 0

The DC gain is R^4, and no other input gives a larger output, so a full-scale
input never saturates when 2048 R^4 <= 2^(15+s). The recommended shift is the
smallest such s, s = ceil(4 log2 R) - 4. For R a power of two this is exactly
4 log2 R - 4 and the net gain is 16, so the 12-bit input fills the 16-bit
output. For other R the net gain lies between 8 and 16. Values for common
ratios are listed in the following table.

=====  ====  =====  ====  =====  ====  =====  ====
R      s     R      s     R      s     R      s
=====  ====  =====  ====  =====  ====  =====  ====
2      0     5      6     16     12    64     20
3      3     7      8     32     16    100    23
4      4     8      8     34     17    128    24
=====  ====  =====  ====  =====  ====  =====  ====

A clamp in the CIC output is not flagged. It cannot happen with the
recommended shift.

2.3 Pairs and the cic Bus
-------------------------

Two consecutive outputs of one carrier form a pair, starting with the first
output after a restart. The ``sat`` and ``retune`` flags of an output are the
OR of the flags of every accepted sample of its window, and the flags of a
pair are the OR over both windows. The bus fields are listed in the following
table.

============  ===================================================================
Field         Content
============  ===================================================================
cic_valid     one pair in this clock
cic_data      {q1, i1, q0, i0}, 16 bits each, sample 0 older
cic_tag       car, gen, sat, retune as in ``sir_defs.vh``, every other field zero
============  ===================================================================

With an idle arbiter a pair is on the bus 15 clocks after the clock in which
its last sample was on the ``mix`` bus.

2.4 Arbitration
---------------

Every lane keeps its pairs in an 8-deep FIFO (``sir_fifo``). An order queue of
32 entries records, for every clock in which at least one lane pushed a pair,
the set of lanes that pushed. In every clock in which the queue holds an
entry, the arbiter grants the lowest lane of the oldest entry, pops that
lane's FIFO and registers the pair onto the bus. Pairs therefore leave in the
order of their push clock, with ties by carrier index, at one pair per clock.

The arbiter registers the lowest and the second lowest lane of the entry that
will be the oldest in the next clock, with the number of the lowest. In that
clock the grant goes to the lowest lane, or to the second when the lowest
restarts, which is the same choice as the lowest lane that does not restart.
Each lane decodes the restart of its carrier from ``rf_restart`` itself, so
the pop of a lane comes from these registers and its own compare.

A popped pair whose generation differs from ``rf_gen`` is dropped, and a lane
is not granted in the clock of its restart. The bus is driven from flops
only, so no input of the bank reaches ``cic_valid``, ``cic_tag`` or
``cic_data`` in the same clock. A pair granted in clock t is on the bus in
clock t+1 even when its carrier restarts in clock t+1. Such a pair carries
the generation before the restart, which then differs from ``rf_gen`` of its
carrier, and the filter engine's input stage drops it (Filter Engine, section
2). In every other clock a pair on the bus carries the current generation of
its carrier.

2.5 No Overflow
---------------

Let U be the sum of 1/(2 R_k) over the enabled carriers. The register file
accepts a plan only when U is at most 400/425 plus the rounding tolerance of
its plan check, well below 1. The argument below needs only U <= 1.

A pair needs 2R accepted samples, and at most one sample is accepted per
clock, so carrier k pushes at most one pair every 2 R_k clocks, whatever the
phase alignment of the decimators. Take a pair P pushed in clock t and granted
in clock g. Let t0 be the last clock at or before t that started with the
order queue empty. In every clock from t0+1 to g the queue holds an entry, so
one pair is granted per clock, and all pairs granted up to and including P
were pushed in clocks t0 to t. Carrier k pushes at most 1 + (t - t0)/(2 R_k)
of them, so

.. math::

   g - t_0 \le 16 + (t - t_0)\,U \quad\Rightarrow\quad g \le t + 16 - (t - t_0)(1 - U) \le t + 16 .

Every pair thus leaves within 16 clocks of its push. At the start of a clock a
FIFO holds only pairs pushed in the previous 16 clocks, which is at most
ceil(16 / (2R)) <= 4 pairs for R >= 2, so a push always finds one of the 8
places free. The order queue holds one entry per clock with a waiting pair, at
most 16 of its 32. A restart removes its carrier's pairs from the FIFO and
from every queue entry. An entry left empty costs one clock, which is no more
than the pairs it held, so the bound holds across restarts.

The bound is reached. Three carriers at R = 2 and thirteen at R = 34 make
exactly 400 MS/s. With all windows aligned, a FIFO at R = 2 holds four pairs.

3 Verification
==============

Both units have a self-checking testbench with its own reference model, built
by ``make unit-mixer`` and ``make unit-cic``. Bound checkers
(``dv/sva/sir_mixer_bank_sva.sv``, ``sir_nco_sva.sv``, ``sir_cic_bank_sva.sv``,
``sir_cic_sva.sv``) assert the latency of ``mix_valid``, the steering
precedence, the restart clear, the one-hot grant, the order queue and FIFO
limits (a FIFO never above 4), and that a pair of the previous generation is
on the bus only in the clock of its carrier's restart.
The tests and their results are listed in the following table.

=======================================  ============================================
Test                                     Result
=======================================  ============================================
NCO spur, 16 lanes, FFT of 65536 points  worst spur 94.21 dB below the carrier
mixer bit-exact, 60,000 random clocks    all lanes equal the reference, with both
with steering, clears, restarts          ports in one clock, stale generations,
                                         steering disabled and full-scale inputs
steering directed                        two adds in one clock, clear precedence,
                                         marker on the next sample only, offload
                                         without marker, restart clear
45-degree full-scale product             clamped to 2047 and flagged
CIC bit-exact, R = 2, 3, 5, 7, 8, 10,    every pair equals the reference, restarts
12, 16, 32, 33, 50, 64, 99, 100, 127,    mid-stream with new shifts, stale samples,
128, shifts 0 to 31                      clamping, disabled carrier silent
flag OR over windows, R = 4              sat and retune reach exactly their pair
restart mid-window                       next pairs equal a fresh start
restart with a pair of the carrier on    each of 14 pairs stays on the bus with
the bus, 3 x R2 + 13 x R34               its previous generation and is the
                                         carrier's next pair, the pairs after it
                                         equal a fresh start
restart of the first lane of the oldest  in all 17 aimed cases the waiting lane is
entry while another lane waits, R = 9    granted and its pair is on the bus in the
                                         clock after the restart
limit plans, all windows aligned         no overflow, largest FIFO level 4 for
                                         3 x R2 + 13 x R34, 1 for the others
reset in traffic, both units             pipelines empty, samples from the first
                                         clock after release are processed
=======================================  ============================================
