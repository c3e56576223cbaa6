=============================================
Sirsa-DEMOD Interface Specification
=============================================

1 Overview
==========

Sirsa-DEMOD demodulates up to 16 PSK carriers from one complex baseband feed.
It takes one sample per clock at 425 MHz, delivers 6-bit LLRs of every carrier
on one 64-bit AXI4-Stream master, and is configured over an APB4 slave. A level
interrupt reports errors. The block has one clock domain (``clk``) and one
active-low asynchronous reset (``rst_n``).

Every carrier has its own settings, generation, counters and output credit.
Settings are written to a shadow set and take effect at a restart of that
carrier, which never disturbs the other carriers.

2 Ports
=======

The ports of ``sir_demod`` are listed in the following table. All ports are
synchronous to the rising edge of ``clk`` except ``rst_n``.

==================  =====  ===  ==================================================
Port                Bits   Dir  Description
==================  =====  ===  ==================================================
``clk``             1      in   clock, 425 MHz
``rst_n``           1      in   asynchronous reset, active low
``smp_valid``       1      in   sample valid
``smp_i``           12     in   in-phase sample, two's complement
``smp_q``           12     in   quadrature sample, two's complement
``smp_sat``         1      in   ADC saturation flag of this sample
``psel``            1      in   APB select
``penable``         1      in   APB enable
``pwrite``          1      in   APB write
``paddr``           12     in   APB byte address
``pwdata``          32     in   APB write data
``pstrb``           4      in   APB byte strobes
``pprot``           3      in   APB protection, ignored
``pready``          1      out  APB ready
``prdata``          32     out  APB read data
``pslverr``         1      out  APB error
``m_axis_tvalid``   1      out  stream valid
``m_axis_tready``   1      in   stream ready
``m_axis_tdata``    64     out  ten LLRs
``m_axis_tdest``    4      out  carrier index
``m_axis_tuser``    32     out  frame flags, header and LLR count
``m_axis_tlast``    1      out  last beat of a frame
``irq``             1      out  interrupt, level, active high
==================  =====  ===  ==================================================

3 Interfaces
============

3.1 Sample Bus
--------------

A sample is taken in every clock in which ``smp_valid`` is high. The bus has no
backpressure and every valid sample is consumed. ``smp_i`` and ``smp_q`` are
two's complement with full scale 2047. ``smp_sat`` marks a sample clipped by
the ADC. It is ORed into the saturation flag of every carrier. A CIC pair of a
carrier is flagged when any sample of its two windows was clipped or saturated
in the mixer, and the loops of that carrier freeze while the share of flagged
pairs among the 80 pairs of the filter span exceeds its ``SATTH`` (U0.8).

3.2 APB4
--------

The slave follows the APB4 protocol with 32-bit data and a 12-bit byte
address. ``paddr[1:0]`` is ignored, so every access is a word access.
``pprot`` is ignored and has no effect on any access. Byte strobes are
honoured on every writable register. A byte whose strobe is low is left
unchanged, and a W1C or command bit in that byte has no effect.

The slave latches the transfer in the first clock of the access phase. The
access timing is listed in the following table, counted in clocks of the
access phase.

===================================  ===========  ===================================
Access                               Wait states  Effect
===================================  ===========  ===================================
Any other access, an unmapped        2            a write takes effect at the end of
address included                                  the second access clock
Read of ``FREQ_OFFSET``              5            takes the loop status snapshot
                                                  (section 5.6)
Restart, accepted or refused         8            plus the guard hold in section 5.5
===================================  ===========  ===================================

``pslverr`` is raised with ``pready`` for an access to an unmapped address and
for a write to a read-only register. Such a write has no effect, and a read of
an unmapped address returns zero. A refused restart also ends with
``pslverr``.

3.3 AXI4-Stream
---------------

The master sends one beat per clock at most. ``m_axis_tvalid`` never depends
on ``m_axis_tready``, and a beat holds ``tdata``, ``tuser``, ``tdest`` and
``tlast`` unchanged while ``tvalid`` is high and ``tready`` is low. Carriers
with stored beats are served round robin, one beat per grant. Beats of one
``tdest`` leave in order, and beats of different ``tdest`` values interleave.
A carrier's frames never mix, and every frame that starts on the stream ends
with a beat that has ``tlast`` set.

The beat carries ten LLRs of one carrier. LLR j of the beat is in
``tdata[6j+5:6j]``, and bits 63:60 are zero. LLRs follow the order of the bits
in the symbols (section 8.5), so an 8PSK symbol can straddle two beats. Every
beat of a frame carries ten LLRs except its last, which carries 1 to 10. LLRs
past the count are zero.

The fields of ``m_axis_tuser`` are listed in the following table.

==========  ======  ===================================================================
Field       Bits    Meaning
==========  ======  ===================================================================
sof         0       first beat of a frame
header      18:1    decoded header bits h17 to h0 (section 8.2), on every data beat
ncorr       20:19   number of bit errors corrected in the header, on every data beat
sat         21      a symbol of this frame up to the last LLR of this beat was saturated
slip        22      a cycle slip was found in this frame up to this beat, or carried over
lostlock    23      carrier recovery lost lock in this frame up to this beat
trunc       24      terminator beat of a truncated frame
nllr        28:25   valid LLRs in this beat, 0 to 10
eqrange     29      equalizer shift past its range in this frame, up to this beat
reserved    31:30   zero
==========  ======  ===================================================================

A symbol is flagged when it carries the equalizer's range tag (Equalizer,
section 4.6) and belongs to the carrier's current generation. ``eqrange`` is
set on the beat that holds the first LLR of the first flagged symbol of a
frame and on every later beat of that frame. It is clear on every other beat,
so a frame without a flagged symbol never carries it, whatever frames of the
same carrier are stored before or after it. A frame cut after its first
flagged symbol keeps the flag on its stored beats.

A terminator beat has ``trunc`` and ``tlast`` set, ``nllr`` zero and all other
``tuser`` and ``tdata`` bits zero. The data path latency from the demapper
output of the symbol that completes a beat to ``tvalid`` of that beat is at
least five clocks.

3.4 Interrupt
-------------

``irq`` is a level, high while any bit of ``INT_STATUS`` is set together with
the same bit of ``INT_ENABLE``. It is registered, so it follows a change of
either register by one clock. An event pulse inside the block raises ``irq``
three clocks later when enabled. A refused restart sets ``REFUSED`` in
``INT_STATUS`` at the edge that ends its last wait state, so ``irq``, when
enabled, rises at the edge that completes the transfer.

4 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the block stays in reset for two clocks after ``rst_n``
rises. The block has one clock domain, so a reset resets all of it. While
reset is held or being released, ``pready`` and ``m_axis_tvalid`` are low and
the sample bus is ignored. Every register returns to its reset value, every
carrier is disabled with generation 0, and the output buffer is emptied.

An APB access whose access phase is present in the first clock after the
release is accepted in that clock. A transfer cut by a reset is lost without a
response, and its write has no effect unless it took effect before the reset.

5 Register Map
==============

5.1 Pages
---------

The address space holds a global page at 0x000 to 0x07F, a loop status block
of 0x20 bytes per carrier at 0x100 + 0x20 x k, and one page of 0x80 bytes per
carrier at 0x800 + 0x80 x k for carrier k. Addresses 0x01C to 0x0FF, 0x300 to
0x7FF and the gaps listed below are unmapped. Access types are RO (read-only),
RW, W1C (write one to clear) and WO (write-only, reads zero).

The global registers are listed in the following table.

=======  ==============  ======  ===========  ==============================================
Offset   Name            Access  Reset        Description
=======  ==============  ======  ===========  ==============================================
0x000    ``ID``          RO      0x5344_0100  block identifier and version 1.0
0x004    ``CTRL``        RW      0x0000_0001  global control
0x008    ``STATUS``      RO      0x0000_0000  lock summary and last plan refusal
0x00C    ``GEN``         RO      0x0000_0000  generation of carrier k in bits 2k+1:2k
0x010    ``INT_STATUS``  W1C     0x0000_0000  interrupt status, one bit per source
0x014    ``INT_ENABLE``  RW      0x0000_0000  interrupt enable, same bits
0x018    ``RESTART``     RW      0x0000_0000  restart command
=======  ==============  ======  ===========  ==============================================

The registers of the page of carrier k are listed in the following table.
Offsets are relative to the page.

=============  ==============  ======  ===========  ========================================
Offset         Name            Access  Reset        Description
=============  ==============  ======  ===========  ========================================
0x000 - 0x024  ``CFG0-9``      RW      see below    shadow settings, word w at 4w
0x028 - 0x04C  ``ACT0-9``      RO      see below    active settings, word w at 0x28 + 4w
0x050          ``CSTATUS``     RO      0            carrier state
0x054          ``STICKY``      W1C     0            sticky event bits of this carrier
0x058          ``CNT_CLR``     WO      0            counter clear, bit i clears counter i
0x05C          ``EQ_RANGE``    RO      0            counter 8, equalizer shifts past the range
0x060 - 0x07C  ``CNT0-7``      RO      0            event counters, counter i at 0x60 + 4i
=============  ==============  ======  ===========  ========================================

Every settings bit of the shadow and the active set resets to 0 except the
``THRESH`` field (word 4, bits 23:16), which resets to 0xC0 (12.0), so
``CFG4`` and ``ACT4`` read 0x00C0_0000 after reset. A carrier's shadow word
that has not been written since reset reads its reset value, and a write with
some byte strobes low keeps the reset value in those bytes.

The loop status registers of carrier k are listed in the following table.
Offsets are relative to 0x100 + 0x20 x k, and offsets 0x14 to 0x1C are
unmapped.

======  =================  ======  ===========  ==============================================
Offset  Name               Access  Reset        Description
======  =================  ======  ===========  ==============================================
0x0     ``FREQ_OFFSET``    RO      0x0000_0000  NCO steering offset, a read takes the snapshot
0x4     ``RATE_CORR``      RO      0x0000_0000  timing loop integrator from the snapshot
0x8     ``NOISE_VAR``      RO      0x0000_4000  noise variance from the snapshot
0xC     ``EQ_MAIN``        RO      0x0000_0003  equalizer main tap from the snapshot
0x10    ``HDR_STATUS``     RO      0x0000_0000  last header result from the snapshot
======  =================  ======  ===========  ==============================================

5.2 Global Fields
-----------------

The fields of the global registers are listed in the following table. Bits
not listed read as zero and ignore writes.

================  =======  ===========================================================
Register          Bits     Field
================  =======  ===========================================================
``CTRL``          0        ``STEER_EN``: NCO steering by frame sync and carrier recovery
``STATUS``        15:0     ``LOCK``: carrier-recovery lock of carrier k in bit k
``STATUS``        19:16    ``REFUSED_CAR``: carrier of the last refused restart
``STATUS``        20       ``REFUSED_RATE``: last refusal exceeded the sample rate
``STATUS``        21       ``REFUSED_CREDIT``: last refusal exceeded the buffer
``STATUS``        22       ``REFUSED_RANGE``: last refusal had a value out of range
``STATUS``        23       ``REFUSED_SYMRATE``: last refusal exceeded the symbol rate
``RESTART``       3:0      ``CAR``: carrier to restart, reads back the last value
``RESTART``       8        ``GO``: write 1 to restart ``CAR``, reads 0
================  =======  ===========================================================

The event bits of ``INT_STATUS``, ``INT_ENABLE`` and the carrier ``STICKY``
register are listed in the following table. ``INT_STATUS`` collects the
events of all carriers and ``STICKY`` those of its own carrier.

=====  ============  =============================================================
Bit    Name          Set by
=====  ============  =============================================================
0      ``REFUSED``   a refused restart
1      ``OVF``       an input-buffer or symbol-queue overflow
2      ``TRUNC``     an output truncation
3      ``LOL``       loss of lock reported by the acquisition controller
4      ``HDR_FAIL``  a header that failed or timed out
5      ``SLIP``      a cycle slip
6      ``SOF_MISS``  an SOF expected by the flywheel and not seen
=====  ============  =============================================================

5.3 Carrier Fields
------------------

The fields of ``CSTATUS`` are listed in the following table.

=====  ==========  ==========================================================================
Bits   Field       Meaning
=====  ==========  ==========================================================================
2:0    ``ACQ``     acquisition state: 0 search, 1 acquire, 2 frame lock, 3 track, 4 hold,
                   5 reacquire
3      ``LOCK``    carrier-recovery lock
5:4    ``GEN``     generation
6      ``GUARD``   restart guard running, a restart of this carrier would be held
=====  ==========  ==========================================================================

The counters are listed in the following table. Every counter is 32 bits,
saturates at 0xFFFF_FFFF and is cleared by writing 1 to its bit of
``CNT_CLR``. Counters 0 to 7 are at 0x60 + 4i and counter 8 at 0x05C. Bit 8
of ``CNT_CLR`` is in byte 1, so its clear needs ``pstrb[1]``, while bits 0 to
7 need ``pstrb[0]``. A restart clears no counter and no ``STICKY`` bit.

=====  ==============  =====================================================================
Index  Name            Counts
=====  ==============  =====================================================================
0      ``FRAMES``      frames whose last beat was accepted on the stream without truncation
1      ``HDR_FAIL``    headers that failed or timed out
2      ``HDR_CORR``    corrected header bits of every header decoded to modulation 0 to 2,
                       none for a header decoded to the reserved modulation
3      ``TRUNC``       truncated frames (section 7.2)
4      ``SLIP``        cycle slips
5      ``SOF_MISS``    missed SOFs
6      ``OVF``         input-buffer and symbol-queue overflows, both count in one clock
7      ``SKIP``        skipped data-aided updates of frame sync, carrier recovery and
                       demapper, up to three in one clock
8      ``EQ_RANGE``    equalizer tap shifts past the equalizer's window range
=====  ==============  =====================================================================

5.4 Settings
------------

Word w of the settings holds bits 32w+31 to 32w of the carrier's settings
vector. The fields are listed in the following table with their bits within
the word. Bits not listed read as zero and ignore writes.

=====  =======  ============  ==================================================================
Word   Bits     Field         Meaning
=====  =======  ============  ==================================================================
0      0        ``ENABLE``    carrier enabled
0      2:1      ``ROLLOFF``   RRC roll-off: 0.05, 0.10, 0.20, 0.35
0      10:3     ``RATIO``     CIC decimation ratio R, 2 to 128
0      15:11    ``SHIFT``     CIC output shift
0      23:16    ``SPSFRAC``   (samples per symbol at the engine output - 2) x 256
0      31:24    ``CREDIT``    output buffer credit in pages of 32 beats
1      31:0     ``FREQ``      NCO frequency word, 2^32 is one cycle per sample
2      25:0     ``STEP``      timing step, U2.24, two over samples per symbol
3      31:0     gains         4-bit shifts: TIM_KPA, TIM_KIA, EQ_CMA, EQ_LMS, EQ_LEAK,
                              PLL_KPA, PLL_KIA, PLL_KPT from bit 0 up
4      7:0      gains         4-bit shifts: PLL_KIT, FOFF
4      15:8     ``DGAIN``     demapper gain, U4.4
4      23:16    ``THRESH``    SOF threshold, U4.4, resets to 0xC0 (12.0)
4      27:24    ``MISS``      flywheel miss limit
4      31:28    ``TRKHDR``    good headers to enter track
5      15:0     ``HDRTO``     header wait timeout, clocks
5      31:16    ``SETTLE``    settle timeout after a retune, symbols
6      15:0     ``LOL``       loss-of-lock timer, symbols
6      31:16    ``HOLD``      hold timer, symbols
7      15:0     ``REACQ``     reacquire timer, symbols
7      23:16    ``SATTH``     share of flagged CIC pairs in the filter span that freezes the
                              loops, U0.8
8      23:0     ``SCALE``     NCO units per 2^-20 cycle per symbol, U10.14
9      7:0      gains         4-bit shifts: TIM_KPT, TIM_KIT from bit 0 up
=====  =======  ============  ==================================================================

5.5 Restart and Plan Check
--------------------------

A write to ``RESTART`` with ``GO`` set restarts carrier ``CAR``. The plan is
checked with the carrier's shadow word 0 and the active word 0 of every other
carrier. The restart is accepted when all four rules hold:

* every enabled carrier has R from 2 to 128 and a credit of at least 1 (this
  is checked for the restarted carrier, the others passed it before),
* the sum of e(R) = ceil(65536 / R) over the enabled carriers is at most
  123361,
* the sum of t(R, F) over the enabled carriers is at most 631636, with t
  defined below and F the carrier's ``SPSFRAC``,
* the sum of the credits of the enabled carriers is at most 64.

A disabled carrier adds nothing and is never out of range, and a ratio outside
2 to 128 adds nothing to the two rate sums. An accepted restart
copies the shadow set to the active set, increments the carrier's 2-bit
generation (wrapping from 3 to 0) and pulses the restart to every unit for
one clock. The active set, the generation and the pulse change at the same
clock edge, the one that ends the last wait state. A refused restart leaves
the active set and generation unchanged, ends with ``pslverr``, records the
reason in ``STATUS`` and sets ``REFUSED`` in ``INT_STATUS`` and in the
carrier's ``STICKY``. Every rule that fails sets its own bit in ``STATUS``
(``REFUSED_RANGE``, ``REFUSED_RATE``, ``REFUSED_SYMRATE``,
``REFUSED_CREDIT``), so one refusal can record more than one reason.

A carrier's filtered sample rate is 425 / (2R) MS/s, and the limit is 400 MS/s.
The limit 123361 is floor(65536 x 800 / 425). Because every entry is rounded
up, the sum of the entries is never below the exact sum, so every plan past
400 MS/s is refused. The rounding can also refuse a plan that lies up to
16 entries' rounding, 0.052 MS/s (130 ppm), below the limit. For example,
three carriers at R = 2 and thirteen at R = 34 sum to exactly 400 MS/s and
weigh 123368, so they are refused, while three at R = 2, twelve at R = 34
and one at R = 35 (399.82 MS/s) weigh 123313 and pass this rule. The
symbol-rate rule below refuses that plan at every ``SPSFRAC``.

A carrier's symbol rate follows from its settings as
Rs = 425 / (2R x sps) Msym/s with sps = 2 + F / 256, that is
Rs = 54400 / (R x (512 + F)) Msym/s, and the limit is the aggregate of
128 Msym/s. The check uses no divider. Its weight t(R, F) is the product of
two table entries, each rounded up, and the product is rounded up:

* a(R) = ceil(2^20 / R), 20 bits,
* b(F) = ceil(2^28 / (512 + F)), 20 bits,
* t(R, F) = ceil(a(R) x b(F) / 2^20), at most 262144.

The exact weight of a carrier is 2^28 / (R x (512 + F)) = Rs x 2^28 / 54400,
so 128 Msym/s weighs 2^28 / 425 = 631612.84. Every entry is at least its
exact weight and exceeds it by less than 1.493 (the largest excess, 1.4928,
is at R = 93 and F = 10, found over all 32512 pairs of R and F). Sixteen
entries therefore exceed the exact sum by less than 23.885, and the limit
631636 is floor(631612.84 + 23.885). Every plan at or below 128 Msym/s is
accepted, a plan exactly at the aggregate included. A plan whose exact
weight exceeds 631636, which is 128.0047 Msym/s, is refused. A plan between
the two, at most 0.0047 Msym/s (37 ppm) past the aggregate, is accepted or
refused by its rounding. For example, two carriers at R = 2 and F = 32
(50 Msym/s each) and fourteen at R = 50 and F = 32 (2 Msym/s each) sum to
exactly 128 Msym/s, weigh 631628 and are accepted, while one of the
fourteen at R = 49 (2.041 Msym/s) takes the weight to 631829, and that
restart is refused.

A carrier's filtered sample rate is sps times its symbol rate, and sps is
below 3, so a plan within the symbol-rate rule stays below 384.02 MS/s and
within the sample-rate rule. ``REFUSED_RATE`` is therefore set only together
with ``REFUSED_SYMRATE``.

The plan check does not examine ``STEP``, and a restart is never refused for
it. A carrier is within the plan while it is enabled and its ``STEP`` meets
both rules below, where R is its ``RATIO``:

* ``STEP`` <= 2^24, which is two or more samples per symbol at the engine
  output,
* 17 x ``STEP`` <= R x 2^27, which is 425 MHz x ``STEP`` / (4R) <= 50 Msym/s.

A carrier whose ``STEP`` breaks either rule is accepted and runs outside the
plan. Its symbols can arrive faster than the block takes them, so its engine
input buffer and its symbol queue can overflow. Each overflow drops the
carrier's own newest input, counts in its ``OVF`` counter and sets its ``OVF``
event, and its frames can be lost. The other carriers are not affected: none
of them overflows, and each delivers the frames that it would deliver with
that carrier disabled. A carrier within the plan never overflows, except in
the 1024 clocks after its own restart.

The restart pulses of one carrier are at least 1024 clocks apart, so a 2-bit
generation can never alias with an item still in flight. The pulse of an
accepted restart of carrier k starts k's guard, and a refused restart starts
none. A restart of k within 1024 clocks of that pulse is held with ``pready``
low and checked when the guard has run out, so its pulse, if it is accepted,
comes exactly 1029 clocks after the previous one. ``CSTATUS.GUARD`` shows a
running guard. Restarts of other carriers are not held.

5.6 Loop Status
---------------

Each carrier reports the state of its three tracking loops, of its equalizer
and of its last header. The fields are listed in the following table.

=================  =====  ==================================================================
Register           Bits   Field
=================  =====  ==================================================================
``FREQ_OFFSET``    31:0   steering offset of the carrier's NCO, two's complement, in the
                          units of ``FREQ`` (2^32 is one cycle per sample, so one LSB is
                          425 MHz / 2^32 = 0.099 Hz). The NCO runs at ``FREQ`` plus this
                          value, which is the frequency offset measured by frame sync and
                          carrier recovery
``RATE_CORR``      31:0   integrator of the timing loop, two's complement, sign-extended
                          from 21 bits, in the units of ``STEP`` (2^-24). It lies between
                          -2^19 and 2^19. The symbol rate relative to the plan is
                          1 + ``RATE_CORR`` / ``STEP``
``NOISE_VAR``      15:0   noise variance per symbol of the demapper, unsigned, where 65536
                          is the energy of a unit symbol, so Es/N0 = 65536 / ``NOISE_VAR``.
                          Bits 31:16 read as zero
``EQ_MAIN``        2:0    index (0 to 7) of the equalizer tap with the most energy, 3 for the
                          centre tap that a restart sets to one. Bits 31:3 read as zero
``HDR_STATUS``     17:0   ``HDR``: the 18 decoded bits h17 to h0 of the last header result,
                          0 when ``RESULT`` is 0 or 2
``HDR_STATUS``     19:18  ``NCORR``: corrected bits of that result, 0 when ``RESULT`` is 0
                          or 2
``HDR_STATUS``     21:20  ``RESULT``: 0 no header since the restart, 1 decoded, 2 failed
                          (decoder failure, header-wait timeout or a header that could not
                          be sliced), 3 decoded to the reserved modulation (counted as a
                          failure)
``HDR_STATUS``     22     ``PENDING``: the result is a header found in search that waits for
                          its confirming SOF
``HDR_STATUS``     23     ``CONFIRMED``: the result is the header of a confirmed frame.
                          Bits 31:24 read as zero
=================  =====  ==================================================================

The header status shows every ``HDR_OK`` and ``HDR_FAIL`` event of the
frame synchronizer, also the failed header of a free detection that
leaves a header pending, which the acquisition controller ignores
(acquisition controller specification, section 5.2). Such a failure
reads ``RESULT`` = 2, or 3 for a reserved-modulation header, as any
other failure does, and ``PENDING`` then reads 0 until the next decoded
header. A decoder result that the frame synchronizer drops (a result
for a header that a later detection has replaced, or one that arrives after
the header-wait timeout) is not shown, and neither is a result or an event
of an earlier generation of the carrier. ``PENDING`` and ``CONFIRMED`` are
set only with ``RESULT`` = 1, and they follow the acquisition state that the
header leads to (acquisition controller specification, section 5):

* ``PENDING`` is set when the header leaves the carrier in acquire, that is a
  header found in search or its replacement. It is cleared when the
  confirming SOF is found, and when the carrier leaves acquire without a
  confirmation, for example when the window of the pending header passes.
* ``CONFIRMED`` is set when the header leaves the carrier in frame lock,
  track, hold or reacquire. This is the confirming frame's header and every
  header decoded after the confirmation while the carrier stays locked. It
  stays set until the next result.

A header whose event also returns the carrier to search sets neither bit. A
header result merged into one event with the confirming SOF is shown with
neither bit, because the acquisition controller takes the SOF and ignores the
header. A failure reads ``RESULT`` = 3, with the decoded bits and their
correction count, when the carrier's last decoder result of the current
generation, dropped or not, came at most 31 clocks before it and decoded to
the reserved modulation. Every other failure reads ``RESULT`` = 2.

The five values of one carrier are read as one snapshot. A read of
``FREQ_OFFSET`` of carrier k samples all five values of carrier k at one
clock edge (section 6) and returns the sampled offset. Reads of ``RATE_CORR``,
``NOISE_VAR``, ``EQ_MAIN`` and ``HDR_STATUS`` of carrier k return the values
of that snapshot until the next read of k's ``FREQ_OFFSET``, so software reads
``FREQ_OFFSET`` first. Each carrier has its own snapshot. Until the first
snapshot after reset, ``RATE_CORR``, ``NOISE_VAR``, ``EQ_MAIN`` and
``HDR_STATUS`` read their reset values. A restart does not change a snapshot,
and a new snapshot shows the cleared values.

A restart of the carrier clears the steering offset, the integrator and the
header status, and sets the noise variance to 0x4000 (Es/N0 of 6 dB). The
steering offset changes only while ``STEER_EN`` is set.

6 Concurrent Updates
====================

APB transfers are handled one at a time, so two register writes never meet.
Events from the units are registered for one clock before they reach the
counters and sticky bits. The outcomes where an APB write meets a hardware
update are listed in the following table. The access clocks are those of
section 3.2.

=====================================  =================================================================
Case                                   Outcome
=====================================  =================================================================
``CNT_CLR`` and a counted event        events pulsed up to the setup clock are cleared. An event pulsed
                                       in or after the first access clock is counted after the clear, so
                                       the counter reads the increment of that clock
``STICKY`` W1C and a new event         the set wins: an event pulsed in or after the first access clock
                                       leaves its bit set
``INT_STATUS`` W1C and a new event     the set wins, as for ``STICKY``
Read of a counter or event register    returns every event pulsed up to and including the setup clock
Snapshot and a loop update             all five values are sampled at the edge that ends the third access
                                       clock of the ``FREQ_OFFSET`` read. An update that takes effect at that
                                       edge or earlier is in the snapshot, and a later one is left to the
                                       next snapshot
Restart and a header result            the clear of ``HDR_STATUS`` wins, and a header result or event of
                                       the old generation is dropped
Counter at 0xFFFF_FFFF and an event    the counter stays at 0xFFFF_FFFF
Write to ``CFG`` during a restart      cannot occur, the restart holds the bus until it has finished
Restart and a unit's context write     the clear wins, and an item of the old generation is dropped
Restart and an output beat on the bus  the beat and one behind it complete, then a terminator follows
                                       if its frame was open (section 7.3)
=====================================  =================================================================

7 Output Buffer
===============

7.1 Storage and Credits
-----------------------

The output buffer holds 2048 beats in 64 pages of 32 beats, allocated from a
free list. A carrier takes a new page when its last page is full and returns a
page when the stream has taken every beat of it. A carrier holds at most
``CREDIT`` pages, and an empty free list counts as an exhausted credit. A
drained carrier can keep one partly written page. The buffer never holds the
demapper.

A stored beat keeps its ten LLRs and its ``tlast``, ``sat``, ``slip`` and
``lostlock`` bits. The header, the correction count and the LLR count of the
last beat are kept once per frame in one of 64 frame descriptors, shared by
all carriers. A frame takes a descriptor with its first beat and returns it
when its last beat or its terminator has been taken by the stream, or at a
restart of its carrier. A frame whose first beat finds no free descriptor is
dropped whole, as for an exhausted credit. A frame of the format of section 8
has at least 103 beats, so at most 19 such frames fit wholly in the buffer.
With a partly read and a partly written frame per carrier and two beats in
the read pipeline, at most 53 descriptors are held, and this case does not
occur for frames of that format.

7.2 Truncation
--------------

A beat that cannot be stored because the carrier's credit is exhausted cuts
its frame. If beats of the frame are stored, the frame is closed with a
terminator beat after them, and the rest of the frame is dropped. If the beat
was the frame's first, the frame is dropped whole. A carrier accepts no new
frame until its pending terminator has been taken by the stream, and a frame
whose first beat arrives in the meantime is dropped whole. A frame that is
left open upstream (a new frame start without a last symbol) is closed with a
terminator, and the new frame is dropped whole. Each terminator created by a
cut, and each frame dropped whole, counts once in ``TRUNC`` and sets the
``TRUNC`` event.

A frame whose last 8PSK symbol straddles two beats (section 3.3) hands its
last beat to the buffer one clock after the beat before it. When the beat
before it fills the last page that the carrier's credit allows, the stream
cannot have taken that page yet. The last beat is then held in a register of
the carrier instead of cutting the frame, and it is stored once the carrier
can take a page again. Every other beat of a carrier comes at least 24 clocks
after the one before it, because a carrier's symbols reach the buffer at most
one in 8 clocks. While the stream takes every beat, a full page stops counting
against the credit within 17 clocks of the store of its last beat. No frame is
therefore truncated at any credit that the plan check accepts while the
stream takes every beat. A held beat is dropped at a restart of its carrier
(section 7.3). If the carrier's next frame starts before the held beat is
stored, the held beat's frame is closed with a terminator and the new frame
is dropped whole, as for a frame left open upstream.

7.3 Restart
-----------

A restart of carrier k empties k's queue and drops every later input of the
old generation. A beat of k already on the stream completes, and so does a
beat of k in the output register behind the stream port (Microarchitecture,
section 8.2). If k's frame was open after those beats, a terminator beat
follows. It is not counted, because software caused it. k's pages return to
the free list once the beat in the output register has moved to the port. A new frame of k is accepted after the terminator
has been taken. Pages waiting to return count against no credit, so while
such a beat is stalled the free list can run dry before another carrier
reaches its credit.

8 Frame Format
==============

8.1 Structure
-------------

A frame consists of the parts listed in the following table. L is the length
field of the header.

===========  =================  ==========================================================
Part         Symbols            Modulation
===========  =================  ==========================================================
SOF          32                 pi/2-BPSK, ``SIR_SOF_WORD`` = 0x65D02A49, bit 31 first
Header       36                 pi/2-BPSK, BCH (36,18)
Data         (L+1) x 1024       modulation of the header
Pilot block  32                 pi/2-BPSK, all bits zero, after every 1024 data symbols
                                except the last block, when the pilot flag is set
===========  =================  ==========================================================

The SOF's 31-element differential sequence (the XOR of consecutive bits) has
an aperiodic autocorrelation peak of 31 and a largest sidelobe of 3, 20.3 dB
below the peak. A frequency offset only rotates the differential correlation.

8.2 Header
----------

The header bits h17 to h0 hold the fields listed in the following table.

======  ===========  =========================================================
Bits    Field        Meaning
======  ===========  =========================================================
17:16   modulation   0 pi/2-BPSK, 1 QPSK, 2 8PSK, 3 reserved (counted as failure)
15:13   code tag     passed through
12      pilot        pilot blocks present
11:7    length       L, data length (L+1) x 1024 symbols
6:0     stream id    passed through
======  ===========  =========================================================

The header is the binary BCH (63,45) code with t = 3, shortened to (36,18).
GF(2^6) is built from x^6 + x + 1, and the generator is the LCM of the
minimal polynomials of alpha, alpha^3 and alpha^5, g(x) = x^18 + x^17 + x^16 +
x^15 + x^9 + x^7 + x^6 + x^3 + x^2 + x + 1 (octal 1701317). The code is
systematic, c(x) = h(x) x^18 + (h(x) x^18 mod g(x)), so c35 to c18 are h17 to
h0. Header symbol n (0 to 35) carries c(35-n). A header is accepted only as a
codeword within distance 3.

8.3 Mappings
------------

The mappings are listed in the following table. In pi/2-BPSK, n counts from 0
at the start of each part (SOF, header, data, each pilot block).

===========  =========================================================================
Modulation   Symbol
===========  =========================================================================
pi/2-BPSK    (1 - 2b) x exp(j pi/4) x j^(n mod 2)
QPSK         ((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)
8PSK         Gray mapping of DVB-S2, b0 b1 b2 to phase: 000 pi/4, 001 0, 010 pi, 011 5pi/4,
             100 pi/2, 101 7pi/4, 110 3pi/4, 111 3pi/2
===========  =========================================================================

8.4 Data Bits
-------------

Data bits are taken in order, b0 of a symbol first. A symbol carries one bit
in pi/2-BPSK, two in QPSK and three in 8PSK.

8.5 LLRs
--------

An LLR is 6-bit two's complement from -31 to +31 and never zero. A positive
LLR means bit 0, and its sign always equals the hard decision. The LLRs of a
symbol leave in bit order, b0 first, and symbols leave in order, so LLR j of a
frame sits in beat floor(j / 10) at position j mod 10.
