==============================
Sirsa-DEMOD Microarchitecture
==============================

1 Data Path
===========

The block runs on one clock (``clk``, 425 MHz). The mixer bank and the CIC
bank process every valid input sample in 16 parallel lanes and never stall.
From the CIC bank on, one shared pipeline carries the samples and symbols of
all carriers, each item tagged with its carrier. The units and the buses
between them are fixed by ``rtl/sir_demod.v``, and every width, tag field,
state code and settings field is a localparam of ``rtl/common/sir_defs.vh``.

::

  sample bus -> mixer bank -> CIC bank -> filter engine -> timing recovery
    -> acq_ctrl (symbol queue, issue) -> equalizer -> frame sync -> carrier recovery
    -> demapper -> output buffer -> AXI4-Stream
  frame sync <-> header decoder, frame sync -> acq_ctrl (barrier, events)
  frame sync, carrier recovery, acq_ctrl -> mixer bank (NCO steering)
  carrier recovery -> equalizer (phase for DD-LMS), -> frame sync (tracked frequency)

2 Number Formats
================

The formats used on the buses are listed in the following table. All samples
are two's complement.

================  ======  ===================================================
Quantity          Bits    Format
================  ======  ===================================================
Input sample      12      signed integer, full scale 2047
Mixer output      12      signed, rounded and saturated, same scale as input
CIC output        16      signed, after the per-carrier shift, round, saturate
Engine output     16      signed
T/2 sample        16      signed, same scale as the engine output
Symbol            16      signed Q3.12 at the equalizer output, unit 4096
Phase             16      unsigned, 65536 is one cycle
Frequency         20      signed, units of 2^-20 cycles per symbol
NCO word          32      unsigned, 2^32 is one cycle per input sample
Timing step       26      U2.24, nominal value two over engine samples per symbol
Noise variance    16      unsigned, 65536 is the squared unit symbol
LLR               6       signed, -31 to +31, never zero
================  ======  ===================================================

Every unit uses the pi/2-BPSK mapping of the interface specification,
(1-2b) exp(j pi/4) j^(n mod 2), with n counted from 0 at the start of each part
of the frame. Bit 0 of the symbol index carried on the buses is that parity.

3 Tags
======

Every item after the CIC bank carries a tag of ``SIR_TAG_W`` bits. The fields
are listed in the following table.

==========  ======  =========================================================
Field       Bits    Meaning
==========  ======  =========================================================
car         3:0     carrier index
gen         5:4     carrier generation at the time the item was produced
sat         6       saturation seen in the item's span (see section 7)
retune      7       the item follows a frame-sync retune or a steering clear
ontime      8       T/2 stream only: 1 on-time sample, 0 midpoint sample
first       9       first data symbol of a frame (frame sync onwards)
seq         21:10   per-carrier symbol sequence number, assigned at issue
==========  ======  =========================================================

A unit drops every input item whose ``gen`` differs from ``rf_gen`` of its
carrier. Every context entry stores its generation, and a stale write-back,
pointer update or steering write is dropped.

4 Buses Between Units
=====================

Each bus is a set of nets named ``<unit>_<bus>_*`` in ``sir_demod.v``. Buses
without a ready signal never stall, and the producer guarantees the rate
stated here. The buses are listed in the following table.

=====================  ==================  =================================================================
Bus                    From, to            Contract
=====================  ==================  =================================================================
rf_cfg                 regfile, all        active settings, ``SIR_CFG_W`` bits per carrier, carrier k at
                                           bits ``k*SIR_CFG_W`` upward. Changes only at a restart of k.
rf_gen                 regfile, all        current generation of every carrier
rf_restart             regfile, all        one-clock pulse with the carrier. Every unit clears that
                                           carrier's context in the same clock. A clear wins over a
                                           write to the same context in that clock.
rf_steer_en            regfile, mixer,     global NCO steering enable. While low, retunes, offloads and
                       fs, cr              steering clears are ignored by the mixer bank.
mix                    mixer, CIC          ``mix_valid`` once per valid input sample, all 16 lanes at once
cic                    CIC, engine         one pair of consecutive CIC outputs of one carrier per clock at
                                           most. ``cic_data`` is {q1, i1, q0, i0}, sample 0 older. The
                                           tag holds car, gen, sat and retune ORed over both windows.
fe                     engine, timing      one sample per clock with ``fe_ready``. ``fe_last`` marks the
                                           last output of a burst.
fe_start               engine, acq_ctrl    pulse when a burst of a carrier starts. It was allowed by
                                           ``acq_room``.
acq_room               acq_ctrl, engine    per carrier: the symbol queue has room for
                                           ``SIR_BURST_SYMS`` more symbols than all bursts in flight.
tim                    timing, acq_ctrl    one T/2 sample per clock at most, midpoint then on-time.
tim_bend               timing, acq_ctrl    pulse when the last input of a burst has been consumed, so its
                                           room reservation can be released.
iss                    acq_ctrl, eq        one symbol pair (midpoint, on-time) every two clocks at most,
                                           one per carrier every 8 clocks at most, with ``seq`` set.
eq                     eq, fs              one symbol per issued symbol. The output with ``seq`` s is
                                           centred on input symbol s, so it leaves after the input
                                           with ``seq`` s + ``SIR_EQ_LOOKAHEAD`` has been issued.
fs                     fs, cr              the equalizer output with its kind, index in the part, the
                                           frame's modulation, ``first`` in the tag, ``fs_last`` on the
                                           last data symbol, ``fs_discard`` for a frame whose header
                                           failed, and the phase and frequency that carrier recovery
                                           loads at the first data symbol (valid only with ``first``).
fs_bar, fs_rel         fs, acq_ctrl        barrier set: issue of carrier k stops before the symbol
                                           with ``seq`` = ``fs_bar_seq``. Release lifts it.
fs_evt                 fs, acq_ctrl, rf    one-hot or multi-hot ``SIR_FSE_*`` events of one carrier
fs_ret                 fs, mixer           frequency retune, added to the steering offset, in NCO units
fs_nv                  fs, demapper        header noise variance measured after decoding
hd_in                  fs, header dec      36 hard bits, bit i is codeword coefficient c_i, so header
                                           symbol n carries bit 35-n. One header per clock at most.
hd_out                 header dec, fs,     result in input order, fixed latency: ok, 18 header bits
                       ob, rf              (c_35 to c_18), correction count, corrected codeword
cr                     cr, demapper        derotated symbol with the annotations of ``fs``, ``cr_slip``
                                           (a slip in this frame or one carried over) and ``cr_lost``
cr_fb                  cr, eq              per processed symbol: phase used to derotate it, whether it was
                                           decided in decision-directed mode, and the modulation
cr_freq, cr_lock       cr, fs, acq_ctrl    tracked frequency and PLL lock, per carrier
cr_off                 cr, mixer           frequency offload, added to the steering offset, NCO units
acq_clr                acq_ctrl, mixer     steering offset of the carrier set to zero, marked as a retune
dm                     demapper, ob        one data symbol of a kept frame: up to three LLRs, first LLR in
                                           bits 5:0, count in ``dm_nllr``, frame flags
counter events         units, rf           ``*_valid`` pulse with the carrier, one count each
=====================  ==================  =================================================================

5 Timing Contracts
==================

The following table lists the clock-level rules that neighbouring units rely
on. Each is checked by an assertion in the consumer's bound checker where it
can be.

=====================  ===================================================================
Point                  Rule
=====================  ===================================================================
Restart                ``rf_restart_valid``, the new ``rf_gen`` and the new ``rf_cfg`` of
                       the carrier change on the same clock edge. An item of the
                       carrier on a bus between units in that clock can carry the old
                       generation, because unit outputs are registers. Every receiver
                       drops it at its input, before it is counted or used.
acq_room               Registered. It reflects a burst start two clocks after
                       ``fe_start`` and a burst end three clocks after ``tim_bend``. The
                       engine needs it by the fourth clock after ``fe_start``.
tim_bend               Pulses when the last input of a burst reaches the timing output,
                       14 clocks after the input was accepted (15 if it doubled).
fe_ready               A register output of timing recovery. It is low for exactly one
                       clock after a doubled input and low in reset.
fs_bar                 Takes effect at issue from the second clock after the pulse. The
                       barrier ``seq`` must not have been issued by then.
hd_out                 Fixed latency of 8 clocks from ``hd_in``, one header per clock.
fs_nv                  Applied by the demapper at the carrier's next symbol with the
                       ``first`` tag bit, so it is sent before that symbol arrives.
eq to cr_fb            At most 24 clocks from ``eq_valid`` of symbol s to ``cr_fb_valid``
                       of s, so the record is present when the equalizer processes
                       s + ``SIR_FB_DELAY``.
cr_fb_phase            For a pi/2-BPSK symbol of odd index it includes the quarter turn
                       of the pi/2 rotation.
fs                     Fixed latency of 10 clocks from ``eq``. ``fs_mod`` is the frame's
                       modulation on data symbols and 0 on every other kind. The
                       ``first`` bit and the load values appear only in frames whose
                       header decoded. ``fs_load_phase`` refers to the SOF
                       constellation, SOF symbol n being (1-2b) exp(j pi/4) j^(n mod 2)
                       exp(j theta). ``fs_discard`` covers the data and pilots of frames
                       detected in search, and everything from a lost header's first
                       data symbol to the next SOF.
fs_evt                 Multi-hot. SOF_MISS and LOCK_LOST can come together, and queued
                       events of one carrier merge. Events and releases leave within 17
                       clocks of their cause.
dm to ob               ``dm_valid`` is never high in two consecutive clocks, and the
                       header result of a frame reaches the output buffer at least one
                       clock before the frame's first data symbol.
=====================  ===================================================================

6 Recursions and Determinism
============================

The issue rule gives every carrier at least 8 clocks between two symbols, so a
per-carrier recursion in the back end closes within 8 clocks or uses a fixed
delay. The equalizer applies the carrier-recovery feedback of symbol
``seq - SIR_FB_DELAY`` when it processes symbol ``seq``. While steering is
disabled, every carrier's output is a bit-exact function of its own input
samples and its own settings.

6.1 Mode Events
---------------

No unit ahead of the symbol queue (mixer, CIC, filter engine, timing
recovery) reads a per-carrier state set behind the queue as a live level.
How many of a carrier's symbols pass the queue before such a level changes
depends on the other carriers' traffic, so a live read would make a
carrier's output depend on its neighbours. A mode decided behind the queue
is sent instead as an event that carries the carrier's own symbol index
``n + SIR_MODE_DELAY``, where ``n`` is the ``seq`` of the symbol whose
processing caused the decision. Three receivers use it:

* ``acq_mode_*`` from ``sir_acq_ctrl`` to ``sir_timing``. The timing unit
  counts its on-time outputs of the carrier since the restart (the ``seq``
  that the issue logic gives the same symbols) and applies the event when
  its count reaches the index.
* ``tim_mode_*`` from ``sir_timing`` to ``sir_filter_engine``. When an
  applied event changes the carrier's wide bit, the timing unit sends it
  with a burst index, the carrier's bursts whose ``fe_last`` it has seen
  since the restart plus ``SIR_MODE_BURSTS``, modulo 256. The engine counts
  the carrier's started bursts and uses the new filter from that burst on.
* ``acq_mode_*`` from ``sir_acq_ctrl`` to ``sir_carrier_rec``. Carrier
  recovery sits behind the queue, but the state it reads changes while
  symbols of the carrier are in flight, so it takes its gear and its found
  flag from the same events and applies them at the symbol whose tag
  ``seq`` reaches the index (carrier recovery specification, section 9.1).

``SIR_MODE_DELAY`` is 256 symbols. When the event for symbol ``n`` reaches
the timing unit, the unit has produced at most the carrier's symbols still
in its queue region (128 pairs), those of a burst in flight between the
engine and the queue (``SIR_BURST_SYMS``, 18) and the few issued while the
decision passes the back-end pipeline (within about 40 clocks, at most 5
symbols at one symbol per 8 clocks), so at most about 151 symbols past
``n``. A header result counts from the frame's first data symbol, and the
header wait holds issue there, so it is bounded by the same queue region.
The index is therefore always ahead of the timing unit's count, and an
event applies at exactly its index whatever the other carriers do.

``SIR_MODE_BURSTS`` is 4 because the engine starts at most three bursts of
a carrier that have not yet ended at the timing output (one running, one
prepared and one being decided, acquisition specification, section 3.3).
The burst named by the relay has therefore not started when the relay
arrives. Both indices are compared modulo their range with a half-range
window. An event whose index has already passed applies at once, at the
receiver's next symbol or burst of that carrier, and a restart clears a
pending event and returns the carrier to its restart mode (acquisition
gear, matched filter).

The timing unit and carrier recovery receive their events through one module,
``sir_mode_pending``, which holds a pending event (index and mode bits) and
the applied mode bits of every carrier. It takes an event only for the
carrier's current generation and never in the clock of that carrier's
restart. A newer event replaces the pending one. If it arrives in the clock
in which the pending one applies, the pending one is applied and the newer
one is kept pending. Its parameters are ``BITS_W``, the number of mode bits
the unit keeps (``WIDE`` and ``TRACK`` in the timing unit, ``CR_TRACK`` and
``FOUND`` in carrier recovery), ``INDEX_W``, the width of the index
(``SIR_SEQ_W`` in both), and ``DROP_SAME``. With ``DROP_SAME`` set, as in
carrier recovery, an event that leaves the kept bits as they will be
(pending, or else applied) is dropped, so that an event changing only another
unit's bits cannot push back a pending change. The symbol index is the
on-time count in the timing unit and the tag ``seq`` in carrier recovery. The
filter engine keeps its own receiver (``sir_fe_mode``), because it presents
the filter choice of every carrier at once and checks the generation of a
pending event again when the event is due.

7 Saturation
============

The ADC flag and mixer overflow are ORed over each CIC window, and a CIC pair
is flagged when either of its windows is. The filter engine counts the flagged
pairs among the 80 pairs of its filter span and sets the ``sat`` tag bit while
their share exceeds the carrier's ``SATTH`` setting (U0.8), so an isolated
clipped sample does not freeze a slow carrier. A symbol with
``sat`` set freezes that carrier's loops and skips its data-aided updates.

8 Output Buffer
===============

The output buffer (``sir_out_buf``) packs the demapper's LLRs into beats in
``sir_ob_pack``, stores them in pages of one 2048 x 64 RAM and serves the
carriers round robin on the stream. Page chains, queue pointers and credits
are flops. The per-frame fields sit in a pool of 64 descriptors
(``sir_ob_desc``), one per page in count, chained per carrier in frame order.

8.1 Storage
-----------

The beat word and the descriptor are listed in the following tables.

==========  =====  ===================================================
Word bits   Width  Contents
==========  =====  ===================================================
59:0        60     ten LLRs, as in ``tdata``
60          1      last beat of the frame
61          1      ``sat`` up to this beat
62          1      ``slip`` up to this beat
63          1      ``lostlock`` up to this beat
==========  =====  ===================================================

The descriptor holds the fields that are constant over a frame.

===========  =====  =============================================
Field        Width  Written
===========  =====  =============================================
header       18     with the frame's first beat
ncorr        2      with the frame's first beat
last nllr    4      with the frame's last beat
next         6      when the carrier's next frame takes a descriptor
===========  =====  =============================================

Every beat but the last of a frame carries ten LLRs (an assertion checks it
at the write), so ``nllr`` is 10 on those beats and the descriptor's count on
the last. The frame-start flag is not stored. The read side keeps a
per-carrier flag that is set by a frame's last beat, its terminator, a
restart or a reset, and the next beat of that carrier starts a frame.
Descriptors are taken from the lowest free entry of a 64-bit free map. A
restart frees every descriptor whose owner is the restarted carrier in the
same clock, and a beat then in the output register keeps its registered
fields.

8.2 Pipeline
------------

The write of a beat is registered once (``wr_*_s1``), so the RAM's address,
enable and data come straight from flops. The read side is three stages. The
round-robin grant and the carrier's page and offset are registered in the
read stage (``rd_*_s1``), which drives the RAM. The RAM's registered output
forms the output register together with the descriptor fields and the
frame-start flag, which are registered beside it. The port register
(``axis_*_q``) takes the beat from there, so every stream output comes from
a flop. The RAM's read mux leaves too little of the cycle for the port
budget of the layout runs. Each stage advances when the stage after it is
empty or moves, so the stream still moves one beat per clock. A stored beat
becomes visible to the read side while it sits in the write register, and
the RAM takes it at the end of that clock. The read stage reads it one clock
later at the earliest, so the read needs no bypass.

Two hazards of the extra read stage are handled as follows:

- A page whose last beat has been issued returns to the free list when that
  beat leaves the read stage, so the page cannot be written again before the
  RAM has read it. Until then it is held by neither a carrier nor the free
  list, and the page checks count it separately.
- When the beat in the output register ends a frame and the next beat of
  the same carrier leaves the read stage in the same clock, the frame-start
  flag and the descriptor are taken from the beat in the output register
  (the descriptor chain's next entry) rather than from the per-carrier
  state.

A beat that leaves the output register is committed. Frame state and
descriptor release are updated at that move, one clock before the beat can
be on the stream. ``FRAMES`` counts a frame when its last beat is accepted
at the port. A beat of a restarted carrier in
the read stage is dropped there, and its page returns. A beat in the output
register and one in the port register complete. A terminator issued for a
restart is marked, so its acceptance releases no descriptor of the new
generation.

8.3 Held Tail
-------------

``sir_ob_pack`` flags the last beat of a frame that ends in a straddled 8PSK
symbol (``beat_tail``). When that beat needs a page that the carrier's credit
or the free list cannot give, it is held instead of cutting the frame, by
the rule of the interface specification, section 7.2. Each carrier has a
hold flag and a register for the held beat's two LLRs, its LLR count and
its ``sat``, ``slip`` and ``lostlock`` flags. The frame stays open on the
write side while its tail is held.

While the free list is not empty, the highest-numbered carrier whose tail
is held and whose page count is below its credit is picked and registered
each clock. The held beat of the registered carrier is written, as the
frame's last beat, in a clock in which the assembly offers no beat, and its
hold flag is then cleared. A restart of the carrier clears the flag. A new
beat of a carrier with a held tail is taken only as a frame start. It
closes the held frame with a terminator and is itself dropped whole.

9 Register File Storage
=======================

The shadow settings are kept in a 16 x 320-bit RAM (``sir_ram_1r1w``), one
row per carrier. A transfer reads the row of its carrier in the clock it is
taken, and a restart request reads the row of the restarted carrier. No
other read is made until the transfer ends, so the row stays on the RAM
output for the decode, the plan check and the commit into the active
settings, which are flops. A write merges its word into that row and writes
the row back. The RAM has no reset, so a valid flag per carrier makes a row
that has not been written since reset read as its reset value, which is zero
except for the ``THRESH`` field. Reserved bits are masked on every read.
