==============
Implementation
==============

1 Synthesis and Area
====================

Every unit is synthesized on its own with ``make synth-unit-<unit>``, with
the unit as the top and flattened, from ``syn/config.mk`` and
``syn/sir_demod.sdc`` (425 MHz, 2,353 ps, 50 ps uncertainty and the port
budgets of section 3.2). ``make synth-units`` then maps the top level around
the units (``syn/top.tcl``, which adds only the reset synchronizer), links
the twelve unit netlists under it and times the whole block with
``syn/sta.tcl``, so the paths between units are timed as in the full
design. Timing is the slow corner (SS, RVT) before placement with ideal
clocks. Both targets fail on negative slack and on a timing report without
its result line. The area script of ABC is used (``ABC_AREA=1``), because
the flow's speed script took over 30 minutes per unit.

Recovery and removal on the asynchronous reset pins are not timed before
placement, because there the synchronized reset is one unbuffered net with
the fanout of the block. They are timed where the reset tree exists, in each
layout run and in ``make sta-block`` (section 4).

``make -j2 synth-units ABC_AREA=1`` was run on the design at commit
15f6e2d. It stopped when the frame synchronizer missed by -13.9 ps on its
header output (section 2), before the demapper, the output buffer and the
link of the top level. Those two units were then synthesized on the same
commit with ``make synth-unit-<unit> ABC_AREA=1``. The header output was
then registered, and the frame synchronizer met on the design at commit
e632357. Only the frame synchronizer's RTL differs between the two
commits, so ``make synth-units ABC_AREA=1`` was run on e632357 with the
other eleven unit runs of 15f6e2d taken as they were (``make -o
synth-unit-<unit>``), and it met (section 2.1). The filter engine's run
took 26 min and 8.6 GB at its peak in ABC, beside other builds.

The frame synchronizer and carrier recovery were changed after that, for
coasted frames, and both were synthesized again with ``make
synth-unit-<unit> ABC_AREA=1`` on the design at commit ec19d2b, whose RTL
is the current one. Carrier recovery met. The frame synchronizer missed by
-17.9 ps on the path to ``fs_bar_free`` (section 2). ``make synth-units``
was not run again on that design.

1.1 Area per Unit
-----------------

The cells, flip-flops, RAM macros and area of the twelve units (``make
synth-unit-<unit> ABC_AREA=1``, the frame synchronizer and carrier recovery
on commit ec19d2b and the others on 15f6e2d) are listed in the following table. The area includes the macros. The top level adds only the
reset synchronizer.

=================  =========  ==========  ======  ===========
Unit                   Cells  Flip-flops  Macros  Area (um^2)
=================  =========  ==========  ======  ===========
``regfile``           99,757      13,753       7     13,437.2
``mixer_bank``       204,044       7,094       0     23,643.5
``cic_bank``         212,412      31,161       0     28,958.9
``filter_engine``    449,431      36,865      86     73,007.5
``timing``           110,265      13,215       0     14,693.1
``acq_ctrl``          67,263       8,449      16     13,020.5
``equalizer``        206,706      14,692      28     27,267.9
``frame_sync``       227,209      26,595      16     34,117.5
``header_dec``         3,654         632       0        633.9
``carrier_rec``       59,775       8,018       0      8,112.0
``demapper``          27,882       3,174       0      3,667.6
``out_buf``           47,735       7,404      16     10,910.2
twelve units       1,716,133     171,052     169    251,469.8
=================  =========  ==========  ======  ===========

The block comes to about 1.71 million cells, against the plan's early
estimate of 250,000 to 400,000 (no area target is set). The count depends on
the mapping script. With the speed script the mixer bank came to 154,948
cells and 19,226 um^2 (before its frequency register, 512 flip-flops fewer)
and the output buffer to 42,341 cells. The largest contributions are the
filter engine with its 127-tap RRC filter, the multipliers of the mixer bank
(96 of them, 32 for the NCO's first-order correction) and of the equalizer,
the frame synchronizer's two-lane job engine, and the flip-flops of the
sixteen CIC lanes (four 40-bit integrators and combs per rail, and an 8-pair
FIFO per lane).

1.2 State in Flip-Flops
-----------------------

The constant tables and the per-carrier state held in flip-flops of the
register file, mixer bank, CIC bank, header decoder and output buffer were
reviewed. The register file's shadow settings (16 x 320 bits) sit in a RAM
behind ``sir_ram_1r1w``, one row per carrier. The following stay in
flip-flops:

- the active settings, because every unit reads its carriers' fields in the
  same clock
- the statistics counters (16 x 8 x 32 bits), because up to eleven event
  sources update them in one clock
- the CIC pair FIFOs (16 x 8 x 68 bits), because all sixteen lanes can push
  a pair in the same clock
- the output buffer's 64 frame descriptors (2.2 kbit), which are looked up
  by carrier in the read stage every clock
- the NCO quarter-wave tables (64 x 15 bits, two per lane), which are
  constant logic


2 Timing
========

Eleven units met 425 MHz in their own runs (``make synth-unit-<unit>
ABC_AREA=1``) with the current port budgets, at the slow corner before
placement, carrier recovery on the design at commit ec19d2b and the others
on 15f6e2d. The frame synchronizer missed by -17.9 ps on ec19d2b, and had
met at +59.3 ps on e632357 with the same path as its worst. No unit has a path from an input to an output. The worst slack of
each path group is listed in the following table, in ps.

=================  ================  ================  ====================
Unit               Port to register  Register to port  Register to register
=================  ================  ================  ====================
``regfile``                +1,140.3            +408.1              +1,111.4
``mixer_bank``             +1,202.5            +385.6              +1,280.7
``cic_bank``                 +943.8            +495.0              +1,470.4
``filter_engine``            +751.8            +286.8                +178.4
``timing``                   +246.8            +460.0                +825.1
``acq_ctrl``                  +80.8             +61.8                +649.7
``equalizer``              +1,617.8            +459.6                +630.3
``frame_sync``               +359.0             -17.9                +816.4
``header_dec``             +1,331.5            +463.3              +1,310.1
``carrier_rec``              +683.8            +284.1                +956.6
``demapper``                 +657.2            +468.7              +1,207.9
``out_buf``                  +322.8            +455.5                +883.2
=================  ================  ================  ====================

The worst path of each unit is listed in the following table. The timing
report of a unit run is ``synth-<unit>/timing.rpt`` in the build folder, with
the ten worst endpoints of each group.

=================  ==========  ==============================================  ==================================
Unit               Slack (ps)  Start point                                     End point
=================  ==========  ==============================================  ==================================
``regfile``            +408.1  ``rf_restart_car[2]`` (register)                port ``rf_restart_car[2]``
``mixer_bank``         +385.6  ``valid_pipe[5]``                               port ``mix_sat[10]``
``cic_bank``           +495.0  ``cic_valid`` (register)                        port ``cic_valid``
``filter_engine``      +178.4  ``u_ctx_hb.key_car_q[3]``                       ``u_ctx_rrc.cnt_q[1]``
``timing``             +246.8  port ``fe_tag[2]``                              ``step_q[159]``
``acq_ctrl``            +61.8  ``u_queue.u_ram_samples.g_macro.rd_bank_q[1]``  port ``iss_mid_i[15]``
``equalizer``          +459.6  ``emit_d[0][6]``                                port ``eq_valid``
``frame_sync``          -17.9  ``u_fly.u_annotate.fs_bar_car[0]``               port ``fs_bar_free``
``header_dec``         +463.3  ``hd_out_bits[0]``                              port ``hd_out_code[18]``
``carrier_rec``        +284.1  ``u_blend.u_block.out_valid``                   port ``cr_skip_valid``
``demapper``           +468.7  ``late_s11[56]``                                port ``dm_skip_car[0]``
``out_buf``            +322.8  port ``rf_restart_car[1]``                      ``head_q[72]``
=================  ==========  ==============================================  ==================================

A path to an output port has the 600 ps that the budgets give a sending run,
so nine of the twelve units have their worst slack there. On 15f6e2d the
frame synchronizer's header-decoder valid left the lane's register through
the lane select and the test of the carrier's header state, a 16-to-1
multiplexer by carrier, and reached the port at 613.9 ps (-13.9 ps). The
header outputs now leave a port register. The frame synchronizer's worst
path now runs from the barrier's carrier register through the per-carrier
free flags to the port ``fs_bar_free``. On ec19d2b the mapping drives the
carrier select through five buffers in a row, and the path reaches the port
at 617.9 ps, which misses the 600 ps budget. The RTL of that path did not
change between the two commits, and it has not been mended.
The acquisition controller's worst path leaves the bank register of its
sample RAM wrapper through the read multiplexer. The filter engine's worst
path, from the carrier key of the half-band context store to the count of
the RRC context store, is the only register-to-register path of the twelve
units below +600 ps.

2.1 Linked Block
----------------

``make synth-units ABC_AREA=1`` on commit e632357 (section 1) met 425 MHz
at the slow corner before placement, with no negative slack on 193,741 data
endpoints. The 115,032 reset endpoints are not timed there (section 1). The worst slack
of each path group of the block is listed in the following table.

====================  ==========  ==========================================  ================================
Path group            Slack (ps)  Start point                                 End point
====================  ==========  ==========================================  ================================
register to register      +178.4  ``u_filter_engine/u_ctx_hb.key_car_q[3]``   ``u_filter_engine/u_ctx_rrc.cnt_q[1]``
register to port          +455.5  ``u_out_buf/m_axis_tvalid``                 port ``m_axis_tvalid``
port to register          +653.0  port ``m_axis_tready``                      ``u_out_buf/range_q``
====================  ==========  ==========================================  ================================

The block's ports have the same budgets as a run's (section 3.2). Between
units a path is timed whole, so it has more room than the two budgets that
a cut between runs gives it.

3 Layout Runs
=============

3.1 Partitioning
----------------

The block is laid out unit by unit at the full count of 16 carriers, from
``syn/config.mk`` and ``syn/sir_demod.sdc``, because the linked block of
about 1.4 million cells is far larger than a 24 GB layout machine takes. A
unit past about 50,000 cells is laid out as its submodules, and a repeated
block is laid out once. The repeated blocks are one NCO, one complex
multiplier, one CIC lane, one rail of the Farrow interpolator, one part of
eight products of the RRC filter's MAC, one lane of the RRC filter's
pre-add, one multiplier slot of the equalizer FIR and one slot of the
equalizer tap update. The two lanes of the frame-sync estimator differ in
their ``LANE`` parameter, so each is laid out. The arbiters, schedulers,
context files with forwarding and output muxes keep their full 16-carrier
width.

Each run has a config ``syn/pnr/<run>.mk``, which includes
``syn/config.mk``, names the top module of the run and cuts child instances
out of it (``syn/pnr/evert.tcl``). A cut instance is laid out in a run of
its own, and its pins become ports of the run with the unit's port delays.
An output of the run that is wired straight to inputs or constants (a
settings bus passed on to a cut instance, or a pin of one cut instance wired
to a pin of another) holds no logic of the run. It is removed, with any
input left without a load, and the connection is left to the level above.
Without this feedthrough rule the filter engine's cut-out runs had up to
28,000 port bits, most of them three copies of the 5,120-bit settings bus,
and a die sized to its pins with the cells packed into one corner did not
route.

The RRC filter's fold (60,963 cells before the split) is split into its
delay line (``sir_fe_fold_window``) and one pre-add per lane
(``sir_fe_fold_pre``), and the equalizer tap update (70,511 cells) into its
four slots (``sir_eq_tapupd_slot``). The correlator (``fs_corr``, 51,805
cells) is split into its front, its lag window (``sir_fs_corr_window``) and
its detector (``sir_fs_corr_detect``), which sum to about 65,000 cells
because logic is no longer optimised across the cuts.

The runs are mapped with the ABC area script, as in ``make synth``, and a
die with thousands of ports is sized by ``syn/pnr/die_area.py`` to fit its
pins. The clock pin is placed first, alone at the middle of the bottom edge,
and no other pin is placed within 1.5 um of it on that edge
(``syn/pnr/clock_pin.tcl``). With every pin one track apart, the first
layouts of ``fe_sched`` (8,196 cells) and ``mix_top`` (6,312 cells) each had
two router violations, metal spacing on M4 at the die edge between the
clock pin and its neighbours (of the 5,120-bit settings bus in
``fe_sched``), and both met with the clock pin placed alone.

A run needs up to about 15 GB and up to several hours on 2 cores, so ``make
pnr`` is not run in CI.

3.2 Port Budgets
----------------

Every run is timed at 425 MHz with 50 ps of clock uncertainty for setup and
hold, at the WC and BC corners. A path cut between two runs is timed in part
by each, so the port budgets are set by two rules. The maximum output delay
of the sending run and the maximum input delay of the receiving run must sum
to at least the period less the uncertainty (2,303 ps). The minimum input
delay of the receiving run must not exceed the uncertainty less the sending
run's minimum output delay, which is the earliest change that the sender's
hold check allows at its port. The budgets are stated once, in
``syn/sir_demod.sdc``, and are listed in the following table.

==========================================  ==========  ==============================================================================
Budget                                      Value (ps)  Reason
==========================================  ==========  ==============================================================================
register to output port of the sending run         600  clock latency, clock to output and output buffers, with room for a multiplexer
net between two runs                                50  no run contains it
maximum input delay                                650  the two above
maximum output delay                             1,703  period less uncertainty less 600
minimum output delay                                 0  the port changes no earlier than 50 ps after the edge
minimum input delay                                 50  uncertainty less the minimum output delay
==========================================  ==========  ==============================================================================

A cut path therefore has 600 ps on the sending side and 1,653 ps on the
receiving side. The maximum delays sum to 2,353 ps, 50 ps more than the
rule needs, and the minimum input delay equals the earliest change that the
sender allows. A path from an input to an output of one run gets no time at
all and fails in its run, because it can be the middle of a chain of runs
whose parts would each meet. The block's own ports get the same budgets. In
a unit run the reset input is the synchronized reset, so recovery and
removal are timed against these budgets. At the top level the asynchronous
reset is a false path.

3.3 Hold Repair
---------------

Hold is repaired to 45 ps on global-route parasitics, because the extraction
after detailed routing lowers hold at BC by up to about 25 ps and the flow
does not repair timing after detailed routing. With the earlier margin of
20 ps, ``make pnr-header_dec`` ended at -2.9 ps hold at BC.

The limit on buffers inserted by timing repair is raised to 60% of the
instances (``syn/pnr/repair.tcl``), because most register-to-register paths
with no logic between them need a hold buffer at 50 ps uncertainty. It is
raised to 100% in ``fe_ctx_hb``, where every data pin of the context macros
holds 50 ps past the clock. Repair that stops at the limit is started once
more, because ``fe_ctx_hb`` needs more hold buffers than one call of the
repair may insert (10,546 in its clock-tree step, 8,024 of them in the first
call).

The port delays are taken from the clock edge at the clock port of a run,
while its flip-flops are clocked at the end of its own clock tree. A path
from an input port therefore needs a hold delay of about the run's clock
insertion delay, and a path to an output port loses that delay from its
600 ps. In the clock-tree step of ``make pnr-out_buf`` on the design at
commit 047ce4d the insertion delay to ``u_pack.in_range_s1`` was 374 ps at
WC, 10,374 endpoints violated hold before repair, 5,673 hold buffers were
inserted, and the path from the input ``dm_tag[23]`` to that flip-flop was
left at -317.5 ps of hold slack. The repair on global-route parasitics then
inserted 3,574 more hold buffers and met hold with the 45 ps margin.

3.4 Runs
--------

The 54 runs of ``syn/pnr/runs.mk`` are listed in the following table with
their size after the flow's synthesis (``make pnr-synth-<run>``) and the
state of their layout. Sizes marked * were taken on a design of this
release, the others on the design before the 127-tap filter. ``make
sta-block`` can use a run only if it was laid out with the current budgets
on the design being timed (section 3.5). A run that met with the earlier
port delays (section 3.6) has not been laid out again with the current
budgets, and its layout says so.

==================  =================  =================================  ================================================================  ======================================  ==================================================================
Run                 Unit               Top module                         Cut out                                                           Cells                                   Layout
==================  =================  =================================  ================================================================  ======================================  ==================================================================
``fe_ctx_hb``       ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_hb``)                                                                        4,889 * (with the engine's own logic)   not relaid, met with the earlier port delays
``fe_top``          ``filter_engine``  ``sir_filter_engine``              all nine children                                                 284 *                                   not laid out
``tim_top``         ``timing``         ``sir_timing``                     ``u_farrow_i``, ``u_farrow_q``, ``u_gain``, ``u_loop``, ``u_mu``  46,274 *                                held
``fs_corr``         ``frame_sync``     ``sir_fs_corr``                    ``u_window``, ``u_detect``                                        16,921 *                                held
``fs_corr_window``  ``frame_sync``     ``sir_fs_corr_window``                                                                               30,720 *                                held
``fs_corr_detect``  ``frame_sync``     ``sir_fs_corr_detect``                                                                               17,391 *                                held
``acq_ctrl``        ``acq_ctrl``       ``sir_acq_ctrl``                                                                                     49,422                                  held
``out_buf``         ``out_buf``        ``sir_out_buf``                                                                                      41,856                                  no result, run at 047ce4d not finished
``eq_top``          ``equalizer``      ``sir_equalizer``                  ``u_fir``, ``u_tapupd``, ``u_error``, ``u_centre``                44,957 *                                held
``fe_ctx_rrc``      ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_rrc``)                                                                       30,470 * (with the engine's own logic)  no result, run not finished
``fe_ctx_comp``     ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_comp``)                                                                      24,898 * (with the engine's own logic)  no result, run not finished
``fe_sched``        ``filter_engine``  ``sir_fe_sched``                                                                                     2,465                                   missed setup at commit 91b7b90 (section 3.5)
``fe_comp``         ``filter_engine``  ``sir_fe_comp``                                                                                      27,040                                  not laid out
``fe_halfband``     ``filter_engine``  ``sir_fe_halfband``                                                                                  16,712                                  not relaid, met with the earlier port delays
``fe_rrc``          ``filter_engine``  ``sir_fe_rrc``                     ``u_fold``, ``u_mac``                                             7,934 *                                 not laid out
``fe_rrc_fold``     ``filter_engine``  ``sir_fe_fold`` (127 taps)         ``u_window``, ``*.u_pre``                                         132 *                                   not relaid, met with the earlier port delays
``fe_rrc_window``   ``filter_engine``  ``sir_fe_fold_window`` (127 taps)                                                                    22,088 *                                not laid out
``fe_rrc_pre``      ``filter_engine``  ``sir_fe_fold_pre`` (127 taps)                                                                       15,140 *                                met with the current budgets at commit 91b7b90
``fe_rrc_mac``      ``filter_engine``  ``sir_fe_mac`` (RRC instance)      ``*.u_part``                                                      9,389 *                                 not laid out
``fe_mac_part``     ``filter_engine``  ``sir_fe_mac_part``                                                                                  31,381 *                                stopped in detailed routing (first attempt)
``fe_coef``         ``filter_engine``  ``sir_fe_coef``                                                                                      20,777                                  not laid out
``fe_inbuf``        ``filter_engine``  ``sir_fe_inbuf``                                                                                     6,263                                   missed setup at commit 91b7b90 (section 3.5)
``tim_loop``        ``timing``         ``sir_timing_loop``                                                                                  27,174                                  held
``tim_farrow``      ``timing``         ``sir_timing_farrow``                                                                                19,351                                  not relaid, met with the earlier port delays
``tim_gain``        ``timing``         ``sir_timing_gain``                                                                                  5,129                                   not relaid, met with the earlier port delays
``tim_mu``          ``timing``         ``sir_timing_mu``                                                                                    8,955                                   met with the current budgets
``fs_top``          ``frame_sync``     ``sir_frame_sync``                 ``u_corr``, ``u_est``                                             25,945 *                                held
``fs_lane``         ``frame_sync``     ``sir_fs_lane`` (lane 0)           ``u_jobs``, ``u_derot``                                           39,884 *                                held
``fs_lane1``        ``frame_sync``     ``sir_fs_lane`` (lane 1)           ``u_jobs``, ``u_derot``                                           not sized                               held
``fs_jobs``         ``frame_sync``     ``sir_fs_jobs`` (lane 0)                                                                             18,351                                  held
``fs_jobs1``        ``frame_sync``     ``sir_fs_jobs`` (lane 1)                                                                             not sized                               held
``fs_derot``        ``frame_sync``     ``sir_fs_derot``                                                                                     13,693                                  not relaid, met with the earlier port delays
``fs_est``          ``frame_sync``     ``sir_fs_est``                     ``g_lane*``                                                       18,986 *                                held
``eq_fir``          ``equalizer``      ``sir_eq_fir``                     ``*.u_tap``                                                       4,443 *                                 not relaid, met with the earlier port delays
``eq_fir_tap``      ``equalizer``      ``sir_eq_fir_tap``                                                                                   16,321 *                                held
``eq_tapupd``       ``equalizer``      ``sir_eq_tapupd``                  ``*.u_slot``                                                      1,183 *                                 not relaid, met with the earlier port delays
``eq_tapupd_slot``  ``equalizer``      ``sir_eq_tapupd_slot``                                                                               16,140 *                                held
``eq_error``        ``equalizer``      ``sir_eq_error``                                                                                     25,656                                  held
``eq_centre``       ``equalizer``      ``sir_eq_centre``                                                                                    25,116 *                                held
``cr_top``          ``carrier_rec``    ``sir_carrier_rec``                ``u_blend``, ``u_derotate``                                       33,747 *                                not laid out
``cr_blend``        ``carrier_rec``    ``sir_cr_blend``                                                                                     12,630                                  not laid out
``cr_derotate``     ``carrier_rec``    ``sir_cr_derotate``                                                                                  15,390                                  not relaid, met with the earlier port delays
``rf_top``          ``regfile``        ``sir_regfile``                    ``u_plan``, ``u_stats``, ``u_loop``                               48,878 (before ``u_loop`` was cut out)  held
``rf_loop``         ``regfile``        ``sir_rf_loop``                                                                                      not sized                               held
``rf_stats``        ``regfile``        ``sir_rf_stats``                                                                                     30,527                                  not laid out
``rf_plan``         ``regfile``        ``sir_rf_plan``                                                                                      13,397 *                                met with the current budgets at commit 91b7b90
``demapper``        ``demapper``       ``sir_demapper``                                                                                     27,842                                  met with the current budgets at commit 7b8b1e2
``cic_top``         ``cic_bank``       ``sir_cic_bank``                   ``g_lane*``                                                       5,320 *                                 missed setup at commit 7b8b1e2 (section 3.5)
``cic_lane``        ``cic_bank``       ``sir_cic``                                                                                          16,995                                  missed setup at commit 7b8b1e2 (section 3.5)
``mix_top``         ``mixer_bank``     ``sir_mixer_bank``                 ``g_lane*``                                                       3,553 *                                 missed setup at commit 7b8b1e2 (section 3.5)
``mix_nco``         ``mixer_bank``     ``sir_nco``                                                                                          6,364                                   met with the current budgets at commit 7b8b1e2
``mix_cmul``        ``mixer_bank``     ``sir_cmul``                                                                                         10,889                                  met with the current budgets at commit 15f6e2d
``header_dec``      ``header_dec``     ``sir_header_dec``                                                                                   3,666                                   met with the current budgets at commit 15f6e2d
``reset_sync``      top level          ``sir_reset_sync``                                                                                   5                                       met with the current budgets
==================  =================  =================================  ================================================================  ======================================  ==================================================================

A run marked held belongs to the acquisition controller, the frame
synchronizer, the equalizer, the timing unit or the register file, whose RTL
is being changed in this release, and it will be laid out on the changed
design. A run marked not laid out has not been started, because only two or
three runs fit in the memory of the machine beside the other builds. Each
run gets at most two attempts, and a run that misses gets one fix to its
config, or a change to its RTL, before the second. Of the 54 runs, 46 must
still be laid out with the current budgets on the design to be timed, all
but ``header_dec``, ``mix_cmul``, ``demapper``, ``mix_nco``, ``rf_plan``,
``fe_rrc_pre``, ``reset_sync`` and ``tim_mu`` (section 3.5), before ``make
sta-block`` can pass.

3.5 Results with the Current Budgets
------------------------------------

The runs in the following table were laid out with the current budgets
(``make pnr-<run>``, slack in ps). ``header_dec`` and ``mix_cmul`` were
laid out on the design at commit 15f6e2d, and ``demapper`` and ``mix_nco``
on the design at commit 7b8b1e2, ``rf_plan``, ``fe_rrc_pre``,
``fe_inbuf`` and ``fe_sched`` on 91b7b90. ``reset_sync`` and ``tim_mu`` were
laid out on an earlier design of this release, and their top modules are
unchanged at commit 15f6e2d. The RTL of every run in the table is that of the
current design. ``cic_lane``, ``cic_top`` and ``mix_top`` were laid out on
7b8b1e2 in their first attempt with the current budgets and missed setup at
both corners, and ``fe_inbuf`` and ``fe_sched`` on 91b7b90 in theirs;
their failing paths have not been read. The setup slack of ``header_dec`` at WC is set
by its registered outputs, which have 600 ps.

==============  ======  ========  =======  ========  =======  =================  ======
Run              Cells  WC setup  WC hold  BC setup  BC hold  Router violations  Result
==============  ======  ========  =======  ========  =======  =================  ======
``header_dec``   6,519    +299.0   +128.9    +455.3    +40.3                  0  met
``mix_cmul``    11,145    +353.7   +140.4    +473.0    +41.2                  0  met
``demapper``    42,321    +170.9   +133.5    +415.4    +37.0                  0  met
``mix_nco``      7,433    +289.8   +129.7    +450.9    +37.8                  0  met
``cic_lane``    25,300    -161.5   +102.4    -103.3    +35.2                  0  missed
``cic_top``      9,946    -499.4   +108.7    -259.1    +42.6                  0  missed
``mix_top``      8,899    -225.7    +77.3    -132.9    +38.3                  0  missed
``rf_plan``     19,576    +277.3   +137.8    +443.0    +38.9                  0  met
``fe_rrc_pre``  34,395    +275.8   +149.0    +434.2    +45.8                  0  met
``fe_inbuf``    16,209    -265.3   +129.8      +9.1    +28.8                  0  missed
``fe_sched``    10,016    -445.4   +115.4    -229.9    +31.2                  0  missed
``reset_sync``      18    +392.9   +142.6    +503.1    +42.4                  0  met
``tim_mu``       9,483    +361.3   +143.0    +480.7    +40.2                  0  met
==============  ======  ========  =======  ========  =======  =================  ======

3.6 Results with the Earlier Port Delays
----------------------------------------

The runs in the following table have finished, each from ``make pnr-<run>``
with the hold margin of 45 ps and the earlier port delays (900 ps maximum on
every port, 250 ps minimum on inputs and 60 ps on outputs), which did not
keep the sums of the two rules of section 3.2. Slack is given in ps, and
cells are counted after layout without fill and tap cells. ``mix_top``,
``fe_sched``, ``rf_plan`` and ``fe_rrc_pre`` have since been laid out with
the current budgets (section 3.5). Each of the others must be before ``make
sta-block`` can use it.

===============  ======  ========  =======  ========  =======  =================  ======
Run               Cells  WC setup  WC hold  BC setup  BC hold  Router violations  Result
===============  ======  ========  =======  ========  =======  =================  ======
``fe_sched``      8,176     +49.7    +85.3    +296.9    +37.0                  0  met
``fs_derot``     18,522    +150.9    +66.5    +341.4    +38.9                  0  met
``mix_top``       6,229    +258.8    +53.8    +395.4    +41.2                  0  met
``tim_gain``      7,912    +295.2    +61.6    +888.0    +41.9                  0  met
``tim_farrow``   20,622    +469.2    +79.1    +998.8    +38.4                  0  met
``fe_halfband``  23,900     +88.3    +87.3    +266.9    +40.1                  0  met
``fe_rrc_pre``   22,142    +689.4   +107.0  +1,068.3    +45.4                  0  met
``cr_derotate``  15,517    +949.6    +79.4  +1,194.9    +39.3                  0  met
``fe_rrc_fold``     319    +268.3   +120.9    +396.5    +41.3                  0  met
``eq_tapupd``     2,586    +134.2    +69.0    +307.7    +46.9                  0  met
``eq_fir``        4,957  +1,003.1   +112.8  +1,224.3    +41.3                  0  met
``rf_plan``      18,268    +803.7    +85.0  +1,130.8    +39.2                  0  met
``fe_ctx_hb``    15,744    +151.4    +65.6    +343.7    +38.2                  0  met
===============  ======  ========  =======  ========  =======  =================  ======

``fe_rrc_fold``, ``eq_tapupd`` and ``eq_fir`` were laid out from the design
at the start of this release's work. ``rf_plan`` met on its first attempt
and ``fe_ctx_hb`` on its second, both on a later design of this release.

3.7 Run Configurations and Open Runs
------------------------------------

The level-step output of ``tim_gain`` is registered, so the timing unit's
output leaves one clock later. Before that change the first layout of
``tim_gain`` (7,931 cells) missed setup by 157 ps at WC on a combinational
path from the input ``out_car_s13`` through the gain selection to the output
``gain_i_s13``, and the second layout met.

The derotator sums each slot's store address one clock ahead, from the slot
registers, so the address leaves ``fs_derot`` through a multiplexer only.
Before that change the first layout of ``fs_derot`` (18,307 cells) missed
setup by 4.5 ps at WC on a combinational path from the input
``iss_slot_q`` through an adder to the output ``st_rd_addr``, which got only
the 503 ps left by the earlier 900 ps input and output delays and the 50 ps
uncertainty. The second layout met.

The config of ``reset_sync`` sets the die by size and clears the
utilization that the shared config sets. With both set, its first run
stopped at the floorplan.

``make pnr-fe_ctx_hb`` has 1,500 port bits and 5,084 cells after synthesis
(20,733 before the feedthrough rule). Its config (``syn/pnr/fe_ctx_hb.mk``)
sets the core to 30% utilization (7,958 um^2), because at 40% the 15
context macros with their halos take 3,145 of the 5,975 um^2 of core. At
40% the first run on the current design stopped in the clock-tree step.
Repair inserted 9,356 hold buffers (8,130 in its first call), and detailed
placement then failed on seven cells, six of them input buffers. The second
run met. Its clock-tree step inserted 8,513 hold buffers and ended with hold
met at 45 ps, its global route had no overflow, and detailed routing took
1 h 56 min on 2 cores at a peak of 5.4 GB, from 3,502 violations after its
first iteration through 727, 533 and 12 to none after its fifth. A run on a
slightly earlier design (1,498 port bits, 5,041 cells) had no overflow in
global routing and met hold at 45 ps after the clock-tree step, but detailed
routing had 1,104 violations after its first iteration and the run did not
finish.

``make pnr-fe_ctx_rrc`` has 8,238 port bits and 30,470 cells after
synthesis. The macros of the RRC context file need hold buffers on every
data pin, as in ``fe_ctx_hb``. The first run, in a core of 19,418 um^2
sized from its cells, inserted 34,612 of them in its clock-tree step
(24,810 in its first call), which took the run to 74,089 cells, with hold
met at 45 ps and +325.9 ps of setup slack. Its global route did not
converge. After 5, 10, 15 and 20 extra iterations 1,956, 1,758, 1,781 and
1,862 global-routing cells still overflowed, mostly with the context buses
between the RRC filter's ports and the macros, and the run was stopped in
that step. The second run has the core at 25% utilization and places the
cells at a density of 0.35 (``syn/pnr/fe_ctx_rrc.mk``), to leave room for
the hold buffers. It was started, and it has no recorded result. At about
74,000 cells its detailed router can need more memory than the machine has
beside other runs.

The config of ``fe_ctx_comp`` sets a core utilization of 30% for the same
reason as in ``fe_ctx_hb``. Its first run was started, and it has no
recorded result.

The first run of ``make pnr-fe_mac_part`` (31,381 cells after synthesis)
ended its global route with +298.0 ps of clock slack and was stopped in
detailed routing after about an hour with no progress at the lowest
priority, so it has no result. ``make pnr-fs_jobs`` had no setup violation
after global routing and was stopped in detailed routing when the machine
ran out of memory (the router at about 7 GB beside other runs), so it has no
result. An earlier run of ``make pnr-cic_top`` was stopped in detailed
placement and has no result either.

4 Assembled-Block Timing
========================

``make sta-block`` times the block as a whole from the layout runs. The RTL
is elaborated with its hierarchy (``syn/block.py``), and every instance that
a run lays out takes that run's routed netlist. A run that cuts instances
out becomes a wrapper around its own netlist, with the cut instances and the
nets that the feedthrough rule left to the level above. The routed netlists
are linked under the top level, each run's extraction is read under every
instance that the run stands for, and ``syn/sta_block.tcl`` times the block
with propagated clocks at WC and BC for setup, hold, recovery and removal.
The reset tree is timed from the synchronizer's flip-flop through the nets
of the top level to the buffered reset tree inside every run. The nets of
the top level between the runs are not laid out, so they carry pin loads
only and no buffers, and the clock reaches every run's clock pin at the
same time. ``make sta-block BLOCK_TOP=<module>`` times one unit or run in
the same way.

Where several runs lay out one module with other parameters (the three
context files of the filter engine, and the two lanes of the frame-sync
estimator with their job slots), each run names the instance paths it
stands for in its config (``SIR_PNR_INSTANCE``). The parameters that a
run's top was laid out with are not compared with those of its instances,
because the frontend names and orders cells differently in another
elaboration. The pins of every instance of a run are compared with the
ports of its netlist, and instances of one run are compared with each
other.

The target fails on a missing routed netlist or extraction, on an instance
laid out by no run or by several, on a run port that matches no pin, on
instances of one run that elaborate differently, on a check without a
constrained path, and on negative slack. It cannot pass until every run has
been laid out again with the current budgets and has met. On the design at
commit 15f6e2d, with the layouts of ``header_dec`` and ``mix_cmul`` made on
that commit, the elaboration found no assembly error and the target stopped
before timing, because the other 52 runs had no routed netlist and
extraction.

``make sta-block BLOCK_TOP=sir_header_dec`` timed the layout of
``header_dec`` at commit 15f6e2d from its routed netlist and extraction. It
gave the same setup and hold slack as the run, with recovery and removal as
listed in the following table (slack in ps).

======  ========  ========  ========  =======
Corner     Setup      Hold  Recovery  Removal
======  ========  ========  ========  =======
WC        +299.0    +128.9  +1,478.4   +135.4
BC        +455.3     +40.3  +1,570.4    +60.8
======  ========  ========  ========  =======

``make sta-block BLOCK_TOP=sir_cmul`` on the layout of ``mix_cmul`` at that
commit and ``make sta-block BLOCK_TOP=sir_timing_mu`` on the layout of
``tim_mu`` gave the same setup and hold slack as their runs. Neither run has
a flip-flop with a reset.
Timed alone, ``sir_reset_sync`` fails in ``make sta-block``, because its
reset input is a false path and no recovery check is left.

5 Gate-Level Checks
===================

The whole block netlist is too large for the simulators here. Icarus was
stopped at 15.6 GB while it still elaborated it, and Verilator took over 5
minutes and 2 GB on an 81,000-cell unit before any C++ was compiled. ``make
gate-x`` is therefore run on the units that drive the control outputs
(``make gate-x-units``), and ``make gate-sim`` runs unit netlists under
their unit testbenches. It uses ``syn/models/sir_asap7_seq.v`` for the
sequential cells, because Verilator does not schedule the PDK's flip-flop
primitives as registers.

On the netlists of the design before the changes of this release, the
header decoder passed its 19,032 checks and carrier recovery its 36, and
from unknown state the register file had PREADY, PSLVERR and irq known from
the second clock. The output buffer's TLAST was unknown from reset until the
first read of its data RAM. TLAST is now held low while TVALID is low, and
on the current design (``make synth-unit-out_buf ABC_AREA=1``, 47,735 cells)
``make gate-x-out_buf`` printed TVALID and TLAST known from the first clock
to the end of its 79 clocks.
