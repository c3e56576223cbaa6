=============================
Sirsa-DEMOD Filter Engine
=============================

1 Design
========

The filter engine (``sir_filter_engine``) is one pipeline shared by the 16
carriers. For every CIC pair it runs a half-band decimator by two, a CIC
droop compensator and a matched filter of 127 taps at roll-off 0.05 and 63
taps at the other roll-offs, and it produces one complex output sample.
Pairs wait in per-carrier regions of an input buffer. A scheduler takes them
out in bursts of ``SIR_FE_BURST`` (32) pairs of one carrier, and the delay
lines of the three filters are swapped between carriers through a context
store without losing a clock. The output rate of carrier k is fs/(2R) with
fs = 425 MHz, which is 2 to 3 samples per symbol.

::

  cic bus -> input register -> input buffer (16 regions of 128 pairs)
          -> scheduler issue -> half-band (19 taps, decimate by 2)
          -> compensator (9 taps) -> RRC or search filter (127-tap line)
          -> output register -> fe bus

  context stores: half-band, compensator, RRC delay lines (1R1W RAM each)
  coefficient store: RRC and search taps per carrier, formed at restart
  mode table: filter choice and pending mode event per carrier

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

============================  =====  =========================================
Port                          Dir    Use
============================  =====  =========================================
rf_cfg, rf_gen                in     active settings and generations
rf_restart_valid, _car        in     restart pulse of one carrier
cic_valid, cic_tag, cic_data  in     one pair per clock at most, never held
acq_room                      in     per carrier, a burst may be started
tim_mode_valid, _car, _gen    in     mode event of one carrier, at most one
                                     per clock
tim_mode_burst                in     burst index from which the event applies,
                                     modulo 2^SIR_BURST_CNT_W (256)
tim_mode_wide                 in     1 selects the search filter, 0 the RRC
fe_valid                      out    output sample valid
fe_ready                      in     transfer when fe_valid and fe_ready
fe_tag, fe_i, fe_q            out    output sample, tag with car, gen, sat,
                                     retune
fe_last                       out    last output of a burst
fe_start_valid, _car, _gen    out    one-clock pulse when a burst starts
fe_ovf_valid, _car            out    one-clock pulse for a dropped pair
============================  =====  =========================================

The settings fields used by the engine are listed in the following table. All
are sampled when a carrier restarts or when one of its bursts is decided.

================  ==========================================================
Field             Use
================  ==========================================================
ROLLOFF           RRC and search table set (0.05, 0.10, 0.20, 0.35)
RATIO             compensator class: R = 2, 3, 4 to 7, 8 or more
SPSFRAC           samples per symbol at the output, 2 + SPSFRAC/256
SATTH             share of flagged pairs that sets ``sat``, U0.8
================  ==========================================================

2 Input Buffer
==============

The cic bus is registered at the engine input. In the following clock the
pair is checked and its write pointer moves. The write address, enable and
data are registered once more in front of the RAM, so the pair is written a
clock later. It reaches the scheduler only through the registered count of
stored pairs, after its write. A pair is dropped without a report when its
generation differs from ``rf_gen`` of its carrier, or when a restart of its
carrier is on ``rf_restart`` in that clock. The CIC bank leaves a pair on the
bus in the clock of its carrier's restart (Front End, section 2.4). That pair
carries the previous generation, so it is dropped by the first rule in the
following clock and no pair of an old generation is written after a restart.
Otherwise it is written to the
carrier's region unless the region already holds 128 pairs, in which case the
newest pair is dropped and ``fe_ovf_valid`` pulses with the carrier one clock
later. A retune marker on a dropped pair is carried to the next stored pair
of that carrier.

The buffer is one ``sir_ram_1r1w`` of 2048 words of 66 bits (the pair, the
saturation flag and the retune marker), addressed by carrier and a 7-bit
slot. Each carrier has a write pointer, a read pointer and a reservation
pointer, all cleared by its restart. A region of 128 pairs is four bursts.

An overflow cannot happen for a carrier within the plan (interface
specification, section 5.5), and the bound checker ``sir_filter_engine_sva``
treats one as an error. There are two exceptions. A carrier outside the plan
can make symbols faster than issue takes them, or more per burst than the
room rule reserves. Its symbol queue then fills, ``acq_room`` withholds its
bursts and its region fills. The other exception
is the restart window of the carrier, the 1024 clocks from its restart pulse
(the restart guard of the interface specification). In that window the
carrier's coefficient sets may still wait behind those of other restarted
carriers, and its symbol queue and ``acq_room`` start over. In both cases an
overflow is counted but not flagged. The checker sees the ``fe_ovf`` pulse,
one clock after the dropped pair, so its window is one clock longer. The
``fe_ovf`` pulse and the overflow counter of the register file are kept in
every case, for software.

3 Scheduling
============

A carrier is eligible when its unreserved fill (pairs written minus pairs
reserved by decided bursts) is at least 32, its ``acq_room`` bit is set and
its coefficient sets have been formed since its last restart. Among eligible
carriers the one with the largest unreserved fill is chosen, and a tie goes
to the lower carrier index. The selector is pipelined over three clocks, so
a decision uses ``acq_room`` of three clocks earlier and buffer fills of four
clocks earlier.

A decision reserves 32 pairs of the carrier and prepares the next burst. At
most one burst is prepared at a time, and the next decision can be taken in
the clock after the prepared burst has started. The selector leaves out a
carrier whose data it cannot yet trust: the prepared carrier, a carrier
started in the last four clocks, a carrier decided in the last three clocks
and a carrier restarted in the last four clocks. Other carriers are not held
back. At the start ``fe_start_valid`` pulses for one clock with the carrier
and generation, in the clock of the first issue. ``acq_room`` must reflect
that burst no later than the fourth clock after the pulse.

The filter of a burst, RRC or search filter, is chosen at its decision and
kept for the whole burst. The choice is never read from a level set behind
the symbol queue, because the position in the carrier's own stream at which
such a level changes would depend on the other carriers. It follows mode
events instead, which name the carrier's own burst index. Each carrier has a
burst count, a current choice and one pending event, all cleared by its
restart, which selects the RRC. The count is the number of the carrier's
bursts started since its restart, modulo 256, so a burst that is decided
has the index equal to the count. The rules are the following:

* An event on ``tim_mode`` is kept as the carrier's pending event when
  ``tim_mode_gen`` equals ``rf_gen`` of the carrier and no restart of that
  carrier is on ``rf_restart`` in the same clock. Otherwise it is dropped. A
  kept event replaces the pending one.
* At a decision the pending event is due when its generation is still
  current and (count - ``tim_mode_burst``) modulo 256 is below 128. A due
  event becomes the current choice and is cleared. The burst uses the
  current choice.
* A decision sees the events of the clocks before it. It takes place at
  least 7 clocks after the ``fe_start`` pulse of the carrier's previous
  burst and at least 2 clocks before its own.

An event that arrives before the decision of the burst it names is applied
at exactly that burst. A late event, whose burst has been decided already,
is applied at the next decision of the carrier. The engine takes no action
on the retune marker itself. After a retune the RRC takes over at the burst
that the carrier's mode event names.

The prepared burst starts in the clock of the running burst's last issue
when the following hold:

* the half-band shadow is loading or holds the burst's context,
* no context or coefficient shadow still waits to load a line committed to
  an earlier burst,
* every shadow that is still committed to the running burst will have passed
  its line on before the new burst needs it. This is true once the running
  burst has issued 12 pairs, because the RRC shadow, the slowest, needs 11
  clocks to store one line and load the next.

The context and coefficients of the new burst therefore need not be loaded
when it starts. Its shadows finish loading while its first sample travels to
them (section 4). A burst of the same carrier, generation and filter choice
needs no shadow at all. A burst prepared at least two clocks before the last
issue of a full running burst starts without a gap, whether it changes the
carrier, the generation after a restart or the filter set, and the bound
checker asserts this.

A burst issues one pair per clock while the output stage advances. A restart
of the running carrier ends its burst at once. Its samples still in the
filters are dropped at the output stage, so ``fe_last`` is not emitted for
it. The prepared burst then starts in the clock of the restart pulse, which
issues no pair, or later if the cut burst had issued fewer than 12 pairs.
When the restart comes before the first issue of the burst, one sample that
reads no pair is still issued, because the shadows committed at the start
are released only when a sample of the burst reaches them. That sample is
dropped at the output like the others. A restart of the prepared carrier
cancels the preparation and its reservation.

4 Contexts
==========

Each filter keeps its delay line in registers and records the carrier and
generation that own it. When the first sample of a burst with another
carrier or generation reaches the filter's delay-line stage, the line is
exchanged with a shadow register in that clock. The shadow then holds the
previous owner's line, which is written to the filter's context RAM, and
afterwards the next prepared carrier's line is read into it. A burst of the
same carrier and generation as the previous one needs no exchange. Each
context store decides the exchange itself from the sample entering the
delay-line stage, the recorded owner and the engine step, and every filter
forms the step from ``fe_ready`` and the valid bit of the output register.

A shadow loads the line of the prepared burst as soon as it is free. The
start of a burst commits every shadow that the burst needs. A shadow that
holds the line at that moment is locked for the burst. Any other shadow
keeps the commitment as pending: it finishes its store or waits for the
previous burst's exchange, then loads the committed line ahead of any newer
request and locks it. A pending load ignores restarts, because the samples
of a restarted carrier are dropped anyway. The coefficient shadow of
section 6 follows the same rules. The bound checkers assert that at most one
commitment is pending per shadow and that an exchange never meets a line
that is still landing from the RAM.

The context stores are listed in the following table.

===========  ================================  ======  =========  ===========
Filter       Contents                          Bits    Words      RAM
===========  ================================  ======  =========  ===========
half-band    17 samples, 112 flags, count      663     1          16 x 663
compensator  8 samples                         256     1          16 x 256
RRC          126 samples                       4032    4          64 x 1008
===========  ================================  ======  =========  ===========

Every store and load carries the generation. A store whose generation is no
longer current, or that meets a restart of its carrier in the same clock, is
not written. The generation test of a store is taken at the swap that starts
it and cleared by a restart of the carrier, and a restart in the store clock
is tested directly. This gives the result of a test at each word, because a
generation changes only with a restart, in its clock or the next one. Each store has a valid bit per carrier, set by the last word of
a current store and cleared by a restart (the clear wins). A load of a
carrier whose bit is clear returns the zero context, so a restart takes
effect in one clock without a RAM walk. With the burst schedule above the RRC
line is exchanged 15 clocks after the first issue, stored in 4 clocks and
reloaded in 6, well inside the 32 clocks of a burst.

5 Filters
=========

All three filters are direct form with symmetric taps folded before the
multipliers. The multiplies (17-bit folded sample by 16-bit tap) have a stage
of their own and are followed by an adder tree with one level per stage in
40-bit arithmetic (six levels in the RRC). Each filter output is rounded half up (add half an LSB,
shift right arithmetically) and saturated to 16 bits. The filters are listed
in the following table.

============  =====  ======  ==========  ===========  ========  ===========
Filter        Taps   Rate    Tap format  Shift        Gain      Multipliers
============  =====  ======  ==========  ===========  ========  ===========
half-band     19     2 in    Q1.15       15           DC 1      10
compensator   9      1 in    Q2.14       14           DC 1      10
RRC, search   127    1 in    Q1.15       15           DC 1      128
============  =====  ======  ==========  ===========  ========  ===========

The half-band filter takes both samples of a pair, with the newer sample
(sample 1) in the newest slot, so output m uses pairs m-9 to m. Its centre tap
is one half and its other even-offset taps are zero, so it has five distinct
taps. The compensator set is chosen by the class of R. Both have a DC gain of
exactly one (their taps sum to 2^15 and 2^14). The RRC taps are normalized
before quantization so that the DC gain is one, which is also the gain at the
symbol centre for a transmitter with a unit-energy RRC pulse, so a symbol of
amplitude A leaves with amplitude A. The search filter has the same DC gain.
The RRC delay line holds 127 samples. A 63-tap filter (the RRC at roll-off
0.10 to 0.35 and every search filter) is centred in it with its 32 outer
taps on each side at zero, so every filter has a group delay of 63 output
samples.

The tables are written by ``tools/gen_filter_tables.py`` into
``rtl/filter/sir_fe_tables.vh``. The half-band and compensator taps are given
in the following table (h[0] to the centre tap, the rest is mirrored).

=================  ===========================================================
Set                Taps
=================  ===========================================================
half-band          130 0 -451 0 1176 0 -2844 0 10181 16384
comp R = 2         -6 -15 150 -950 18026
comp R = 3         -3 -27 198 -1162 18372
comp R = 4 to 7    -2 -33 225 -1277 18558
comp R >= 8        -2 -36 237 -1329 18644
=================  ===========================================================

The half-band filter is equiripple with its passband to 0.169 cycles per
input sample (the RRC band edge at roll-off 0.35 and 2 samples per symbol).
It deviates by at most 0.022 dB there and rejects at least 52 dB from 0.331 to
0.5, which is where a neighbour 20 dB stronger folds back onto the band. The
compensator is a least-squares fit to the inverse of the CIC droop (four
stages) and the half-band response over its class. The residual droop to
0.3375 cycles per output sample is at most 0.034, 0.035, 0.063 and 0.042 dB
for the four classes.

6 Matched Filter Coefficients
=============================

The RRC length is chosen per roll-off against the case of a neighbour 20 dB
stronger whose spectrum starts at the band edge. At roll-off 0.05 the
transition band is 5% of the symbol rate, and a 63-tap filter cannot reject
such a neighbour. Its loss, computed as in the second table below, reaches
0.176, 0.494 and 1.120 dB at 2, 2.5 and 3 samples per symbol. The RRC
therefore has 127 taps at roll-off 0.05 and 63 taps at 0.10, 0.20 and 0.35,
where 63 taps already stay below 0.1 dB. The RRC stage is built for 127 taps
at one output per clock (sections 5 and 9), so the longer filter costs
neither throughput nor a plan rule. Limiting roll-off 0.05 to the low end of
the samples-per-symbol range was not chosen, because it would leave some
symbol rates without a valid ratio (40 Msym/s, for example, is reached only
with R = 2 at 2.66 samples per symbol).

The taps depend on the roll-off and on the exact samples per symbol. The
tables hold the 64 distinct taps (h[0] to the centre tap h[63]) for each
roll-off on a grid of 17 points, sps = 2 + g/16 for g = 0 to 16, with a
Kaiser window of beta 2.0 (roll-off 0.05, 0.10, 0.20) or 3.0 (0.35). In the
sets of 63 taps, h[0] to h[31] are zero. At every restart the engine forms
the taps of the carrier by linear interpolation, with g = SPSFRAC[7:4] and
f = SPSFRAC[3:0]:

  tap[u] = T[g][u] + (((T[g+1][u] - T[g][u]) * f + 8) >>> 4)

where ``>>>`` is an arithmetic shift. Word (r*2 + s)*17 + g of
``SIR_FE_RRC_ROM`` holds T[g] for roll-off code r and set s (0 for the RRC, 1
for the search filter), with tap u (u = 63 is the centre) in bits 16u+15 to
16u. The half-band and compensator constants use the same packing. The RRC
set and the search set are both formed and kept in a coefficient store
(``sir_ram_1r1w`` of 32 words of 1024 bits). Forming one carrier takes 26
clocks with eight small interpolation multipliers. Restarts are queued,
lowest carrier first, and a carrier is not scheduled before its sets are
stored. The store of a set is tested for a current generation by the same
rule as a context store (section 4). The test is taken in the clock that
latches the settings, one clock after the pick, and a restart of the carrier
from the pick to the last write leaves it unscheduled until it is formed
again. The former keeps no generation, because a restart after the pick
marks the carrier pending again. The set used by a burst is loaded into a
shadow register of the coefficient store, which also holds the active set.
The RRC stage finds the switch one clock ahead, from the window stage of its
fold, and a select in front of the multipliers takes the shadow set in the
multiply stage of the first sample of the burst. The store forms the swap
from that select and the engine step.

The grid is the coarsest power-of-two grid whose interpolation mismatch
costs at most half of the 0.05 dB allowance. The mismatch loss is the
difference in 8PSK SNR loss at BER 1e-3 (Es/N0 = 14.78 dB, ISI treated as
Gaussian noise, best sampling phase) between interpolated and exact taps,
taken midway between grid points, where it is largest. The generator gives
the figures in the following table.

==============  ========  ========  ========  ========
Grid intervals  0.05      0.10      0.20      0.35
==============  ========  ========  ========  ========
4               0.402     0.102     0.017     0.004
8               0.062     0.015     0.002     0.001
16 (used)       0.008     0.003     0.000     0.000
==============  ========  ========  ========  ========

The losses of the quantized grid tables themselves (truncation, window,
quantization, at the best phase) and the interference from a neighbour
20 dB stronger whose spectrum starts at the band edge are given in the
following table in dB. The total treats the interference as noise at
Es/N0 = 14.78 dB.

=========  =====  =====  ============  ==============  ==========
Roll-off   Taps   sps    ISI + noise   Neighbour ISR   Total
=========  =====  =====  ============  ==============  ==========
0.05       127    2.00   0.002         -42.3           0.010
0.05       127    2.50   0.004         -38.5           0.023
0.05       127    3.00   0.008         -34.9           0.051
0.10       63     2.00   0.004         -39.8           0.018
0.10       63     3.00   0.017         -32.8           0.085
0.20       63     3.00   0.002         -41.9           0.011
0.35       63     3.00   0.001         -49.6           0.003
=========  =====  =====  ============  ==============  ==========

The engine stays at or below 0.085 dB in every case, and at or below
0.051 dB at roll-off 0.05. With a carrier spacing of 1.2 symbol rates the
total at roll-off 0.05 is 0.003, 0.006 and 0.014 dB at 2, 2.5 and 3 samples
per symbol. Every figure of this section, the 63-tap figures at roll-off
0.05 included, is printed by ``tools/gen_filter_tables.py --report``, which
also writes the tables (it needs NumPy and SciPy).

7 Search Filter
===============

The search filter replaces the RRC in the bursts for which the carrier's
mode selects it (section 3). It has 63 taps, centred in the RRC delay line,
and is interpolated on the same grid as the RRC. The search filter uses the
same delay line, so a switch between the two filters needs no context
change.

At roll-offs 0.10 to 0.35 it is a Kaiser-windowed (beta 5.0) lowpass with
its passband edge at (0.5(1+a) + 0.1) symbol rates, that is the roll-off
plus 10% of the symbol rate on each side, and its cutoff 0.06 symbol rates
higher. The passband deviation is at most 0.02 dB at 2 samples per symbol
and 0.28 dB at 3. Interpolation changes the passband response by at most
0.073 dB against exact taps. At roll-off 0.35 and 2 samples per symbol the
half-band filter attenuates the outer edge of the search band by 0.41 dB.

At roll-off 0.05 the search filter is the RRC of roll-off 0.35 (the taps of
that roll-off's RRC set). Its passband still holds both band edges of a
carrier offset by 10% of its symbol rate, attenuated, so the timing loop
has a timing signal. Its noise bandwidth is one symbol rate, and it passes
less of a neighbour whose band starts at the carrier's band edge than the
lowpass of the other roll-offs would. The generator gives the figures of
both in the following table at 2 samples per symbol. At 2.5 and 3 samples
per symbol the RRC's figures differ by at most 0.012 dB and the lowpass's
by at most 0.3 dB. The gains are those at the upper band edge of a carrier
offset by +10% (0.575 and 0.625 symbol rates), and the loss and the
neighbour ISR are taken as in section 6.

==================  =========  =========  ==========  ===========  ===========
Filter at 0.05      Gain at    Gain at    Noise       ISI + noise  Neighbour
                    0.575      0.625      bandwidth   loss         ISR
==================  =========  =========  ==========  ===========  ===========
RRC 0.35 (used)     -7.3 dB    -13.1 dB   0.998       0.580 dB     4.3 dB
lowpass (0.625)     0.0 dB     0.0 dB     1.345       1.569 dB     13.9 dB
==================  =========  =========  ==========  ===========  ===========

8 Tags
======

The output tag carries the carrier, the generation, ``sat`` and ``retune``.
The other tag bits are zero. ``retune`` is set on exactly the output whose
newest pair carried the retune marker. Pairs that follow the marker reach
the RRC centre 63 outputs later, and they fill every tap of the three
filters 111 outputs later at roll-offs 0.10 to 0.35 and 143 outputs later
at roll-off 0.05.

Output m depends on pairs m-111 to m-32 through the half-band filter, the
compensator and the central 63 RRC taps. At roll-off 0.05 it also depends
on pairs m-143 to m-112 and m-31 to m through the outer RRC taps, which hold
less than 0.1% of that filter's energy. The saturation flags of the last 112
pairs are kept per carrier, and ``sat`` is set on an output when

  count * 256 > SATTH * 80

where count is the number of flagged pairs among pairs m-111 to m-32. One
isolated clipped pair is a share of 1.25%, so any SATTH of 4 or more ignores
it, while SATTH = 16 (6.25%) sets ``sat`` once 6 of the 80 pairs are
flagged. At R = 128 (1.66 M pairs per second) a 5 us
clipping burst covers 8 pairs.

9 Output and Timing
===================

The output stage holds its sample while ``fe_ready`` is low, and the whole
pipeline, including the buffer read, holds with it, so nothing is lost. A
sample whose generation is stale or whose carrier restarts in that clock is
not loaded into the output register. A sample already presented is kept
until it is taken.

The latencies are listed in the following table, counted from the clock of
the ``fe_start`` pulse (which is the clock of the first issue), without
``fe_ready`` holds.

===================================  =======
Event                                Clocks
===================================  =======
half-band delay-line exchange        1
compensator delay-line exchange      8
RRC delay-line exchange              15
RRC coefficient switch               17
first output (``fe_valid``)          26
===================================  =======

At the plan limit of 400 MS/s (0.94 pairs per clock) the engine is busy 94%
of the clocks. Each burst spends 32 clocks, a carrier switch costs none, and
each ``fe_ready`` hold costs one clock. A carrier that becomes eligible
while no burst is prepared reaches its first issue up to 7 clocks later (4
in the selector, 2 to prepare and start, 1 to issue), and these clocks count
as busy clocks without output. With holds on fewer than 5% of the clocks the
128-pair regions never fill for an accepted plan.

The 127-tap delay line keeps this capacity. The RRC stage multiplies all 64
folded pairs of a sample in one clock, and its adder tree has one more level
than a 63-tap stage would need, which adds one clock of latency but no issue
slot. The 126-sample line is stored and loaded in four RAM words of 1008
bits, as many words as a 62-sample line, so the RRC shadow still passes its
line on within the 12 issued pairs of the start rule (section 3). The RRC
and search sets of 64 taps are formed in 26 clocks and switched in the
multiply stage of a burst's first sample, so a change of carrier,
generation or filter choice still costs no clock.

The capacity measured by ``make unit-filter`` is listed in the following
table. Busy clocks are counted as in section 12, and clocks held by
``fe_ready`` are not counted.

======================  =========================================  ==========
Case                    Measured                                   Capacity
======================  =========================================  ==========
plan limit              9,448 outputs in 9,566 unheld busy clocks  0.9877
                        over 10,000 clocks at 0.941 pairs per
                        clock with 2% fe_ready holds, largest
                        region fill 79 pairs
carrier switches        600 clocks with a backlog on 8 carriers,   1.0000
                        every other one on the search filter, a
                        pair issued in every clock
search filter switches  200 clocks of one carrier whose filter     1.0000
                        choice changes at every burst, a pair
                        issued in every clock
======================  =========================================  ==========

At the plan limit the 118 busy clocks without output fall between a carrier
becoming eligible and its first issue, when no burst had been prepared
before the running one ended. No burst that was prepared in time waits for a
context or a coefficient set.

10 Resources
============

The engine has 148 filter multipliers (17 by 16 bits), 128 of them in the
RRC stage, and eight small interpolation multipliers (17 by 5 bits). The RAMs are listed in the
following table.

=====================  ============  ==========
RAM                    Words x bits  kbit
=====================  ============  ==========
input buffer           2048 x 66     135.2
half-band context      16 x 663      10.6
compensator context    16 x 256      4.1
RRC context            64 x 1008     64.5
coefficient store      32 x 1024     32.8
=====================  ============  ==========

The grid tables are a constant of 136 words of 1024 bits, read once per
formation step. Bits 511 to 0 (taps h[0] to h[31]) are zero in every word
but the 17 words of the roll-off 0.05 RRC.

11 Verification
===============

The engine has its own testbench (``make unit-filter``). Its reference model
is written from this specification: a per-carrier integer model of the three
filters, the rounding and saturation, the tap interpolation, the saturation
share and the retune rule, fed with the pairs that the acceptance rule of
section 2 admits. A model of the mode rule of section 3 gives the filter set
of every burst. It takes the burst index from the ``fe_start`` pulses and
the clock of each decision from the scheduler's decision strobe. Outputs are checked bit-exactly in order per carrier
against the model's output for that set, so a burst on the wrong set or
with a set change inside it fails. The bound checkers assert the output
handshake, the fullest-carrier rule, the shadow protocol, the start without
a gap of a burst prepared in time (section 3), the buffer pointers and the
absence of overflow of a carrier within the plan outside its restart window
(section 2), and that a pair on the cic bus in its carrier's restart clock is
not written. For the filter choice they keep their own copy of the mode
rule and assert that every decision takes the choice it gives and comes at
least 7 clocks after the carrier's last ``fe_start`` pulse, that a started
burst keeps it, that all samples of a burst reach the RRC multiply stage
with one choice and that a set switched in there is the one of the sample's
carrier, generation and choice.

The test phases are listed in the following table.

==================  ==========================================================
Phase               Content
==================  ==========================================================
single carrier      one carrier, search filter switched on and off by mode
                    events
interleaved         16 carriers, every roll-off, ratio class and search set,
                    sps on and midway between grid points, acq_room drops
plan limit          3 carriers at R = 2 and 13 at R = 34 (0.941 pairs per
                    clock), all in phase, 2% fe_ready holds, throughput
                    measured over 10,000 clocks, then restarts of a
                    prepared carrier (3), in the clock of a burst's first
                    issue (4), in mid-burst (6) and in the clock of a pair
                    of the carrier on the cic bus (6), with the generation
                    changing with the pulse or one clock after it
overflow            one carrier held by acq_room inside its restart window,
                    148 pairs sent, exactly 20 overflows reported, then
                    drained and resumed
isolation           one carrier alone, then the same input with 15 others at
                    the plan limit, outputs compared bit for bit
random              random settings and rates, 40 random events (restart,
                    filter choice, acq_room drop), holds of 1 to 3 clocks
reset in traffic    reset asserted under traffic from 8 carriers, a pair in
                    the first clock after it, then restarts and traffic
one carrier         back-to-back bursts of one carrier, one pair per clock
carrier switches    8 carriers with a backlog of two bursts each, every
                    other one on the search filter, 600 clocks in which
                    every clock must issue a pair
search filter       one carrier whose filter choice changes at every burst
switches            (200 clocks), then two carriers with changes every 37
                    clocks (300 clocks), every clock must issue a pair
bursts after        8 carriers with a backlog, a restarted carrier joining
restarts            them and two restarts that cut running bursts after
                    about 20 and 13 pairs, 900 clocks with exactly two
                    clocks without an issued pair (the restart pulses)
mode events         the search filter from burst 5 to burst 8 by two events
                    sent ahead, a late event naming a burst three back, an
                    event of a stale generation after a pending one, a
                    pending event over four restarts that bring the
                    generation back, and events of two carriers back to
                    back, one replacing its pending event, each checked
                    against the burst indices it names
search response     the search set of roll-off 0.05 at every grid point,
                    from DC to 0.8 symbol rates in steps of 0.025, within
                    0.06 of the amplitude of an RRC of roll-off 0.35
==================  ==========================================================

Every phase ends by draining and checking that each carrier has produced one
output for every pair of its complete bursts. The run on the fixed seed
takes about 170,000 clocks and makes about 634,000 checks with no failure.
The same testbench passes with the seeds 1 to 5, 11 and 99.

12 Probe
========

The engine's bound checkers count, when the simulation is given the plusarg
``+sir_probe``, the busy clocks and the outputs of the engine and the
deepest fill of every input-buffer region since reset. At the end of the
simulation they print one line for the engine and one line per carrier:

::

  SIR_PROBE engine busy_clocks=<n> outputs=<n> outputs_per_busy_clock=<x.xxxx>
  SIR_PROBE inbuf carrier=<k> deepest=<n> size=128

A busy clock is a clock in which a burst runs or is prepared or a carrier is
eligible (section 3), and in which the output is not held by ``fe_ready``.
An output is a transfer on the fe bus. The top-level testbench passes its
plusargs to every model it builds, so the probe works in the unit and the
top-level testbenches alike.
