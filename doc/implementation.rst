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

``make synth`` synthesizes every unit also after one has missed, then
links the block and fails unless every unit and the block met. It maps with
the area script of ABC by default (``ABC_AREA`` in the Makefile), as the
layout runs do. A run from a clean checkout with the flow's default, the
speed script, stopped after 61 minutes when the timing unit missed by
-202.0 ps from an input to a register, which the area script maps at
+246.8 ps on the same RTL.

The units were synthesized with ``make synth-unit-<unit> BUILD=...`` on the
release design at commit 95a89b4, while other builds ran, and all twelve
met (sections 1.1 and 2). The filter engine's first run was ended by the
machine running out of memory in ABC (it needs about 8.6 GB) and was run
again alone. ``make synth-link`` then linked and timed the whole block, which
met at +263.4 ps on 196,934 data endpoints (section 2.1 gives the earlier
linked run by path group), so each step of ``make synth`` met on this design,
though not in one run of the target.

1.1 Area per Unit
-----------------

The cells, flip-flops, RAM macros and area of the units (``make
synth-unit-<unit>`` on commit 95a89b4) are listed in the following table. The
area includes the macros. The top level adds only the reset synchronizer.

=================  =========  ==========  ======  ===========
Unit                   Cells  Flip-flops  Macros  Area (um^2)
=================  =========  ==========  ======  ===========
``regfile``          102,478      13,886       7     13,675.3
``mixer_bank``       195,282       7,093       0     22,837.4
``cic_bank``         202,357      31,196       0     27,916.0
``filter_engine``    440,370      36,866      86     72,509.1
``timing``           110,837      13,236       0     14,671.7
``acq_ctrl``          69,413       9,516      16     13,425.4
``equalizer``        164,636      15,735      28     23,915.5
``frame_sync``       225,902      26,473      16     33,967.6
``header_dec``         3,654         632       0        633.9
``carrier_rec``       58,148       7,988       0      7,945.3
``demapper``          27,882       3,174       0      3,667.6
``out_buf``           47,735       7,404      16     10,910.2
twelve units       1,648,694     173,199     169    246,075.0
=================  =========  ==========  ======  ===========

The block comes to about 1.65 million cells, against the plan's early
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

All twelve units met 425 MHz in their own runs (``make synth-unit-<unit>``)
with the current port budgets, at the slow corner before placement, on the
release design at commit 95a89b4. No unit has a path from an input to an
output. The worst slack of each path group is listed in the following table,
in ps.

=================  ================  ================  ====================
Unit               Port to register  Register to port  Register to register
=================  ================  ================  ====================
``regfile``                  +872.4            +244.5              +1,081.6
``mixer_bank``             +1,218.4            +378.7              +1,281.0
``cic_bank``                 +414.8            +495.0                +968.2
``filter_engine``            +759.3            +295.3                +263.4
``timing``                   +118.7            +460.0                +731.5
``acq_ctrl``                 +404.1            +416.3                +744.3
``equalizer``                +571.6            +459.6                +953.0
``frame_sync``               +413.1            +397.4                +853.9
``header_dec``             +1,331.5            +463.3              +1,310.1
``carrier_rec``              +768.5            +290.7                +843.6
``demapper``                 +657.2            +468.7              +1,207.9
``out_buf``                  +322.8            +455.5                +883.2
=================  ================  ================  ====================

The frame synchronizer's barrier free flag now leaves a register (it missed
by -17.9 ps before), and the acquisition controller reads each carrier's
head sample one clock ahead into a register, so its outputs no longer pass
the RAM's read multiplexer (+61.8 ps before). The timing unit's thinnest
path runs from an input to a register. The timing report of a unit run is
``synth-<unit>/timing.rpt`` in the build folder, with the ten worst
endpoints of each group.

2.1 Linked Block
----------------

On commit e632357, before this release's port-path changes, ``make synth-units`` met 425 MHz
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

==================  =================  =================================  ================================================================  ======================================  ========================================================================================================================
Run                 Unit               Top module                         Cut out                                                           Cells                                   Layout
==================  =================  =================================  ================================================================  ======================================  ========================================================================================================================
``fe_ctx_hb``       ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_hb``)                                                                        4,889 * (with the engine's own logic)   no result: passed the clock-tree step, detailed routing ended by lack of memory; misses setup on ``ready`` (section 3.7)
``fe_top``          ``filter_engine``  ``sir_filter_engine``              all nine children                                                 284 *                                   missed setup at commit 7ae699d (WC -151.2), paths into the scheduler
``tim_top``         ``timing``         ``sir_timing``                     ``u_farrow_i``, ``u_farrow_q``, ``u_gain``, ``u_loop``, ``u_mu``  46,274 *                                not laid out with the current RTL, a run was stopped in the clock-tree step
``fs_corr``         ``frame_sync``     ``sir_fs_corr``                    ``u_window``, ``u_detect``                                        16,921 *                                not laid out, screen clean
``fs_corr_window``  ``frame_sync``     ``sir_fs_corr_window``                                                                               30,720 *                                not laid out, screen clean
``fs_corr_detect``  ``frame_sync``     ``sir_fs_corr_detect``                                                                               17,391 *                                not laid out, screen clean
``acq_ctrl``        ``acq_ctrl``       ``sir_acq_ctrl``                                                                                     49,422                                  not laid out with the current RTL, a run was stopped in the clock-tree step
``out_buf``         ``out_buf``        ``sir_out_buf``                                                                                      41,856                                  no result, a run at commit 3f07944 was stopped in global routing
``eq_top``          ``equalizer``      ``sir_equalizer``                  ``u_fir``, ``u_tapupd``, ``u_error``, ``u_centre``                44,957 *                                not laid out with the current RTL, a stopped run had WC -170.3 setup after the clock-tree step
``fe_ctx_rrc``      ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_rrc``)                                                                       30,470 * (with the engine's own logic)  not laid out with its current config
``fe_ctx_comp``     ``filter_engine``  ``sir_fe_ctx`` (``u_ctx_comp``)                                                                      24,898 * (with the engine's own logic)  missed setup at commit cbd84c5 (WC -261.8) on ``ready``
``fe_sched``        ``filter_engine``  ``sir_fe_sched``                                                                                     2,465                                   missed setup at commit 91b7b90 (WC -445.4), paths from inputs to outputs
``fe_comp``         ``filter_engine``  ``sir_fe_comp``                                                                                      27,040                                  not laid out, screen clean
``fe_halfband``     ``filter_engine``  ``sir_fe_halfband``                                                                                  16,712                                  not laid out with the current RTL, screen clean
``fe_rrc``          ``filter_engine``  ``sir_fe_rrc``                     ``u_fold``, ``u_mac``                                             7,934 *                                 met at commit 8df20b8
``fe_rrc_fold``     ``filter_engine``  ``sir_fe_fold`` (127 taps)         ``u_window``, ``*.u_pre``                                         132 *                                   met at commit 7ae699d
``fe_rrc_window``   ``filter_engine``  ``sir_fe_fold_window`` (127 taps)                                                                    22,088 *                                not laid out, screen clean
``fe_rrc_pre``      ``filter_engine``  ``sir_fe_fold_pre`` (127 taps)                                                                       15,140 *                                met at commit 91b7b90, not laid out with the current RTL
``fe_rrc_mac``      ``filter_engine``  ``sir_fe_mac`` (RRC instance)      ``*.u_part``                                                      9,389 *                                 met at commit 3f07944, not laid out with the current RTL
``fe_mac_part``     ``filter_engine``  ``sir_fe_mac_part``                                                                                  31,381 *                                not laid out, screen clean
``fe_coef``         ``filter_engine``  ``sir_fe_coef``                                                                                      20,777                                  not laid out, screen clean
``fe_inbuf``        ``filter_engine``  ``sir_fe_inbuf``                                                                                     6,263                                   missed setup at commit 91b7b90 (WC -265.3), RAM read to output
``tim_loop``        ``timing``         ``sir_timing_loop``                                                                                  27,174                                  not laid out, screen clean
``tim_farrow``      ``timing``         ``sir_timing_farrow``                                                                                19,351                                  met at commit 3f07944
``tim_gain``        ``timing``         ``sir_timing_gain``                                                                                  5,129                                   met at commit 400563f
``tim_mu``          ``timing``         ``sir_timing_mu``                                                                                    8,955                                   met with the current budgets
``fs_top``          ``frame_sync``     ``sir_frame_sync``                 ``u_corr``, ``u_est``                                             25,945 *                                not laid out with the current RTL, a run was stopped in global routing
``fs_lane``         ``frame_sync``     ``sir_fs_lane`` (lane 0)           ``u_jobs``, ``u_derot``                                           39,884 *                                not laid out, screen clean
``fs_lane1``        ``frame_sync``     ``sir_fs_lane`` (lane 1)           ``u_jobs``, ``u_derot``                                           not sized                               not laid out, screen clean
``fs_jobs``         ``frame_sync``     ``sir_fs_jobs`` (lane 0)                                                                             18,351                                  not laid out, screen clean
``fs_jobs1``        ``frame_sync``     ``sir_fs_jobs`` (lane 1)                                                                             not sized                               not laid out, screen clean
``fs_derot``        ``frame_sync``     ``sir_fs_derot``                                                                                     13,693                                  not laid out with the current RTL, screen clean
``fs_est``          ``frame_sync``     ``sir_fs_est``                     ``g_lane*``                                                       18,986 *                                not laid out, screen clean
``eq_fir``          ``equalizer``      ``sir_eq_fir``                     ``*.u_tap``                                                       4,443 *                                 met at commit 3f07944
``eq_fir_tap``      ``equalizer``      ``sir_eq_fir_tap``                                                                                   16,321 *                                not laid out, screen clean
``eq_tapupd``       ``equalizer``      ``sir_eq_tapupd``                  ``*.u_slot``                                                      1,183 *                                 not laid out with the current budgets, input to output (screen -223.4)
``eq_tapupd_slot``  ``equalizer``      ``sir_eq_tapupd_slot``                                                                               16,140 *                                not laid out, screen clean
``eq_error``        ``equalizer``      ``sir_eq_error``                                                                                     25,656                                  not laid out, register to output (screen -216.8)
``eq_centre``       ``equalizer``      ``sir_eq_centre``                                                                                    25,116 *                                not laid out, screen clean
``cr_top``          ``carrier_rec``    ``sir_carrier_rec``                ``u_blend``, ``u_derotate``                                       33,747 *                                not laid out, screen clean
``cr_blend``        ``carrier_rec``    ``sir_cr_blend``                                                                                     12,630                                  not laid out, screen clean
``cr_derotate``     ``carrier_rec``    ``sir_cr_derotate``                                                                                  15,390                                  met at commit 3f07944
``rf_top``          ``regfile``        ``sir_regfile``                    ``u_plan``, ``u_stats``, ``u_loop``                               48,878 (before ``u_loop`` was cut out)  not laid out, screen clean
``rf_loop``         ``regfile``        ``sir_rf_loop``                                                                                      not sized                               not laid out, screen clean
``rf_stats``        ``regfile``        ``sir_rf_stats``                                                                                     30,527                                  not laid out, screen clean
``rf_plan``         ``regfile``        ``sir_rf_plan``                                                                                      13,397 *                                met at commit 91b7b90
``demapper``        ``demapper``       ``sir_demapper``                                                                                     27,842                                  met at commit 7b8b1e2
``cic_top``         ``cic_bank``       ``sir_cic_bank``                   ``g_lane*``                                                       5,320 *                                 met at commit 46d2dd9
``cic_lane``        ``cic_bank``       ``sir_cic``                                                                                          16,995                                  not laid out with the current RTL, screen clean
``mix_top``         ``mixer_bank``     ``sir_mixer_bank``                 ``g_lane*``                                                       3,553 *                                 met at commit 400563f
``mix_nco``         ``mixer_bank``     ``sir_nco``                                                                                          6,364                                   met at commit 400563f
``mix_cmul``        ``mixer_bank``     ``sir_cmul``                                                                                         10,889                                  met at commit 15f6e2d, not laid out with the current RTL
``header_dec``      ``header_dec``     ``sir_header_dec``                                                                                   3,666                                   met at commit 15f6e2d
``reset_sync``      top level          ``sir_reset_sync``                                                                                   5                                       met with the current budgets
==================  =================  =================================  ================================================================  ======================================  ========================================================================================================================

A run listed as met at a commit was laid out with the current budgets on
that commit, and the RTL of its top and its cut-out children is the same on
the release design at commit 95a89b4 (``cic_top`` differs only in
formatting). A run listed as screen clean has no path from an input to an
output and no register-to-output path below +200 ps in the screen of
section 3.8 on the release design, and has not been laid out with its
current RTL. Of the 54 runs, 14 have met with the current budgets and the
release RTL. ``fe_sched`` and ``fe_inbuf`` missed with the release RTL.
``fe_top`` and ``fe_ctx_comp`` missed on earlier commits, and the paths that
failed are unchanged on the release design. The other 36 have no result
with the current budgets and the release RTL, so ``make pnr`` and ``make
sta-block`` fail. The cell counts were taken before this release's
port-path changes.

3.5 Results with the Current Budgets
------------------------------------

The runs in the following table were laid out with the current budgets
(``make pnr-<run>``, slack in ps), each on the commit given. Release RTL
says whether the RTL of the run is that of the release design at commit
95a89b4. ``reset_sync`` and ``tim_mu`` were laid out on an earlier design of
this release, and their top modules are unchanged since. Cells are counted
after layout without fill and tap cells.

===============  =======  ======  ========  =======  ========  =======  =================  ======  ===========
Run              Commit    Cells  WC setup  WC hold  BC setup  BC hold  Router violations  Result  Release RTL
===============  =======  ======  ========  =======  ========  =======  =================  ======  ===========
``header_dec``   15f6e2d   6,519    +299.0   +128.9    +455.3    +40.3                  0  met     yes
``demapper``     7b8b1e2  42,321    +170.9   +133.5    +415.4    +37.0                  0  met     yes
``reset_sync``   earlier      18    +392.9   +142.6    +503.1    +42.4                  0  met     yes
``tim_mu``       earlier   9,483    +361.3   +143.0    +480.7    +40.2                  0  met     yes
``rf_plan``      91b7b90  19,576    +277.3   +137.8    +443.0    +38.9                  0  met     yes
``cr_derotate``  3f07944  16,041    +243.6   +103.1    +426.8    +35.0                  0  met     yes
``eq_fir``       3f07944   6,558    +334.7   +117.0    +472.1    +41.1                  0  met     yes
``tim_farrow``   3f07944  21,305    +335.2   +134.4    +464.3    +37.6                  0  met     yes
``tim_gain``     400563f  10,113    +101.7   +127.9    +467.0    +42.9                  0  met     yes
``mix_nco``      400563f   7,668    +284.8   +128.1    +448.8    +37.8                  0  met     yes
``mix_top``      400563f   8,729    +109.8   +115.9    +376.4    +43.7                  0  met     yes
``cic_top``      46d2dd9  11,470    +101.8   +122.2    +426.5    +41.6                  0  met     yes
``fe_rrc_fold``  7ae699d     460    +313.5   +107.0    +471.9    +43.9                  0  met     yes
``fe_rrc``       8df20b8     228    +364.7   +100.3    +494.0    +43.8                  0  met     yes
``fe_sched``     91b7b90  10,016    -445.4   +115.4    -229.9    +31.2                  0  missed  yes
``fe_inbuf``     91b7b90  16,209    -265.3   +129.8      +9.1    +28.8                  0  missed  yes
``fe_top``       7ae699d     766    -151.2    +57.6     -99.1    +27.4                  0  missed  no
``fe_ctx_comp``  cbd84c5  27,650    -261.8   +127.8    -147.3    +33.1                  0  missed  no
``mix_cmul``     15f6e2d  11,145    +353.7   +140.4    +473.0    +41.2                  0  met     no
``fe_rrc_pre``   91b7b90  34,395    +275.8   +149.0    +434.2    +45.8                  0  met     no
``fe_rrc_mac``   3f07944  15,541    +322.8   +134.9    +462.9    +40.8                  0  met     no
``cic_lane``     7b8b1e2  25,300    -161.5   +102.4    -103.3    +35.2                  0  missed  no
===============  =======  ======  ========  =======  ========  =======  =================  ======  ===========

``fe_sched`` misses on paths from its restart, store-ready and step inputs
to its commit, reservation and read outputs, and ``fe_inbuf`` on its RAM
read through a 16-way bank select to ``rd_data``. A mend that registered
these outputs delayed the engine's output by one clock, and with it
``top_loops_reacquire_timing_move`` and ``top_return_timing_move_miss0``
delivered a frame wrong after a return, which both did not before, so it
was not taken. ``fe_sched`` met at WC +146.9 ps with it. ``fe_top`` misses
on the step and the stores' ready, lock and pending terms from its inputs
to the scheduler's pins. ``cic_lane``, ``mix_cmul``, ``fe_rrc_pre`` and
``fe_rrc_mac`` have changed RTL and have not been laid out again.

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

The three context-file runs (``fe_ctx_hb``, ``fe_ctx_comp`` and
``fe_ctx_rrc``) lay out ``sir_fe_ctx``, whose data pins of the context
macros hold 50 ps past the clock on top of the clock uncertainty, and whose
``old_ctx`` inputs reach the shadow register 50 ps after the clock. Both
need chains of hold buffers at BC. The platform keeps every xp67 cell out of
use, the hold buffers ``HB1xp67`` to ``HB4xp67`` among them, so repair built
the chains from ``BUFx2``. With the current budgets the clock-tree step of
``make pnr-fe_ctx_hb`` inserted 16,802 of them, and detailed placement
failed on 614 cells (``DPL-0036``), nearly all within 20 um of the bottom
edge, where 363 of the 1,384 pins had been placed. The configs of the three
runs now let ``HB4xp67`` back in (about 37 ps at BC against 11 ps for
``BUFx2``, in 1.4 times the area), keep the other xp cells out, place at a
density of 0.40 and put the pins six tracks apart (``fe_ctx_rrc``: 25%,
0.35 and two tracks, for its 8,238 port bits). ``fe_ctx_hb`` then passed
the clock-tree step with 5,148 hold buffers and hold met at 44.4 ps, and its
global route had no overflow. Its detailed routing was ended by the
machine running out of memory, so it has no result.
``fe_ctx_comp`` has no macros (256 bits by 16 entries stay in flip-flops).

The three runs miss setup on the output ``ready`` whatever the floorplan,
because ``ready`` compares the inputs ``want_valid``, ``want_car`` and
``want_gen`` with the stored key, which is a path from input ports to an
output port. ``make pnr-fe_ctx_comp`` on the design at commit cbd84c5 routed
with no violation and met hold, and missed setup only there, by -261.8 ps at
WC and -147.3 ps at BC. The mend needs the comparison against a registered
copy of the wanted key on the scheduler's side, and it has not been made.
``fe_ctx_rrc`` has not been run with its current config.

The first run of ``make pnr-fe_mac_part`` (31,381 cells after synthesis)
ended its global route with +298.0 ps of clock slack and was stopped in
detailed routing after about an hour with no progress at the lowest
priority, so it has no result. ``make pnr-fs_jobs`` had no setup violation
after global routing and was stopped in detailed routing when the machine
ran out of memory (the router at about 7 GB beside other runs), so it has no
result. An earlier run of ``make pnr-cic_top`` was stopped in detailed
placement and has no result either.

3.8 Port Paths before Layout
----------------------------

A run fails setup on any path from an input port to an output port, and on
a path from a register to an output port that takes more than the 600 ps of
its budget less the run's clock insertion delay. ``make
pnr-screen-<run>`` synthesizes a run as its layout does and times the
netlist with the run's SDC and ideal clocks (``syn/pnr/screen.tcl`` through
``tools/pnr_screen.py``). It prints the worst slack of each of the four port
groups, the number of input-output port pairs with a path between them, and
the worst path of each group with the RTL signals at its ends. On runs laid
out with the current budgets, a plain registered output lost 136 to 164 ps
of slack from the screen to the routed result, and up to 245 ps in larger
runs (clock insertion delay, the load of the flip-flop and the output
buffer), so a register-to-output slack below about +200 ps in the screen
fails after layout. The screen does not time hold, recovery or removal.

Every run's ports were screened on the design at commit 3f07944, and 22 of
the 37 runs screened had negative slack before layout. Most of these paths
are created by the cut: glue logic of a parent run between its own inputs,
or a register, and the pins of a child that is laid out in another run. A
generation or restart check on the way from a child's output to another
child's input, a decode of the bus address into a child's strobe, and a
handshake formed from the step of the engine and a stored key are typical.
They were moved into the child that uses them, computed one clock ahead
from registers, or registered with the same cycle behaviour at the unit's
ports. The state of each run is listed in section 3.4.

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
