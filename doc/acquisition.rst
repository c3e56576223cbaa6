==========================================
Acquisition Controller (sir_acq_ctrl)
==========================================

1 Design
========

The acquisition controller sits between timing recovery and the back end. It
collects each carrier's T/2 samples into symbol pairs (midpoint, on-time) in a
symbol queue, issues the pairs into the equalizer under the rate and barrier
rules, and runs one acquisition state machine per carrier. It also tells the
filter engine which carriers have room for another burst, sends mode events
that set each carrier's filter and timing-loop gear at one of that carrier's
own symbol indices, and asks the mixer bank to clear a carrier's steering
offset when that carrier falls back to search.

The unit has the following parts:

* ``sir_acq_queue``: pairing, queue writes, overflow, bursts in flight and
  ``acq_room``.
* ``sir_acq_issue``: round-robin issue, spacing, sequence numbers and the
  barrier.
* ``sir_acq_fsm``: the state machine of one carrier, instantiated 16 times.
* ``sir_acq_ctrl``: the top, with the steering-clear and loss-of-lock
  pulses and the mode events.

2 Ports
=======

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

=====================  ===  ==============================================================
Port                   Dir  Meaning
=====================  ===  ==============================================================
``rf_cfg``             in   ``ENABLE``, ``TRKHDR``, ``SETTLE``, ``LOL``, ``HOLD``, ``REACQ``
``rf_gen``             in   current generation of every carrier
``rf_restart_*``       in   restart pulse with its carrier
``tim_*``              in   T/2 samples, midpoint then on-time, with their tags
``tim_bend_*``         in   end of a filter-engine burst
``fe_start_*``         in   start of a filter-engine burst
``acq_room``           out  per carrier: the engine may start a burst
``acq_mode_*``         out  mode event: valid, carrier, generation, seq and mode
``acq_state``          out  per carrier: ``SIR_ACQ_*`` state, 3 bits
``iss_valid``          out  one issued symbol
``iss_tag``            out  car, gen, sat, retune and seq; ontime and first are zero
``iss_mid_*``          out  midpoint sample of the symbol
``iss_on_*``           out  on-time sample of the symbol
``fs_bar_*``           in   barrier set for a carrier at a sequence number
``fs_bar_free``        in   the barrier's detection is free, not at an expected position
``acq_pass_*``         out  barrier passed by the wait budget: carrier, generation, seq
``fs_rel_*``           in   barrier release
``fs_evt_*``           in   frame synchronizer events of one carrier, ``SIR_FSE_*``
``fs_evt_seq``         in   seq of the symbol that raised the event
``cr_lock``            in   per carrier: carrier-recovery lock
``acq_clr_*``          out  steering offset of a carrier to be cleared, with generation
``acq_ovf_*``          out  symbol-queue overflow of a carrier
``acq_lol_*``          out  entry of a carrier into reacquire
=====================  ===  ==============================================================

Every input item, event, barrier, release, burst start and burst end whose
generation differs from ``rf_gen`` of its carrier is ignored. No output is a
per-carrier level that a unit ahead of the symbol queue reads, apart from
``acq_room``, which only decides when the engine may start a burst and
never what the burst computes.

3 Symbol Queue
==============

3.1 Organization
----------------

The queue holds 2,048 pairs in 16 regions of 128 pairs, one per carrier.
Each region has its own pair of ``sir_ram_1r1w``, one of 128 words of 64
bits for the samples, which maps to one register-file macro, and one of 128
words of 2 bits for the flags. Both are written and read together. Each
carrier has an 8-bit write pointer and an 8-bit read pointer, and its count
is their difference.

Every region reads its head pair at its read pointer in the clock before a
grant can fall, for each carrier whose request is registered then. The
grant only selects one of the 16 heads into the output register, so the
read address never depends on the grant. Only a grant moves a read pointer,
and a full region takes no write, so the head read ahead is still the pair
at the pointer when the grant falls.

The entry layout, with the flags in bits 1 and 0, is given in the following
table.

=======  ================================================
Bits     Field
=======  ================================================
65:50    midpoint I
49:34    midpoint Q
33:18    on-time I
17:2     on-time Q
1        sat, ORed over both samples
0        retune, ORed over both samples
=======  ================================================

A midpoint waits in a per-carrier holding register. The following on-time
sample completes the pair, which is written in the clock after it arrives on
``tim``. An on-time sample with no midpoint waiting is dropped, which does not
happen with ``sir_timing`` because its first output after a restart is a
midpoint.

3.2 Room
--------

Each carrier counts its bursts in flight: up at a live ``fe_start``, down at
a live ``tim_bend``, unchanged when both arrive in one clock, zero after a
restart. ``acq_room[k]`` is asserted while

::

  count[k] + 18 * flight[k] <= 128 - 18 = 110

that is, while the free space minus ``SIR_BURST_SYMS`` (18) per burst in
flight is at least 18. ``acq_room`` is registered. It reflects a burst start
two clocks after ``fe_start`` and a burst end three clocks after
``tim_bend``, and it is low while reset is asserted.

3.3 Header Wait and Region Size
-------------------------------

A carrier held at its barrier keeps filling its region while the engine
serves it. Whether a barrier holds is decided from a per-carrier wait budget
that is kept in the symbol domain. It is updated only at barrier decisions,
from the barrier's symbol index and the carrier's own ``RATIO`` and
``SPSFRAC``, so the decision depends neither on when the carrier's pairs are
written nor on the other carriers. A held wait ends at its release, or when
the carrier has been held for 56 of its symbol periods, 7 R (512 +
``SPSFRAC``) / 16 clocks (a symbol period C is R (512 + ``SPSFRAC``) / 128
clocks). Within the plan the release always comes first. A barrier that does
not hold is passed. The controller then sends ``acq_pass`` for it, and the
frame synchronizer fails that header at its first data symbol and drops any
decoder result for it (frame synchronizer specification, section 7). Both
units therefore see the same failed header whatever the timing. A passed
free detection still replaces the header of an earlier one as a held
detection does, so a carrier searching noise stays in acquire over the
headers of its detections whether they are held or passed.

The budget keeps the backlog b that the last held wait can have left, in
steps of 1/1024 pair. At a barrier s symbols after the last held one the
backlog is estimated as

::

  e = max(0, b + 49 - s x d)

where 49 pairs is the charge of the held wait and d is the drain per symbol
issued. A barrier names the symbol 39 or 40 places after the one that
completed its detection, and the frame synchronizer sees a symbol only once
the equalizer has taken the symbol 3 places after it. A barrier up to 35
symbols after the held one was therefore completed by a symbol up to the
held frame's last header symbol, which reaches the frame synchronizer 17
clocks after the issue of the symbol before the held barrier. It ends the
held wait within 19 clocks and delays the barrier symbol by at most 13
clocks (1.5 periods at 50 Msym/s), so it is charged 2 pairs instead of 49
(e = max(0, b + 2 - s x d)). A barrier 36 or more symbols after the held
one was completed by a later symbol, which the frame synchronizer sees only
after the held wait, so the held charge stays. A barrier with no held
barrier since the restart, or more than 2048 symbols after it, starts from
e = 0. A barrier holds when

::

  e + 49 <= 110                 expected position
  e + 2 x 49 <= 110             free detection

and b then becomes e. Expected positions are the confirmation window of a
pending header, the flywheel's window in frame lock, track and hold and a
coasted frame. The frame synchronizer marks every other detection as free on
``fs_bar_free``. A free detection therefore holds only while one more
expected wait fits, so no run of free detections can cost the wait of a
confirming frame.

While the carrier issues one symbol every 8 clocks and receives one every C
clocks, each symbol issued removes 1 - 8 / C pairs. The unit rounds this
down without a divider, from the two tables of the plan check (interface
specification, section 5.5), as

::

  d = max(0, 1024 - ceil((a' + 1)(b' + 1) / 256)) / 1024

with a' and b' the upper ten bits of ceil(2^20 / R) and ceil(2^28 / (512 +
F)), and a' = 0 for a ratio outside the table's 2 to 128. Because d is a
whole number of 1/1024 pair, e, b and the products s x d are exact in that
unit, and the rule above is evaluated without rounding. The rounding of d
only makes the estimate larger than the backlog. The decision takes five
clocks, and the barrier holds meanwhile. It is far ahead of issue then,
because it names a symbol 40 symbols after the detection.

The figures below hold for each carrier within the plan as defined in the
interface specification, section 5.5 (``STEP`` at most 2^24 and at most
50 Msym/s). A carrier outside the plan can fill its region and overflow
(section 3.4) without harm to the others. The worst case is a 50 Msym/s
carrier (R = 2, ``SPSFRAC`` = 32, C = 8.5 clocks), for which the table gives
d = 58/1024 = 0.057 against the exact 1/17 = 0.059. The frame synchronizer
releases a header at most 384 clocks after it has seen the header's last
symbol (frame synchronizer specification, section 6.2). That symbol reaches
it 17 clocks after the issue of the symbol before the barrier, and the
release lifts the hold 3 clocks after it leaves. The arithmetic is listed in
the following table.

=================================  ===============================  ============
Quantity                           Value                            Limit
=================================  ===============================  ============
Release, from the start of the     17 + 384 + 3 = 404 clocks,       476 clocks,
hold                               47.5 periods                     56 periods
Charge of one held wait            48 pairs, 49 with the pair in    56 pairs at
                                   flight                           expiry
Budget cap                         110 pairs, the level of the      128 pairs
                                   room rule
Backlog after a held free          at most 12 + 49 = 61 pairs       61 pairs
detection                                                           (one more
                                                                    wait)
Drain over the shortest frame      1092 x 0.057 = 61.9 pairs        49 pairs
Backlog at a frame's barrier in    at most 110 - 61.9 = 48.1 pairs  61 pairs
lock
Free detection holds again         (61 - 12) / 0.057 = 865 symbols
after a held one                   after it
=================================  ===============================  ============

An expected wait therefore always holds. After a held free detection the
next expected wait fits at once, and after an expected wait the next one a
frame later finds at most 48.1 pairs. In acquire a confirming frame is held
whatever free detections came before it. For the pattern of a pending header
(barrier at symbol 328), free detections with barriers at 888 and 1358 and
the confirming frame at 1453, the second barrier is passed (e = 17.3), the
third holds (e = 0) and the confirming wait holds with e = 43.6. For carriers
below 50 Msym/s d is larger, and the same figures bound them.

A wait that expires, a lost release or a carrier outside the plan, adds up
to 57 pairs, 8 more than its charge. A run of false SOFs with no release
then leaves at most 76 pairs in the region (``make unit-acq``), so the room
rule still lets a burst start with one in flight. The queue never exceeds
the cap by more than the bursts that the room rule admits, so the region
does not overflow. While the backlogs of two held waits overlap, the room
rule can hold back a burst and the input buffer keeps the samples.

``make unit-acq`` runs a 50 Msym/s carrier with two bursts in flight whose
header is never released. The wait expires with 56 pairs queued, room is
never withheld, and the backlog is gone when the symbol 916 places after the
barrier symbol is issued. It also writes the same barrier marks with even,
grouped and irregular write timings and checks that every mark holds or
passes by the reference model of this section, and that the outcomes match
at every timing. The marks include a run of free detections 36 symbols
apart behind a held wait, as at ``THRESH`` = 0, which are passed without
loss, and a carrier at R = 2 and ``SPSFRAC`` = 0 (d = 0) whose barrier
comes 2,184 symbols after the held one and starts from e = 0. Each barrier
is set 17 clocks after the issue of the symbol 36 places before it, as the
frame synchronizer sets it.

Symbols of a burst in flight that have already landed are counted twice by
the room rule, so bursty arrival does not reduce the margins above. The
input buffer then fills only as the engine's own schedule allows (filter
engine specification, section 9). A backlog left by a timing transient adds
to the wait's own, and the room rule still keeps the region from
overflowing.

When every carrier waits on a header at once and none is released, the
waits expire carrier by carrier, and the backlogs compete for issue at
212.5 Msym/s. Issue serves the fullest carriers first (section 4.1), so a
fast carrier is not held back by slow carriers released in the same clocks.
``make unit-acq`` drives the queue directly, past the plan check, with three
carriers at 50 Msym/s and thirteen at 3.1 Msym/s (R = 34, two samples per
symbol), 400.0 MS/s and 190.6 Msym/s in total. The results are listed in the
following table.

==============================  ===================  =====================
Carriers                        Deepest queue        Backlog gone, symbols
                                                     after the barrier
==============================  ===================  =====================
0 to 2, 50 Msym/s               73 pairs             1797
3 to 15, 3.1 Msym/s             56 pairs             108
==============================  ===================  =====================

No region comes near overflow and room is never withheld. The slow carriers
expire about 7,100 clocks after the fast ones, all in the same clocks, and
their backlogs then share the 21.9 Msym/s of spare issue rate, so the fast
backlogs are gone only 1797 symbols after the barrier.
The budget assumes a drain of one symbol every 8 clocks, which the fast
carriers of this plan get only once the slow backlogs are gone. A wait that
followed within those 1797 symbols would find up to 24 pairs more than its
estimate. The room rule still keeps the region from overflowing, and the
input buffer then keeps the samples of the bursts it holds back. No test
runs a second wait inside that interval.

The region stays at 128 pairs, ``SIR_BURST_SYMS`` at 18 and the issue
interval at 8 clocks.

3.4 Overflow
------------

Overflow cannot happen for a carrier within the plan, because the engine
starts a burst only with room for its largest output and the header wait
ends before room runs short. If a pair arrives anyway while the carrier's
count is 128, the pair is dropped, ``acq_ovf_valid`` pulses with the carrier
two clocks after the on-time sample, and the state machine restarts the
search (section 5.2). The queued symbols are kept and issued. The pulse is
counted in the carrier's overflow counter for software.

The restart window of a carrier is the ``SIR_RESTART_GUARD`` (1024) clocks
from its restart pulse, in which items of the previous generation may still
be in flight. Outside that window an overflow of a carrier within the plan
is an error, and the checker ``sir_acq_ctrl_sva`` asserts that none occurs.

4 Issue
=======

4.1 Rule
--------

A carrier requests issue when it is enabled, its region holds a pair, it is
not held at its barrier, and eight or more clocks have passed since its last
issue. Each carrier's fill gives it a level, the count divided by 16 (7 for
a full region). Only the requesters of the highest level are kept, and these
requests are registered. Grants are made in even clocks only, counted from
reset, one at most, in round-robin order among the kept requests starting
after the last granted carrier. The first and second requesters in that
order are found from registers, and a restart of the first in the grant
clock passes the grant to the second. The resulting rates are one symbol
every two clocks overall (212.5 Msym/s) and one symbol per carrier every
eight clocks (53.1 Msym/s). A carrier issuing every eight clocks keeps its
slot, so a grant of another carrier never delays it by one clock, and a
backlogged carrier is served ahead of carriers with less queued.

A grant reads the pair from the queue. ``iss_valid`` is asserted in the next
clock with the pair and its tag. ``iss_tag.seq`` is the carrier's own 12-bit
count of issued symbols, from 0 after a restart, wrapping at 4096. A symbol
reaches ``iss`` four clocks after its on-time sample was on ``tim`` when the
carrier is idle.

4.2 Barrier
-----------

A live ``fs_bar`` for carrier k with sequence s stops issue of k before the
symbol with ``seq = s``, from the second clock after ``fs_bar``, and replaces
any open barrier. The budget of section 3.3 decides it five clocks later,
and a passed barrier is lifted then if it is still the open one. A live ``fs_rel`` lifts the
barrier. When both arrive for one carrier in one clock, the new barrier is
kept. The frame synchronizer must name a symbol that has not been issued and
is not issued in the ``fs_bar`` clock or the next. A barrier that breaks
this rule does not hold until the sequence number wraps, and the checker
flags it. A restart lifts the barrier and forgets the last held one. The
budget compares sequence numbers modulo 4096, and issue forgets a held
barrier once it reaches the symbol 2048 places after it, so the comparison
never wraps.

A carrier counts as held from the first clock in which its next symbol is
the barrier symbol up to the grant of that symbol. Once it has been held
for its expiry limit (section 3.3) it requests again, and the grant of the
barrier symbol clears the barrier. The frame synchronizer then sees the
first data symbol before the header result, treats the frame as lost and
raises HDR_FAIL for it (frame synchronizer specification, section 7), so
the state machine sees a failed header, as it does for a passed barrier.
The release of that header comes later and has no effect.

5 State Machine
===============

5.1 States
----------

Each carrier's state is given on ``acq_state``. Acquire has three phases,
which are internal to the controller:

* header awaited: a detection in search whose header has no result yet;
* pending: a header found in search has decoded and waits for its
  confirming SOF;
* confirming: the confirming SOF has been found and the header of the
  confirming frame has no result yet.

Timers count that carrier's issued symbols, so they do not depend on other
carriers' traffic. A timer setting of 0 switches that timer off. A timer
expires in the clock in which its count reaches the setting.

The timers are listed in the following table.

============  ===========  ===============================================  =========================
Timer         Setting      Counts                                           Expiry
============  ===========  ===============================================  =========================
Dwell         ``SETTLE``   symbols in search since entry or last toggle     toggles wide and matched
                           (804 at most for the first dwell at roll-off
                           0.05, section 5.4)
Loss of lock  ``LOL``      symbols in track since the last good header       to reacquire
Hold          ``HOLD``     symbols in hold                                  to reacquire
Reacquire     ``REACQ``    symbols in reacquire                             to search
============  ===========  ===============================================  =========================

The loss-of-lock timer is cleared on entry to track and on every good header
in track, and it pauses in hold. The good-header count is cleared by a failed
header and saturates at 15.

5.2 Transitions
---------------

The transitions are listed in the following table, in priority order within
each state. A symbol means an issued symbol of that carrier, and its sat flag
is the one in ``iss_tag``. Events not listed for a state are ignored, and
``SOF_MISS`` is ignored in every state. The wide flag selects the filter of
search (section 5.4).

====================  ==================================  ====================  ==============================
From                  Condition                           To                    Action
====================  ==================================  ====================  ==============================
any                   restart                             search                all state cleared, no clear
any                   ``ENABLE`` = 0                      search                held there, no issue
any                   queue overflow                      search                dwell 0, steering clear
search                ``HDR_OK``                          acquire, pending      good count 1
search                ``SOF``                             acquire, awaited
search                dwell timer expires                 search                toggle wide
acquire               ``SETTLE_TO``                       search                dwell 0, toggle wide,
                                                                                steering clear
acquire, awaited      ``HDR_OK``                          acquire, pending      good count 1
acquire, awaited      ``HDR_FAIL``                        search                dwell timer kept
acquire, pending      ``LOCK_LOST``                       search                dwell timer kept
acquire, pending      ``SOF``                             acquire, confirming
acquire, pending      ``HDR_OK``                          acquire, pending      good count 1 (replacement)
acquire, pending      33,862 symbols since the header     search                dwell timer kept
acquire, confirming   ``HDR_OK``                          frame lock            good count 2, wide cleared
acquire, confirming   ``HDR_FAIL`` or ``LOCK_LOST``       search                dwell timer kept
frame lock            ``SETTLE_TO``                       search                dwell 0, steering clear,
                                                                                wide cleared
frame lock            ``LOCK_LOST``                       reacquire             loss-of-lock pulse
frame lock            symbol with sat                     hold                  return to frame lock
frame lock            good count >= ``TRKHDR``            track                 loss-of-lock timer 0
                      and ``cr_lock``
track                 ``LOCK_LOST``                       reacquire             loss-of-lock pulse
track                 symbol with sat                     hold                  return to track
track                 ``HDR_OK``                          track                 loss-of-lock timer 0
track                 loss-of-lock timer expires          reacquire             loss-of-lock pulse
hold                  symbol without sat                  return
hold                  hold timer expires                  reacquire             loss-of-lock pulse
reacquire             ``HDR_OK``                          frame lock            good count 1, wide cleared
reacquire             reacquire timer expires             search                steering clear, wide cleared
====================  ==================================  ====================  ==============================

A header found in search is never acted on at once, because about 3% of
noise words decode within distance 3. It stays pending until the flywheel
finds its confirming SOF, where the decoded length puts it (frame
synchronizer specification, section 8). While it is pending the carrier
keeps its steering and the filter that found it, the dwell timer stops, and
the correlator keeps searching. A later detection whose header decodes
replaces the pending header, and the flywheel then expects the SOF that the
new header names. This holds also when the new frame's first data symbol is
the late edge of the pending header's window, which then raises no
``LOCK_LOST``. A later detection whose header fails leaves the pending
header as it was. A free detection whose SOF does not overlap that of an
earlier free detection also replaces the earlier header while it is still
being decoded, unless its normalized metric is more than an octave below
the earlier one, so a true SOF that falls inside a false header is not lost
(frame synchronizer specification, section 8). The flywheel raises ``SOF`` in acquire only for the
confirming SOF, so a free detection in acquire is seen by the controller
only through its header result.

At confirmation the carrier moves to the confirming phase. The frame
synchronizer estimates the frequency from the confirming frame, whose
samples were mixed with the steering that the carrier has had since search,
and retunes the carrier by that estimate once the confirming frame's header
has decoded. The same ``HDR_OK`` takes the carrier to frame lock and clears
the wide flag. The mode event of that change names the symbol
``SIR_MODE_DELAY`` (256) symbols after the confirming frame's first data
symbol (section 5.4), and the filter engine selects the matched filter from
the burst that the timing unit's relay then names, at most
``SIR_MODE_BURSTS`` (4) bursts later. The filter engine takes no action on
the retune marker. The confirming frame was mixed before the retune and is
discarded, so the first frame delivered is the one after it. A pending header whose window passes
without its SOF (``LOCK_LOST``) and a confirming header that fails return
the carrier to search without a steering clear, because no retune was made.

A false header therefore never moves the carrier away from a true signal,
and it costs at most the time to the next true SOF, not the length that it
names. A false detection whose header decodes can still replace a true
pending header before its confirming SOF. With the detection rate r and the
decode chance p_h of section 5.3, this happens before the confirming SOF of
a frame of N symbols with probability 1 - exp(-r p_h N), which is 6.8e-3 for
the shortest frame (1,092 symbols) and 0.19 for the longest (33,828
symbols), and at a threshold near zero it happens in nearly every long
frame. The flywheel therefore keeps a second, held expectation beside the
latest one, the strongest by normalized metric of the headers replaced in
acquire, and the first of the two windows that gives a hit confirms its
header. A hit is not taken while the other expectation's detection is more
than an octave stronger than the hit, so a noise hit in the window of a
false header does not drop a true held one (frame synchronizer
specification, section 8). A window that passes with no hit raises
``LOCK_LOST`` only when no other expectation is left, so the controller
stays pending while one is, and its transitions are unchanged. At a
threshold near zero a noise peak also falls on the last symbols of nearly
every true header, where the SOF windows no longer overlap. Such a peak
replaces the earlier detection only when its normalized metric is less
than an octave below it, so the true header is decoded and becomes
pending. ``top_r28_long_frames_low_thresh`` checks the stream at
``THRESH`` = 0 and still fails, as listed in ``dv/tests/known_issues.txt``.

The pending timer counts the carrier's symbols since the pending header
decoded. Its limit, the longest frame, its SOF and the late symbol of the
window, is never reached while the flywheel follows the header, and only
keeps a carrier from waiting in acquire for a window that the flywheel has
dropped.

Frame lock counts ``HDR_OK`` up and clears the count on ``HDR_FAIL`` in the
same clock in which it checks the condition for track. A settle timeout in
frame lock returns the carrier to search like one in acquire. It is not
expected, because the flywheel accepts an SOF only after the retune has
settled. Hold keeps the flywheel of the frame synchronizer running and
freezes the loops of the other units, which read ``acq_state``. It ignores
``LOCK_LOST``, so a clipping burst shorter than the hold time does not cause
reacquisition.

5.3 False Frames
----------------

A slot that holds noise alone delivers a frame only when five events occur
in a row: a detection in search, a decoded header for it, a metric above half
the threshold at one of the three symbols of the confirmation window where
that header puts the confirming SOF, a decoded header of the confirming
frame, and a decoded header of the frame after it, which the flywheel
processes whether or not its SOF is found. A random 36-bit word lies within
distance 3 of one of the 2^18 codewords with probability
2^18 x 7807 / 2^36 = 0.0298 (7807 words lie within distance 3 of each
codeword), and three of the four modulation values are legal, so a header
decodes on noise with probability p_h = 0.0223. With r detections and a
share p_c of symbols above half the threshold per symbol period, false frame
lock is entered at the rate

::

  L = r x p_h x 3 p_c x p_h  per symbol period

and the first false frame is delivered at the rate F = L x p_h.

The test plan sets ``THRESH`` = 12. At Es/N0 = 4 dB that threshold misses
about one settled SOF in four (frame synchronizer specification, section
4), and the first SOF after a restart, which arrives while the loops still
settle, is missed more often, so a header found by the second frame needs a
lower threshold. With ``THRESH`` = 8, 168 of 200 acquisition trials passed
(``make acq-trials``) on an earlier design, against 129 at 12 on a still
earlier one, and its false detections on noise cost little, because a
failed header returns the carrier to search at once and a decoded one stays
pending until its confirming SOF. It is not the test plan's setting,
because it detects often on π/2-BPSK data at a high Es/N0. With
``THRESH`` = 8 in
``make test-top TOP_TESTS="top_multi_full_plan +sir_probe"``, the
correlator of carrier 5 (π/2-BPSK with pilots at 7.09 Msym/s) found 83 local peaks in 11,619 armed symbols of the shared
run, against 104 in 58,644 for the QPSK carrier 0, which includes its 51
true SOFs. Carrier 5 failed 22 headers and delivered frame 5 as its first
frame, where the test allows frame 3 at the latest, in the shared run and
alone.

At 8, ``top_cover_confirming_header_fail`` and
``top_cover_reacquire_timeout_in_header`` failed on header failures that
their checks did not allow for, and neither lost a true header. The trace
of ``+sir_acq_trace=0`` shows the causes. In the first, frame 1 is found
in search (SOF at seq 1403) and its refused header returns the carrier to
search. A second detection 41 symbols later, on the refused header and the
first data symbols, takes the carrier through acquire once more and fails
its own header, so frame 1 reads search, acquire, search, acquire, search
with two header failures. The carrier still enters frame lock and delivers
frame 6 first. In the second, the one failure comes from a detection on
the noise in reacquire (clock 41,745) while the carrier is away, and
frame 6's header decodes as the test requires. A false detection may add a
visit to acquire with its own failure in every state that searches, so the
two tests now check what the rules fix. The refused header must fail
exactly once and each further visit to acquire at most once, and frame 6's
header must read as decoded and pending in ``HDR_STATUS`` when the carrier
enters acquire. Both pass at 8 and at 12 with the acquisition controller
unchanged.

``make test-top TOP_TESTS="top_noise_only_search +sir_probe"`` (10^5 symbol
periods at 50 Msym/s) was run with ``THRESH`` = 8 on the current design.
It counted 99,849 armed symbols, 32 local peaks above the threshold and
2,056 symbols above half the threshold, so r = 3.2e-4 and p_c = 2.1e-2,
against e^-4 = 1.8e-2 for an exponential metric. With ``+sir_probe`` the
correlator's checker ``sir_fs_corr_sva`` counts the armed symbols, those
above the threshold and above half of it, and the local peaks. Of the
headers, 29 failed, and the decoded ones corrected 6 bits in all, so 2 or 3
decoded. One pending window passed with SOF_MISS and LOCK_LOST, no retune
was made and the carrier never entered frame lock. With p_h = 0.0223 this gives
L = 9.8e-9 and F = 2.2e-10 per symbol period, about 40 false frames per
hour of noise at 50 Msym/s and 0.8 per hour at 1 Msym/s. In reacquire one
detection whose header decodes takes the carrier to frame lock (section
5.2), and that frame is delivered (frame synchronizer specification,
section 9), so a carrier that holds noise in reacquire delivers a false
frame at the rate r x p_h = 7.1e-6 per symbol period, for up to ``REACQ``
symbols. The same test at
``THRESH`` = 12, on the design before the energy-scaled threshold, gave
r = 9.0e-5 and p_c = 6.4e-3 (9 detections, 627 of 98,177 armed symbols),
L = 8.6e-10 and F = 1.9e-11, so the lower threshold raises the false-frame
rate about elevenfold. The window of three symbols (frame synchronizer
specification, section 8) triples L against a test at one symbol. Delivering only from the frame after the
confirming one divides F by 45 (1/p_h). With the test at one symbol and the
confirming frame delivered, F would be r x p_h x p_c x p_h = 3.3e-9. A
false lock lasts until the flywheel counts ``MISS`` + 1 misses in a row,
and each frame that it processes meanwhile is delivered when its header
decodes. The measured r comes from one run of 32 peaks and holds to about
20%. The share of headers that decoded after a detection on noise (2 or 3
of at most 32) lies above p_h, so F may be higher than computed.

The held expectation of the frame synchronizer gives a false pending
header a second chance to meet its window, because a later decoded header
no longer always drops it. This at most doubles the chance that a false
pending header is confirmed by a false SOF, so L and F above are bounded by
twice their values. At ``THRESH`` = 12 this gives L = 1.7e-9 and
F = 3.8e-11 per symbol period, about 7 false frames per hour of noise at
50 Msym/s. At 8 it gives L = 2.0e-8 and F = 4.4e-10, about 80 per hour. These
figures are computed from the probe counts above and were not measured on
the design with the held expectation.

The reset value of ``THRESH`` is 12 (0xC0 in U4.4), the test plan's
setting, at which every test of the suite passes. The acquisition
requirement favours a lower threshold: at 12 one settled SOF in four is
missed, so two missed SOFs in a row alone fail about one trial in sixteen,
and on the earlier designs named above ``make acq-trials`` passed 129 of 200
trials at 12 and 168 of 200 at 8. The price of 8 is the false-frame rate on
a carrier that holds noise alone, F = 2.2e-10 per symbol period at 8 against
1.9e-11 at 12. Because a replacing detection must have the larger
normalized metric (frame synchronizer specification, section 8), a false
peak no longer hides the true SOF that follows it. The reset value stays at
12 until ``top_multi_full_plan_thresh8`` and ``make noise-search-long`` at 8
have been run to the end on the current design, because the full plan lost
true headers of carrier 5 at 8 on the earlier design, as described above.

5.4 Search Filter and Mode Events
---------------------------------

The mode of a carrier has four bits, listed in the following table.

=====================  ===  ==================================================
Bit                    No.  Set
=====================  ===  ==================================================
``SIR_MODE_WIDE``      0    in search and in every phase of acquire, while the
                            carrier's wide flag is set (filter engine)
``SIR_MODE_TRACK``     1    in frame lock, track and hold (timing loop gear)
``SIR_MODE_CR_TRACK``  2    in track, and in a hold that returns to track
                            (carrier recovery gear)
``SIR_MODE_FOUND``     3    in every state but search
=====================  ===  ==================================================

Reacquire keeps the acquisition gears so that the loops can follow a
carrier that has moved while it was lost. After a restart the receivers
return to mode 0 (matched filter, acquisition gears).

The wide flag toggles when the dwell timer expires and when a settle
timeout returns the carrier from acquire. Search therefore alternates
between the matched and the search filter until a header decodes. It
starts on the matched filter. A dwell lasts ``SETTLE`` symbols, except the
first one after a restart or a queue overflow at roll-off 0.05, which ends
after 804 symbols (the shortest frame less ``SIR_MODE_DELAY`` and 32
symbols) when ``SETTLE`` is longer. The search filter then takes effect
1,060 symbols after the restart, which is before the SOF of frame 1 of a
carrier restarted 256 symbols before an SOF (the acquisition trials of
the test plan, section 2.1). At roll-off 0.05 the matched filter leaves a
carrier offset by 5% of the symbol rate or more with no timing signal
(timing specification, section 11), while the search filter of that
roll-off, the RRC of roll-off 0.35, keeps both band edges of a carrier
offset by up to 10% (filter engine specification, section 7).

The search filter passes a neighbour 20 dB stronger whose band starts at
the carrier's band edge at an ISR of 4.3 dB at roll-off 0.05, and the
matched filter at -35 dB or less, so search starts matched at every
roll-off. At offsets up to about 5% the matched filter also detects
better. A pending header and its confirming frame are filtered as their
SOFs were. The flag is cleared by a restart, by the ``HDR_OK`` of a
confirming header or in reacquire, by a settle timeout in frame lock and
by the reacquire timeout, so every new search after a lock starts matched.
The short first dwell is not taken again after a lock.

No unit ahead of the symbol queue reads the mode as a level. Every change
of a carrier's mode is sent on ``acq_mode`` as the carrier's full mode with
``acq_mode_seq`` = n + ``SIR_MODE_DELAY`` (256), modulo 4096, where n is the
seq of the symbol whose processing caused the change. The filter engine and
the timing unit apply it from that symbol index of the carrier on. The
symbol n is taken as listed in the following table.

=====================================  ========================================
Cause of the change                    n
=====================================  ========================================
frame synchronizer event               ``fs_evt_seq`` of the event
dwell, hold, reacquire and loss-of-    seq of the issued symbol that ends the
lock timers, hold entry and exit       timer or carries the sat flag
queue overflow, ``ENABLE`` = 0         seq of the carrier's last issued symbol
frame lock to track                    the later of the header result's
                                       ``fs_evt_seq`` and ``cr_lock_seq``
=====================================  ========================================

Track needs both the header count and the PLL lock, and the controller can
see the two meet in either order, depending on when the header result
arrives. Carrier recovery therefore returns with ``cr_lock`` the seq of the
symbol that raised it (``cr_lock_seq``), and the change to track is stamped
with the later of the two in the carrier's stream. At a header result, issue
is held at the frame's first data symbol plus the equalizer's look-ahead, so
a lock raised after that symbol is at most a few symbols later. A lock seq
up to 63 symbols after the header's ``fs_evt_seq`` counts as later, and any
other as earlier, which also keeps a lock that has stood for thousands of
symbols from being misread across the wrap of the seq.

``fs_evt_seq`` is a function of the carrier's own stream. It is the seq of
the symbol whose processing raised the event, and for a header result the
seq of that frame's first data symbol. A header result that comes from the
header-wait timeout (``HDRTO``, counted in clocks) is stamped the same way,
but whether the timeout fires depends on the load of the frame synchronizer,
so a mode change caused by it is deterministic only in its index, not in
whether it happens. An overflow and a disable are outside the accepted
plans and the stream, so their stamps are not. Events of one carrier that
the frame synchronizer merges carry the later of their seqs (frame
synchronizer specification, section 7).

Changes wait as one pending event per carrier, holding the mode and the
index, and leave one per clock, lowest carrier first, three clocks after the
event or symbol that caused them when nothing else is pending. A newer
change of a carrier replaces its pending one. This gives the same result at
the receivers as sending both, because a receiver also keeps one pending
event per carrier, and two changes that meet in the controller are far less
than ``SIR_MODE_DELAY`` symbols apart. For the same reason two changes of one
carrier less than ``SIR_MODE_DELAY`` symbols apart take effect as the later
one alone, so ``SETTLE`` must be at least 256 for the dwell to alternate the
filter. A restart drops the carrier's pending change, and
``acq_mode_gen`` is the carrier's generation when the event leaves.

5.5 Pulses
----------

Every entry to search asks for a steering clear, except by restart, by
disable, by a failed header in acquire and by a pending header whose window
passes, because no retune was made in these cases. Every entry to reacquire
asks for a loss-of-lock pulse. Requests wait as pending bits and leave one
per clock per bus, lowest carrier first. ``acq_clr_gen`` is the carrier's
generation when the pulse leaves. A restart drops the carrier's pending
requests. With no other request pending, a pulse leaves three clocks after
the event that caused the transition. The mixer bank takes a clear only
while ``rf_steer_en`` is high (front-end specification, section 1.4). With
steering off a clear changes nothing, sets no retune marker and starts no
settle wait.

6 Restart and Disable
=====================

A restart of carrier k sets, in the same clock, k's queue pointers, midpoint
register, bursts in flight, sequence number, spacing counter, barrier, state
machine, pending pulses and pending mode change to their reset values. No
steering clear and no mode event is sent,
because the mixer bank clears the steering and the receivers of the mode
return to mode 0 at the restart itself. A pair of k granted in the clock
before the restart is presented on ``iss`` in the restart clock with the
old generation, and the equalizer drops it. The state machine of k does not
count it. From the next clock on, no pair of k's previous generation is
presented on ``iss``. A timing sample of k on ``tim`` in the restart clock
can likewise carry the old generation, and the queue input drops it.

A carrier whose ``ENABLE`` setting is 0 stays in search, ignores events and
issues nothing.

7 Verification
==============

The unit testbench ``dv/unit/acq`` runs with ``make unit-acq``. It checks
every issued pair against the pairs sent, with its sequence number and flags,
the spacing rules on every issue, and the cases in the following table. The
checker ``sir_acq_ctrl_sva`` asserts the spacing rules, the decision of
every barrier against its own model of the budget of section 3.3 in 1/1024
pair, with the rounded drain d as stated there and taken from its formula
rather than from the tables, on unwrapped symbol indices, no issue of a
held barrier symbol before its expiry, every held wait within its expiry
and the 34 clocks of a grant among 16
requesters, reads of filled regions only, the count bound, no overflow of a
carrier within the plan outside its restart window, bursts in flight and
legal states. It also asserts that the queue input and the symbol counts of
the state machines take no item with an old generation or of a carrier
restarted in that clock. The issue proof (``make formal``, proof ``acq_issue``) and its
simulation copy (``sir_acq_issue_formal_sva``) hold every barrier from its
arrival, take the unit's own pass decisions, model the expiry in clocks, and take an expired barrier as spent, as the issue logic
does, so a barrier that is never released is not met again when the 12-bit
seq wraps 4096 symbols later.

With the plusarg ``+sir_probe`` the checker keeps the deepest fill of every
region over the whole simulation, resets included, and prints one line per
carrier at the end::

  SIR_PROBE squeue carrier=<k> deepest=<n> size=128

Both numbers count queue entries, each entry being one symbol (its midpoint
and on-time samples).

===============================================  ========================================
Case                                             Checked
===============================================  ========================================
Order, data and sequence numbers                 40 pairs of one carrier
Eight carriers backlogged                        one symbol every two clocks, round robin
Two carriers backlogged                          exactly eight clocks per carrier
Barrier                                          stops before seq 5, release, stale release
Room                                             queue count and bursts in flight at the
                                                 limit of 110 and one above, stale start and
                                                 end, start and end in one clock, restart
Overflow                                         carrier outside the plan, 129th pair
                                                 dropped, pulse, search, clear, queued pairs
                                                 intact
Long header wait                                 50 Msym/s, two bursts in flight, never
                                                 released: wait expires at 56 written,
                                                 room kept, backlog drained
Released header wait                             released before the bound, backlog gone
                                                 before the next SOF
Run of false SOFs                                50 Msym/s, two bursts in flight, a barrier
                                                 40 symbols after each of 12 waits, none
                                                 released, each a free detection: the
                                                 queue leaves room for a burst with one
                                                 in flight, then 4400 symbols past the
                                                 seq wrap with none held
Header waits by symbol index                     free barriers at symbols 361, 888 and
                                                 1358 and expected ones at 1453 and 2545,
                                                 and free ones at 300, 1309 and 1372 with
                                                 expected ones at 1453 and 2545, released
                                                 380 or 400 clocks after the hold, pairs
                                                 written evenly, in groups of 16 and with
                                                 irregular gaps: the outcome follows the
                                                 reference model of section 3.3 and is the
                                                 same for every timing
Replacing barrier                                a barrier 20 symbols after the held one
                                                 gets its charge back, by the model
Confirming wait behind free detections           free barriers at 328, 888 and 1358, the
                                                 confirming one at 1453: it holds and ends
                                                 by its release at every write timing
Every carrier waiting at once                    plan of section 3.3 from a restart, none
                                                 released: no overflow, room kept, depth
                                                 at most 74, every backlog gone
State machine                                    every transition of section 5.2 but the
                                                 pending timer, timers, wide and matched
                                                 alternation, pulses, pending header,
                                                 replacement, passed window, failed
                                                 confirming header
Mode events                                      mode and index of every change in the
                                                 state machine case: dwell toggles, settle
                                                 timeout, confirmation, loss-of-lock, hold
                                                 and reacquire timers, none for hold entry
                                                 and exit or a restart
Disabled carrier                                 no issue, stays in search
Restart in mid traffic                           backlog dropped, seq from 0, other carrier
                                                 untouched
Restart in the clock of an issue                 the granted pair is on ``iss`` once with
                                                 the old generation, a midpoint with the old
                                                 generation on ``tim`` is not paired, new
                                                 pairs from seq 0
===============================================  ========================================
