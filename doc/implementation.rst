Washoe-CI implementation
########################

Washoe-CI is implemented with the stock OpenROAD flow scripts on IHP SG13G2 at 64 MHz. Synthesis runs in
Yosys with the slang frontend, and timing is analysed by OpenSTA inside OpenROAD. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve the whole block and every unit
synthesized alone.

Flow set-up
===========

The sources are the file list of the build (``rtl/wci_large.f`` or ``rtl/wci_small.f``). ``syn/config.mk``
expands the nested lists into ``VERILOG_FILES`` and turns the ``+incdir+`` entries into
``VERILOG_INCLUDE_DIRS``. The defines are ``SYNTHESIS``, which compiles the assertion macros out, and
``WCI_SG13G2``, which maps ``wci_clock_gate`` to the platform cell ``sg13g2_lgcp_1``.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - packages, packed structs and interfaces of the RTL
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - without it Yosys maps adders to slow ripple chains
   * - ``SYNTH_KEEP_MODULES``
     - the thirteen units below ``wci_top``
     - area and flops are reported per unit
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_*_LIBS``
     - ``RM_IHPSG13_1P_256x48_c2_bm_bist``, ``RM_IHPSG13_1P_512x32_c2_bm_bist``
     - SRAM macros behind ``wci_ram_1p``
   * - ``CORNERS``
     - ``slow fast``
     - 1.08 V and 125 °C, 1.32 V and -40 °C (SRAM -55 °C)
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold repair margin at the fast corner
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 35 %, 0.60
     - room for the SRAM halos and the reset and enable buffer trees
   * - ``MACRO_PLACE_HALO``
     - 20 µm
     - half the platform default, to keep the die of the tree and FFT units small
   * - ``FILL_CELLS``
     - ``sg13g2_fill_1 sg13g2_fill_2``
     - decap cells break rule M1.b of the sign-off deck
   * - ``NUM_CORES``
     - ``nproc`` unless given
     -
   * - ``TMPDIR``
     - ``/tmp``
     - ABC hangs on a long temporary path

The slang frontend names every module after its instance path (``wci_fft$wci_top.u_fft``), so the kept
modules are listed under those names. The SRAM macros are black boxes in synthesis and are timed from their
Liberty models.

The power grid (``syn/pdn.tcl``) is the platform grid with one addition for the macros. Their ``VDD!``,
``VDDARRAY!`` and ``VSS!`` pins are Metal4 stripes, which horizontal Metal5 stripes join to the TopMetal1
straps of the core grid. ``VDDARRAY!`` is tied to ``VDD`` because the block has one supply.

Running
=======

Both targets call the flow with ``syn/config.mk`` and write below ``SYN_WORK``.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - synthesizes the large build and writes the report below
   * - ``make synth SYN_TOP=wci_fft``
     - synthesizes one unit alone with its struct ports as the boundary
   * - ``make synth SYN_BUILD=small``
     - synthesizes the small build
   * - ``make pnr-unit SYN_TOP=wci_fft``
     - runs the flow on one top from synthesis to the final report (floorplan, placement, clock tree,
       routing)
   * - ``make pnr-report SYN_TOP=wci_fft``
     - checks a finished layout of that top against the sign-off criteria (see Layout report)
   * - ``make pnr-large-fft``
     - runs ``pnr-unit`` and then ``pnr-report`` for one unit of one build, below
       ``PNR_WORK/large-fft``
   * - ``make pnr``
     - runs ``pnr-<build>-<unit>`` for every unit of both builds, except ``wci_fft`` of the small
       build, whose netlist is the same as in the large build

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
   * - ``SYN_TOP``
     - ``wci_top``
   * - ``SYN_BUILD``
     - ``large``
   * - ``SYN_WORK``
     - ``$(BUILD_DIR)/syn``
   * - ``PNR_WORK``
     - ``$(BUILD_DIR)/pnr``
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
   * - ``NUM_CORES``
     - ``nproc``

``make synth`` runs the flow's ``synth`` stage and then ``syn/report.tcl`` on the synthesized netlist. The
report is ``logs/ihp-sg13g2/<top>_<build>/base/synth_report.log`` below ``SYN_WORK`` and the Yosys
statistics per unit are ``reports/ihp-sg13g2/<top>_<build>/base/synth_stat.txt``. The report gives the
area, the cell, flop, clock-gate and macro counts, the flops per instance below the top, the worst setup
slack and total negative slack at the slow corner, the worst path of each class (register to register,
input to register, register to output, input to output), the worst endpoint of each instance, and the
three worst paths in full. The target fails when ``check_setup -unconstrained_endpoints`` finds an
endpoint without a check or a port delay, and when an output port that is not tied off has no setup path
at the slow corner or no hold path at the fast corner.

The netlist is not placed yet, so the report differs from sign-off timing in three ways. The recovery and
removal checks are not timed, because the reset nets have no buffers yet. They are false paths, which
``check_setup`` does not count as unconstrained. High-fanout nets are buffered in memory by
``repair_design -pre_placement`` before timing, because the synchronized reset also reaches data logic in
several units and its fanout of thousands of pins gives hundreds of nanoseconds of slew until it is
buffered.
The netlist on disk is not changed. Wires have no parasitics, so the slack is optimistic by the wire delay.

Layout report
-------------

``make pnr-report`` reads a layout that ``make pnr-unit`` has finished below ``SYN_WORK``, with the same
``SYN_TOP``, ``SYN_BUILD`` and ``SYN_WORK``. It runs ``syn/pnr_report.tcl`` in OpenROAD through the flow
and writes nothing below ``SYN_WORK``. Its own log is ``pnr-report/<top>_<build>.log`` below
``BUILD_DIR``. The script loads ``6_final.odb`` with ``6_final.sdc`` and the extracted parasitics
``6_final.spef``, propagates the clock as the final report does, and reads the flow's metrics files
``5_2_route.json`` and ``6_report.json``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
     - Pass criterion
   * - Unrouted nets
     - nets of two or more pins without a wire in ``6_final.odb``
     - none
   * - Router DRC violations
     - ``detailedroute__route__drc_errors``
     - none
   * - Unconstrained endpoints
     - ``check_setup -unconstrained_endpoints``
     - none
   * - Output ports that are not tied off, per corner
     - setup and hold paths of the routed design
     - every port has both
   * - Worst setup and hold slack, slow and fast corner
     - OpenSTA on the routed design, per corner
     - not negative
   * - Worst recovery and removal slack, slow and fast corner
     - paths whose check role is ``recovery`` or ``removal``
     - at least one path of each, every asynchronous pin that is not tied off has both, not negative
   * - Timed endpoints, per corner and check
     - endpoints with a path of that check
     - the same number at both corners, for setup and for hold
   * - Total negative slack and failing endpoints, per corner and check
     - sum over the endpoints with negative slack
     - reported
   * - Instance area and count (standard cells, macros), die area
     - ``finish__design__instance__*``, ``finish__design__die__area``
     - reported

The target fails when a file, a metric, a corner or the check role of a path is missing or cannot be
read, when a metric is not a number, when a pass criterion is missed, and when the worst setup or hold
slack over both corners differs by more than 1 ps from the flow's own figure in ``6_report.json``, which
would mean that the script timed other data than the final report.

Constraints
===========

The clock ``clk`` is 15.625 ns on ``clk_i`` with 0.25 ns of setup uncertainty. Every other port has its own
minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max delay
     - Min delay
     - Reason
   * - APB inputs (``paddr_i`` to ``pprot_i``)
     - 6.25 ns in
     - 0.2 ns in
     - host in the same clock domain, 40 % of the period for its logic and wiring
   * - APB outputs (``prdata_o``, ``pready_o``, ``pslverr_o``)
     - 6.25 ns out
     - -0.2 ns out
     - host decode and setup, 0.2 ns host hold
   * - ``pdm_data_i``, ``tdm_data_i``
     - 7.8 ns in
     - 0 ns in
     - sampled tens of cycles after they settle, half the period left to the pad side
   * - ``pdm_clk_o``, ``tdm_bclk_o``, ``tdm_fsync_o``, ``link_data_o``, ``link_active_o``, ``bin_tx_o``,
       ``bin_active_o``, ``rcv_data_o``, ``rcv_en_o``, ``irq_o``, ``status_*``
     - 7.8 ns out
     - 0 ns out
     - change at most once per PDM edge, link bit, radio bit or receiver bit
   * - ``bt_strobe_i``, ``bt_data_i``, ``bin_strobe_i``, ``bin_data_i``
     - 5 ns max delay to the synchronizer, hold not timed
     - 0 ns in
     - asynchronous
   * - ``rst_ni`` of ``wci_top``
     - false path
     - false path
     - asynchronous assertion, release retimed by ``wci_reset_sync``

The two back-telemetry pins enter one two-stage synchronizer together, and so do the two radio pins. The
5 ns limit keeps these routes short, so the skew within each pair stays far below one bit time.

When a unit is synthesized or laid out alone, every input except ``clk_i``, the back-telemetry pins and
the radio pins arrives 4.7 ns (30 % of the period) after the edge, with a minimum of 0.2 ns, and every
output is required 4.7 ns before the next edge, with a minimum of -0.2 ns. Nearly every unit output comes
from a flop and the top adds only wiring, so 30 % covers the far side. A combinational path through a
unit (``busy_o`` from a tick strobe, for example) keeps 40 % of the period. The ``rst_ni`` of a unit is
the output of ``wci_reset_sync`` and is released on a clock edge, so it is timed like the other unit
inputs, with the recovery and removal checks of the unit flops and its data paths into the unit logic.
Paths between units are timed exactly only in the synthesis of the whole block.

In the flow, the floorplan stage times the netlist before the reset nets are buffered. ``PRE_FLOORPLAN_TCL``
(``syn/floorplan_pre.tcl``) therefore removes the recovery and removal checks for the floorplan repair, and
``POST_FLOORPLAN_TCL`` (``syn/floorplan_post.tcl``) restores them before the constraints are written for
placement. From placement on, every stage times them against the input delay of ``rst_ni``.

Results
=======

Timing figures are setup slack at the slow corner on the synthesized netlist, with the report steps
above. All figures change with the RTL and are renewed by running the target again. The synthesis
figures of the whole block were taken at commit a49b5d1, whose ``rtl/`` and ``syn/`` folders equal those
of the current tree.

Large build
-----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Target
   * - Cells (with macros and clock gates)
     - 184,112
     - ``make synth``
   * - Area, standard cells
     - 3.15 mm²
     - ``make synth``
   * - Area, SRAM macros (2 x 256x48, 8 x 512x32, 1 x 256x16)
     - 0.81 mm²
     - ``make synth``
   * - Flops
     - 28,590
     - ``make synth``
   * - Clock gates (``sg13g2_lgcp_1``)
     - 667
     - ``make synth``
   * - Worst setup slack, slow corner
     - +3.584 ns (``pdm_data_i[0]`` to a CIC integrator of ``wci_pdm``)
     - ``make synth``
   * - Worst register-to-register slack, slow corner
     - +4.374 ns (FFT buffer SRAM to the butterfly of ``wci_fft``)
     - ``make synth``
   * - Total negative slack, slow corner
     - 0 ns
     - ``make synth``

The slowest register-to-register paths start at the SRAM read data of the FFT buffers. The macro needs
5.3 ns from clock to output at the slow corner, so the butterfly input logic behind it has about 6 ns. The
worst input path is ``pdm_data_i`` into the CIC integrators, under the 7.8 ns input delay of that pin.

The synchronized reset drives data paths in ``wci_fft``, ``wci_env``, ``wci_feat``, ``wci_tree`` and
``wci_arb`` and the enables of their unit clock gates, through ready outputs that are held low while their
unit is in reset (``bin_ready_o`` of ``wci_env``, for example). These are single-cycle paths after reset
release. Their slack depends on the insertion delay of the reset tree, so they are timed exactly only in
the layout of each unit, from ``rst_ni`` under the input delay of the unit inputs. The synthesis of the
whole block times them from the flop of ``wci_reset_sync`` with the reset nets buffered only in memory.

Small build
-----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Target
   * - Cells (with macros and clock gates)
     - 167,783
     - ``make synth SYN_BUILD=small``
   * - Area, standard cells
     - 3.17 mm²
     - ``make synth SYN_BUILD=small``
   * - Area, SRAM macros (2 x 256x48)
     - 0.14 mm²
     - ``make synth SYN_BUILD=small``
   * - Flops
     - 34,079
     - ``make synth SYN_BUILD=small``
   * - Clock gates
     - 1,062
     - ``make synth SYN_BUILD=small``
   * - Worst setup slack, slow corner
     - +3.854 ns (``pdm_data_i`` to a CIC integrator)
     - ``make synth SYN_BUILD=small``
   * - Worst register-to-register slack, slow corner
     - +4.078 ns (FFT buffer SRAM to the butterfly of ``wci_fft``)
     - ``make synth SYN_BUILD=small``
   * - Total negative slack, slow corner
     - 0 ns
     - ``make synth SYN_BUILD=small``

The small build has more flops and more standard-cell area than the large one, because its tree images
are kept in flops. It has no ``wci_aco``, so ``rcv_data_o`` and ``rcv_en_o`` are tied low and have no timed
path.

Flops per unit
--------------

The flop counts of the large build come from ``make synth`` with the unit boundaries kept. They are the
Yosys statistics per unit module in ``synth_stat.txt`` and agree with the count per instance in the report.
Every flop of the netlist is an ``sg13g2_dfrbpq_1``. A unit flop is clocked when the unit clock gate in the
top is enabled, and a flop counted as behind a local gate is clocked only when a gate inside the unit is
enabled as well (a flop RAM row on a write, for example). ``wci_ctl`` has no unit gate and its other flops
are clocked in every cycle. The areas of ``wci_fft``, ``wci_tree`` and ``wci_aco`` contain their SRAM
macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
     - Behind a local gate
     - Area (µm²)
   * - ``wci_ctl``
     - 3,133
     - 2,806
     - 226,245
   * - ``wci_pdm``
     - 2,613
     - 1,564
     - 270,441
   * - ``wci_fe``
     - 830
     - 0
     - 154,401
   * - ``wci_fft``
     - 3,117
     - 2,560
     - 452,056
   * - ``wci_env``
     - 3,464
     - 1,950
     - 378,213
   * - ``wci_feat``
     - 952
     - 0
     - 202,173
   * - ``wci_tree``
     - 1,119
     - 0
     - 795,453
   * - ``wci_arb``
     - 165
     - 0
     - 26,171
   * - ``wci_sel``
     - 1,809
     - 720
     - 193,073
   * - ``wci_map``
     - 5,782
     - 5,276
     - 428,182
   * - ``wci_stim``
     - 2,650
     - 0
     - 444,982
   * - ``wci_link``
     - 742
     - 0
     - 65,372
   * - ``wci_bil``
     - 295
     - 0
     - 59,805
   * - ``wci_aco``
     - 1,916
     - 1,204
     - 257,194

Units alone
-----------

Each unit was also synthesized alone with ``make synth SYN_TOP=wci_<unit>``, under the port budget given
in the constraints before the ``rst_ni`` of a unit was timed, so no row has a path from ``rst_ni``. Every
path class meets timing. The slacks are in ns at the slow corner. The input path
of ``wci_ctl`` is the back-telemetry pin under its 5 ns limit. The rows of ``wci_pdm``, ``wci_fe``,
``wci_map``, ``wci_env``, ``wci_fft``, ``wci_feat``, ``wci_stim`` and ``wci_bil`` come from ``make synth
SYN_TOP=wci_<unit>``, and the rows of ``wci_ctl``, ``wci_tree``, ``wci_arb``, ``wci_sel`` and ``wci_link``
from ``syn/report.tcl`` run on the synthesis step of their layouts, which is the same flow step. The row
of ``wci_bil`` was taken at df38669 on the current RTL, and ``make synth SYN_TOP=wci_bil`` wrote the same
``1_2_yosys.v`` in both builds. The rows of ``wci_ctl``, ``wci_sel`` and ``wci_stim`` were taken before
the timebase corrections, the zero-crossing stamps and the coarse step were added, and have not been
renewed, and the row of ``wci_fe`` was taken before the unit gained its acoustic sample. The layouts of
``wci_ctl`` at 71efc4f did not run ``syn/report.tcl`` on their synthesis step, whose ``synth_stat.txt``
gives 7,430 cells in the large build and 7,411 cells in the small build, each with 2,281 flops. Nor did
the layouts of ``wci_fe`` at a2186c3, whose ``synth_stat.txt`` gives 12,113 cells and 830 flops in the
large build and 8,095 cells and 506 flops in the small build.

The effective period of ``wci_stim`` is registered, because the path from ``strategy_i`` through the
period select and the catch-up compare of every channel had only 0.154 ns of setup slack after global
routing in a layout of the unit alone. Before the register the worst input path of the unit alone had
2.447 ns of slack, and it now runs from the pulse width in ``cfg_i`` through the pulse length to the
earliest start of the scheduler. The record path made the unit larger. With a three-cycle step, a record
FIFO and the checker after it, the unit alone had 29,284 cells before the coarse step, against 17,707 for
the record path that computed one record at a time. In the synthesis of the whole block at df38669 it
has 32,059 cells, 9,462 of them buffers, and at 438290c, with the same RTL of the unit, it had 30,850
cells with 8,981 buffers. The counts of a unit can move by a few percent between syntheses of the whole
block even when its own RTL is unchanged. It had 22,757 cells with 3,290 buffers before the coarse step
and the wider due and time fields, and 29,583 cells with 8,696 buffers before the period was registered.
Alone, ``wci_feat`` has 950 flops, against 952 under Flops per unit in the synthesis of the whole block.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``wci_ctl``
     - 6,976
     - 2,048
     - 12.004
     - 4.533
     - 8.579
     - 5.872
   * - ``wci_pdm``
     - 16,204
     - 2,613
     - 8.903
     - 6.711
     - 9.948
     - 5.087
   * - ``wci_fe``
     - 11,944
     - 809
     - 7.487
     - 3.564
     - 9.989
     - 5.424
   * - ``wci_fft``
     - 15,890
     - 3,117
     - 4.043
     - 7.548
     - 5.419
     - 5.528
   * - ``wci_env``
     - 22,280
     - 3,464
     - 6.385
     - 5.103
     - 6.973
     - 5.363
   * - ``wci_feat``
     - 16,152
     - 950
     - 6.723
     - 4.368
     - 9.173
     - 5.637
   * - ``wci_tree``
     - 8,317
     - 1,119
     - 6.431
     - 8.314
     - 2.712
     - 5.078
   * - ``wci_arb``
     - 1,880
     - 165
     - 10.023
     - 5.910
     - 9.470
     - 5.179
   * - ``wci_sel``
     - 11,248
     - 1,809
     - 9.087
     - 7.398
     - 9.790
     - 4.803
   * - ``wci_map``
     - 14,712
     - 5,782
     - 8.913
     - 5.310
     - 9.168
     - 4.732
   * - ``wci_stim``
     - 29,284
     - 2,587
     - 8.235
     - 4.624
     - 8.241
     - 5.013
   * - ``wci_link``
     - 3,288
     - 742
     - 12.120
     - 7.810
     - 9.260
     - 5.054
   * - ``wci_bil``
     - 4,693
     - 294
     - 8.649
     - 4.407
     - 9.564
     - 5.299

Layout
------

The block is past 40,000 cells, so it is laid out unit by unit with ``make pnr``, from the same
``syn/config.mk`` and ``syn/constraint.sdc``. The paths between units are timed only by ``make synth``
of the whole block.

Every layout is made with ``make pnr-<build>-<unit>``, which runs ``make pnr-unit`` and ``make
pnr-report``, and every layout uses ``syn/make_tracks.tcl``. The layouts below ran three at a time with
``NUM_CORES`` of 2 or 3 each, in one copy of the repository checked out at 80503f1, where each unit times
its ``rst_ni`` like its other inputs (Constraints). The ``rtl/`` folder, ``syn/config.mk``,
``syn/constraint.sdc`` and the scripts that the flow sources are the same there as in the current tree.
``make pnr-report`` was run on every finished layout with ``syn/pnr_report.tcl`` and
``syn/timing_checks.tcl`` as at 77d01cb, which differ from the current tree only in comments.

``make synth SYN_TOP=wci_fft SYN_BUILD=small`` and ``make synth SYN_TOP=wci_bil SYN_BUILD=small`` at 80503f1
write the same ``1_2_yosys.v`` and ``1_synth.sdc``, byte for byte, as the synthesis step of the
large-build layouts of these units, so those layouts serve the small build as well.

Large build
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Die area (µm²)
     - Setup slack slow / fast (ns)
     - Hold slack slow / fast (ns)
     - Recovery slack slow / fast (ns)
     - Removal slack slow / fast (ns)
     - ``make pnr-report``
   * - ``wci_fft`` (two SRAM macros)
     - 20,655
     - 1,354,550
     - +2.585 / +4.644
     - +0.456 / +0.189
     - +8.548 / +9.948
     - +1.119 / +0.433
     - pass
   * - ``wci_pdm``
     - 17,500
     - 810,513
     - +3.947 / +5.165
     - +0.344 / +0.149
     - +7.473 / +9.498
     - +0.572 / +0.294
     - pass
   * - ``wci_link``
     - 4,048
     - 218,346
     - +3.938 / +5.184
     - +0.381 / +0.170
     - +7.143 / +9.316
     - +0.701 / +0.389
     - pass
   * - ``wci_arb``
     - 1,934
     - 93,080
     - +4.509 / +5.394
     - +0.259 / +0.194
     - +8.607 / +9.903
     - +0.259 / +0.194
     - pass
   * - ``wci_ctl``
     - 14,244
     - 705,130
     - +2.512 / +5.201
     - +0.296 / +0.145
     - +5.393 / +8.642
     - +0.790 / +0.353
     - pass
   * - ``wci_fe``
     - 12,105
     - 485,579
     - +0.945 / +5.754
     - +0.466 / +0.192
     - +6.880 / +9.198
     - +0.798 / +0.415
     - pass
   * - ``wci_sel``
     - 12,756
     - 609,641
     - +3.392 / +4.942
     - +0.465 / +0.192
     - +6.775 / +9.193
     - +1.109 / +0.446
     - pass
   * - ``wci_env``
     - 24,956
     - 1,160,740
     - +1.782 / +4.358
     - +0.442 / +0.181
     - +6.072 / +8.945
     - +0.519 / +0.256
     - pass
   * - ``wci_feat``
     - 15,719
     - 636,620
     - +2.594 / +5.162
     - +0.462 / +0.188
     - +6.918 / +9.232
     - +0.819 / +0.396
     - pass
   * - ``wci_tree`` (8 SRAM macros)
     - 11,017
     - 2,384,510
     - +0.495 / +4.141
     - +0.372 / +0.154
     - +6.848 / +9.242
     - +1.140 / +0.505
     - pass
   * - ``wci_map``
     - 21,075
     - 1,303,460
     - +3.342 / +4.919
     - +0.455 / +0.190
     - +5.661 / +8.758
     - +1.271 / +0.590
     - pass
   * - ``wci_stim``
     - 26,771
     - 1,330,680
     - +2.245 / +4.501
     - +0.458 / +0.187
     - +4.972 / +8.491
     - +1.617 / +0.714
     - pass
   * - ``wci_bil``
     - 5,110
     - 204,263
     - +3.186 / +5.361
     - +0.355 / +0.138
     - +7.720 / +9.537
     - +0.824 / +0.430
     - pass
   * - ``wci_aco`` (one SRAM macro)
     - 16,519
     - 783,597
     - +3.111 / +4.911
     - +0.465 / +0.194
     - +6.289 / +8.999
     - +1.255 / +0.580
     - pass

Small build
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Die area (µm²)
     - Setup slack slow / fast (ns)
     - Hold slack slow / fast (ns)
     - Recovery slack slow / fast (ns)
     - Removal slack slow / fast (ns)
     - ``make pnr-report``
   * - ``wci_fft`` (two SRAM macros)
     - 20,655
     - 1,354,550
     - +2.585 / +4.644
     - +0.456 / +0.189
     - +8.548 / +9.948
     - +1.119 / +0.433
     - pass, the large-build layout
   * - ``wci_arb``
     - 1,891
     - 90,003
     - +3.998 / +5.196
     - +0.336 / +0.192
     - +7.566 / +9.467
     - +0.670 / +0.381
     - pass
   * - ``wci_link``
     - 3,454
     - 190,336
     - +3.596 / +5.035
     - +0.326 / +0.159
     - +7.380 / +9.400
     - +0.800 / +0.423
     - pass
   * - ``wci_pdm``
     - 10,428
     - 477,889
     - +4.740 / +5.499
     - +0.457 / +0.186
     - +6.856 / +9.209
     - +0.524 / +0.296
     - pass
   * - ``wci_fe``
     - 7,967
     - 324,826
     - +1.901 / +5.764
     - +0.417 / +0.168
     - +7.754 / +9.581
     - +0.417 / +0.247
     - pass
   * - ``wci_sel``
     - 11,917
     - 573,526
     - +3.390 / +5.177
     - +0.385 / +0.193
     - +6.858 / +9.238
     - +0.900 / +0.409
     - pass
   * - ``wci_ctl``
     - 13,950
     - 699,256
     - +1.983 / +5.126
     - +0.230 / +0.170
     - +6.200 / +8.974
     - +1.156 / +0.499
     - pass
   * - ``wci_feat``
     - 12,665
     - 518,054
     - +2.714 / +5.097
     - +0.470 / +0.194
     - +5.371 / +8.632
     - +1.237 / +0.560
     - pass
   * - ``wci_env``
     - 24,556
     - 1,116,470
     - +2.063 / +4.688
     - +0.467 / +0.190
     - +4.281 / +8.256
     - +1.386 / +0.595
     - pass
   * - ``wci_stim``
     - 19,805
     - 880,473
     - +2.134 / +4.566
     - +0.466 / +0.192
     - +6.156 / +8.948
     - +0.936 / +0.435
     - pass
   * - ``wci_map``
     - 13,898
     - 824,337
     - +3.502 / +5.061
     - +0.400 / +0.194
     - +6.808 / +9.204
     - +0.589 / +0.289
     - pass
   * - ``wci_tree`` (images in flops)
     - 54,324
     - 2,877,670
     - +1.788 / +4.931
     - +0.375 / +0.159
     - +7.300 / +9.392
     - +1.095 / +0.517
     - pass
   * - ``wci_bil``
     - 5,110
     - 204,263
     - +3.186 / +5.361
     - +0.355 / +0.138
     - +7.720 / +9.537
     - +0.824 / +0.430
     - pass, the large-build layout

In every layout under the current constraints all nets are routed, the router reports no DRC violation,
every endpoint is constrained, and the total negative slack is 0 at both corners for setup, hold, recovery
and removal. The least figures are +0.495 ns of setup slack (large-build ``wci_tree``, slow corner), +0.138
ns of hold slack (large-build ``wci_bil``, fast corner), +4.281 ns of recovery slack (small-build
``wci_env``, slow corner) and +0.194 ns of removal slack (large-build ``wci_arb``, fast corner).

Each layout converged within one run of the flow. The router's violation counts after each iteration
include the further pass after an antenna repair, which starts again from a few hundred. The elapsed
times were taken beside the other layouts and the test runs of the same machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Threads
     - Detailed routing (min)
     - Whole flow (min)
     - Violations by router iteration
   * - ``wci_arb`` (large)
     - 1,934
     - 2
     - 2
     - 4
     - 617, 227, 220, 5, 0
   * - ``wci_link`` (large)
     - 4,048
     - 3
     - 3
     - 5
     - 1,132, 304, 250, 0
   * - ``wci_bil`` (large)
     - 5,110
     - 2
     - 8
     - 11
     - 2,060, 950, 754, 1, 0
   * - ``wci_tree`` (large)
     - 11,017
     - 3
     - 15
     - 21
     - 8,192, 3,649, 3,269, 120, 3, 3, 0, 282, 8, 7, 0
   * - ``wci_fe`` (large)
     - 12,105
     - 3
     - 14
     - 18
     - 4,471, 1,742, 1,764, 71, 0, 22, 2, 2, 0
   * - ``wci_sel`` (large)
     - 12,756
     - 3
     - 12
     - 19
     - 4,804, 1,909, 1,568, 58, 0
   * - ``wci_ctl`` (large)
     - 14,244
     - 2
     - 55
     - 62
     - 16,559, 6,126, 5,907, 263, 29, 0, 1,606, 364, 235, 22, 0
   * - ``wci_feat`` (large)
     - 15,719
     - 2
     - 27
     - 33
     - 6,878, 3,237, 2,970, 155, 0
   * - ``wci_aco`` (large)
     - 16,519
     - 2
     - 39
     - 48
     - 10,312, 4,717, 4,466, 394, 103, 20, 0, 0
   * - ``wci_pdm`` (large)
     - 17,500
     - 2
     - 17
     - 24
     - 4,903, 1,540, 1,272, 3, 0
   * - ``wci_fft`` (large)
     - 20,655
     - 3
     - 27
     - 35
     - 10,376, 3,292, 2,775, 51, 0, 447, 28, 12, 0
   * - ``wci_map`` (large)
     - 21,075
     - 3
     - 73
     - 84
     - 18,403, 6,013, 5,457, 288, 25, 0, 509, 45, 32, 0, 71, 23, 30, 0
   * - ``wci_env`` (large)
     - 24,956
     - 2
     - 40
     - 51
     - 10,593, 3,884, 3,402, 123, 0, 37, 5, 3, 0
   * - ``wci_stim`` (large)
     - 26,771
     - 2
     - 101
     - 112
     - 22,203, 13,414, 12,632, 668, 2, 0, 578, 71, 27, 0
   * - ``wci_arb`` (small)
     - 1,891
     - 3
     - 2
     - 3
     - 659, 216, 176, 4, 0
   * - ``wci_link`` (small)
     - 3,454
     - 2
     - 3
     - 4
     - 1,005, 247, 196, 0
   * - ``wci_fe`` (small)
     - 7,967
     - 2
     - 10
     - 13
     - 2,972, 1,099, 1,136, 33, 0
   * - ``wci_pdm`` (small)
     - 10,428
     - 3
     - 10
     - 14
     - 3,001, 1,060, 1,035, 24, 0, 20, 2, 0
   * - ``wci_sel`` (small)
     - 11,917
     - 2
     - 21
     - 26
     - 4,988, 1,882, 1,737, 32, 0, 87, 3, 6, 0
   * - ``wci_feat`` (small)
     - 12,665
     - 3
     - 13
     - 18
     - 4,767, 2,307, 2,226, 56, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0
   * - ``wci_map`` (small)
     - 13,898
     - 2
     - 39
     - 45
     - 9,370, 2,846, 2,473, 74, 3, 3, 0, 176, 7, 4, 0, 11, 1, 0
   * - ``wci_ctl`` (small)
     - 13,950
     - 2
     - 64
     - 70
     - 16,553, 6,467, 6,065, 310, 14, 4, 4, 0, 1,331, 327, 230, 2, 0, 131, 50, 48, 0, 19, 2, 1, 0
   * - ``wci_stim`` (small)
     - 19,805
     - 2
     - 65
     - 72
     - 13,718, 7,661, 7,500, 311, 4, 2, 2, 0, 533, 103, 109, 0, 57, 6, 5, 0
   * - ``wci_env`` (small)
     - 24,556
     - 3
     - 30
     - 39
     - 10,099, 3,794, 3,313, 57, 2, 0, 164, 22, 20, 0
   * - ``wci_tree`` (small)
     - 54,324
     - 3
     - 159
     - 174
     - 43,909, 16,473, 14,849, 793, 44, 15, 9, 9, 0, 2,320, 309, 268, 15, 0, 111, 5, 1, 0, 9, 1, 0

The layouts of ``wci_map`` and ``wci_stim`` of the large build and ``wci_tree`` of the small build were
stopped for 22 minutes during detailed routing while the test suite ran, and their times above leave that
pause out.

The layouts of ``wci_feat`` of the large build and ``wci_map`` and ``wci_stim`` of the small build were
stopped in detailed routing and continued from their finished global route with ``make pnr-<build>-<unit>``.
Their detailed routing above is the second run, and their whole flow leaves out the partial route that was
lost.

Routing tracks
~~~~~~~~~~~~~~

The standard cells are placed on ``CoreSite``, 0.48 µm wide and 3.78 µm high, and the technology LEF gives
the vertical routing layers (Metal2, Metal4) a pitch of 0.48 µm and the horizontal layers (Metal1, Metal3,
Metal5) a pitch of 0.42 µm, both from the origin. The floorplan snaps the core to this grid (the core of
``wci_arb`` starts at 17.76 µm by 18.90 µm), so the cell pins line up with the tracks. The track script of
the platform, which the flow sources when ``MAKE_TRACKS`` is not set, does not follow these pitches. It
puts the Metal2 and Metal4 tracks on 0.42 µm, the Metal1 and Metal3 tracks on 0.48 µm and the Metal5 tracks
on 0.48 µm by 3.48 µm. Most cell pins then lie between two Metal2 tracks, at an offset that changes from one
placement to the next. Pin access has to use vias off the track grid, whose Metal2 pads come closer than
the 0.21 µm spacing to wires on the neighbouring tracks, and the detailed router starts from Metal2 spacing
and short violations beside the pins and removes them by rip-up and reroute over many iterations.

``syn/make_tracks.tcl`` creates the tracks of every layer on the pitches and offsets of the technology LEF
(0.48 µm across and 0.42 µm along for Metal1 to Metal5, TopMetal1 at an offset of 1.64 µm instead of the
platform's 1.46 µm), and ``syn/config.mk`` names it in ``MAKE_TRACKS``, so every unit uses it. The change
leaves the router's rules and checks, the DRC reporting and the constraints as they were.

Comparison on wci_arb
~~~~~~~~~~~~~~~~~~~~~

The large-build ``wci_arb`` was laid out with ``make pnr-unit SYN_TOP=wci_arb`` and four threads, once with
the platform's tracks and once with ``syn/make_tracks.tcl``. Runs limited to the first two router
iterations add ``DETAILED_ROUTE_END_ITERATION=1``. The full runs were continued from the same global
routing without that limit and checked with ``make pnr-report SYN_TOP=wci_arb``. The router numbers its
first iteration 0.

.. list-table::
   :header-rows: 1

   * - Tracks
     - Unique instances in pin access
     - Pin access CPU time
     - Violations after iteration 0 / 1
     - Iterations run (clean after)
     - Detailed routing, elapsed (CPU)
   * - platform
     - 928 of 1,937
     - 406 s
     - 1,069 / 569
     - 23 (iteration 27)
     - 490 s (1,441 s)
   * - LEF pitches
     - 70 of 1,933
     - 47 s
     - 712 / 195
     - 5 (iteration 4)
     - 229 s (422 s)

With the platform's tracks the count reached 6 after iteration 6 and stayed there until iteration 27. The
router skipped five of the iterations in between.
Both runs pass ``make pnr-report`` with every net routed and no router violation.

.. list-table::
   :header-rows: 1

   * - Tracks
     - Instances
     - Setup slack slow / fast (ns)
     - Hold slack slow / fast (ns)
   * - platform
     - 1,937
     - +4.035 / +5.222
     - +0.392 / +0.192
   * - LEF pitches
     - 1,933
     - +4.508 / +5.388
     - +0.358 / +0.190

The violations after iteration 0 are nearly all on Metal2 in both runs.

.. list-table::
   :header-rows: 1

   * - Tracks
     - Metal2 spacing
     - Metal2 short
     - Metal2 recheck
     - Metal1
     - Metal3
     - Via1, Via2, Metal4
   * - platform
     - 630
     - 238
     - 127
     - 25
     - 45
     - 4
   * - LEF pitches
     - 209
     - 239
     - 172
     - 3
     - 82
     - 7

The global route of the platform-track run uses 14.8 % of the Metal2 and 14.3 % of the Metal3 resources
with no overflow, so the violations do not come from congestion.

The same comparison on the platform's example design ``gcd`` (399 instances, ``make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=$FLOW_HOME/designs/ihp-sg13g2/gcd/config.mk route``, with
``MAKE_TRACKS`` pointing at ``syn/make_tracks.tcl`` for the second run) shows the same effect on a netlist
that the project did not write.

.. list-table::
   :header-rows: 1

   * - Tracks
     - Unique instances in pin access
     - Violations by iteration
     - Detailed routing, elapsed
   * - platform
     - 297 of 399
     - 119, 54, 63, 0
     - 91 s
   * - LEF pitches
     - 41 of 399
     - 64, 26, 27, 0
     - 49 s

Other causes ruled out
~~~~~~~~~~~~~~~~~~~~~~

Each of the following was tried on the large-build ``wci_arb`` with the platform's tracks and compared
after the first two router iterations (``DETAILED_ROUTE_END_ITERATION=1``), against 1,069 and 569
violations without the change.

.. list-table::
   :header-rows: 1

   * - Candidate
     - Try
     - Result
   * - Placement padding
     - ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1``
     - 989 / 431 violations, 920 unique instances
   * - Routing layer adjustment
     - 0.30 instead of the platform's 0.05 for Metal2 to Metal5
     - 1,030 / 480 violations
   * - Power grid
     - the platform's ``pdn.tcl`` instead of ``syn/pdn.tcl``
     - the same 2,531 power and ground shapes and the same 1,880 pins on each of ``VDD`` and ``VSS``
   * - Tap cells
     - the database after the tap cell step
     - the same checksum as after the floorplan step, because the library has no tap cells and no row
       is cut
   * - Fill cells
     - the order of the flow steps
     - placed after detailed routing, so the router never sees them
   * - Cell mix
     - the masters beside the 195 violations left after iteration 1 with the LEF tracks
     - ordinary gates, led by ``sg13g2_nor3_1`` (29 of 83 instances) and ``sg13g2_a21oi_1`` (25 of 110),
       no master above 0.41 violations per instance, and ``gcd`` with its own netlist shows the same
       pattern

``syn/pdn.tcl`` differs from the platform's script only in the global connections of the SRAM supply
pins and the macro grid, neither of which applies to a unit without macros. The floorplan scripts set and
remove timing exceptions and change no geometry.

Units with SRAM macros and the units of 10,000 or more instances were not part of this comparison. Their
layouts with ``syn/make_tracks.tcl`` still start the detailed router from thousands of violations, and
every one of them converged within one run (Layout).

The incremental global route that follows diode insertion failed on ``wci_fft`` with GRT-0183 (heap
underflow in the maze router). ``syn/config.mk`` therefore skips the antenna repair after global
routing for that unit alone, and its antennas are repaired after detailed routing.

The macro power grid was built in a floorplan of ``wci_fft``, made with the flow's own target
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=<dir> DESIGN_NAME=wci_fft
floorplan``). All three supply pins of both macros are connected. Run by hand on that floorplan,
``check_power_grid -net VDD`` reports 93 short Metal1 rail pieces beside the macros that no strap reaches.
In the finished layout of ``wci_fft`` the flow's final report finds every shape of ``VDD`` and ``VSS``
connected, with a worst static drop of 4.4 mV on ``VDD`` and 7.0 mV on ``VSS``.

Gate-level checks
=================

Two targets check the synthesized netlist (``1_2_yosys.v`` below ``SYN_WORK``) of the build given by
``GL_BUILD`` (``large`` or ``small``). When the netlist is missing or older than the RTL, the target runs
``make synth`` for that build first, so the netlist and the RTL reference come from the same sources.
``GL_NETLIST`` names another netlist and ``GL_TEST`` another top-level test. The testbench of the
netlist and the reset check are placed in ``gl-<build>`` below ``BUILD_DIR`` and the runs of a test in
``gl-<build>-<test>``, so the tests of one build share the testbench. Neither target is part of CI.

.. list-table::
   :header-rows: 1

   * - Command
     - Check
   * - ``make gl-test GL_BUILD=large``
     - e2e-hop16 on the netlist, port trace equal to the RTL run in every cycle
   * - ``make gl-test GL_BUILD=small``
     - e2e-small on the netlist, port trace equal to the RTL run in every cycle
   * - ``make gl-test GL_BUILD=large GL_TEST=aco-tone``
     - aco-tone on the netlist, port trace with the receiver pins equal to the RTL run in every cycle
   * - ``make gl-test GL_BUILD=large GL_TEST=telemetry``, ``make gl-test GL_BUILD=small GL_TEST=telemetry``
     - telemetry on the netlist, port trace equal to the RTL run in every cycle, and every electrode fault
       of the RTL run replayed
   * - ``make gl-reset GL_BUILD=large``, ``make gl-reset GL_BUILD=small``
     - netlist started from X in Icarus, every control output known after reset, receiver pins low

Top-level test on the netlist
-----------------------------

The top-level testbench is built by Verilator around the netlist with ``WCI_GATE_LEVEL`` defined. The
standard cells are modelled from the typical Liberty file, which Yosys reads with ``read_liberty
-ignore_miss_func`` and writes out as Verilog. The Liberty model of ``sg13g2_lgcp_1`` is a state table that
Yosys drops, so ``dv/gl/sg13g2_lgcp_1.sv`` models the cell as the latch of ``wci_clock_gate``. The SRAM
macros use the models in ``dv/lib``.

The netlist has none of the nets that the monitors read. ``WCI_GATE_LEVEL`` leaves those probes out, takes
the reset release for the hold-off check of the implant model from a copy of the reset synchronizer in the
testbench, and replays the electrode faults from the monitor log of the RTL run. Program commands that
need internal nets (``wait_tick``, ``wait_asleep``, ``freeze_fft``) fail in this build.

The netlist sets its electrode faults from the telemetry answers of the implant model, as the RTL does.
The implant model needs the fault bits to reject a record for a faulted electrode, and the netlist run
takes them from the ``FAULT`` lines of the RTL monitor log, each applied in the cycle it was logged in.
The netlist run prints the number of replayed changes and how many of them leave a fault set. Both
counts must equal those of the RTL log, so a test that sets faults fails if none reach the implant
model.

The whole test program runs first on the RTL testbench and then on the netlist. Both runs must end
without an implant, APB or assertion error, and ``dv/model/compare_trace.py`` must find the two port
traces equal in every cycle. The model comparison of ``check_top.py`` needs the monitor log, so it is not
run on the netlist.

e2e-hop16, e2e-small and aco-tone set no electrode fault. In telemetry (Top-level verification, section
Tests) electrode 5 answers as open and electrode 9 as shorted until both are given a normal impedance,
and the test uses none of the commands above. It belongs to the large build in ``make test``. The program that
``gen_top.py`` writes for the small build is not in the suite, so its RTL reference run was checked by
hand with ``check_top.py``, on the RTL before bilateral synchronization. That check was not repeated on
the RTL reference of the run at df38669.

Both runs start with every register and memory at zero (``+verilator+rand+reset+0``), so the datapath
registers that are not reset start equal in both. Before the half-band and pre-emphasis lines and the
previous samples of the beamformer were reset, two RTL runs of e2e-hop16 from different random states
differed on the link from the first stimulation frame on, because the first microphone samples after
reset came from the start state. Since that change, two RTL runs from random state with seeds 1 and 7
(``+verilator+seed+<n>``, run by hand on the binaries of ``make test``) gave equal port traces in
telemetry (2,857,536 cycles) and in rand-small-1 (5,433,277 cycles, with resets in mid-run).

Each build was run with netlists synthesized from the same sources as the RTL reference. Both builds
were run again after the half-band and pre-emphasis lines and the beamformer's previous samples were
reset, with the same figures as before. The telemetry runs used netlists synthesized from the sources
of the RTL reference as well. In both builds the RTL run logged three fault changes, two of them with a
fault set (electrode 5, then electrodes 5 and 9) and the last clearing both, and the netlist run
replayed exactly these. The large netlist was also run by hand with a fault log altered to fault every
electrode from the first change on, and the implant model rejected the records that followed, so the
replayed bits reach its check. Building the gate-level testbench takes 15 to 20 minutes and each run 2
to 5 minutes on a loaded machine.

The netlists of ``make synth`` at a2186c3, whose ``rtl/`` and ``syn/`` folders equal those of the
current tree, were checked with e2e-hop16 and aco-tone in the large build and e2e-small in the small
build, and every run passed with the figures of the table. The port trace of aco-tone includes
``rcv_data_o`` and ``rcv_en_o``. The telemetry runs were last made on the netlists of ``make synth`` at
df38669, before the acoustic output was added, and passed in both builds. Both replayed the three fault
changes of their RTL runs, two of them with a fault set. The reset check below was repeated on the
netlists at a2186c3 in both builds, with the same results.

.. list-table::
   :header-rows: 1

   * - Build
     - Test
     - Cycles
     - Frames (records)
     - Result
   * - large
     - e2e-hop16
     - 4,745,354
     - 73 (543)
     - pass, traces equal over 241,128 lines
   * - large
     - aco-tone
     - 2,697,636
     - 41 (163)
     - pass, traces equal over 170,070 lines
   * - small
     - e2e-small
     - 4,737,808
     - 140 (528), one keepalive
     - pass, traces equal over 240,133 lines
   * - large
     - telemetry
     - 2,857,536
     - 88 (688)
     - pass at df38669, traces equal over 153,380 lines, 3 fault changes replayed
   * - small
     - telemetry
     - 2,849,976
     - 87 (542)
     - pass at df38669, traces equal over 148,730 lines, 3 fault changes replayed

Reset check
-----------

``dv/gl/wci_gl_reset_tb.sv`` runs the netlist in Icarus with the cell models of the PDK
(``libs.ref/sg13g2_stdcell/verilog``, compiled with ``-gno-specify``). Every flop, latch and SRAM word
starts as X. ``rst_ni`` is held low for 8 cycles with every input at 0. An APB read of ID starts in the
first cycle after the synchronizer releases, followed by reads of BUILD and STATUS. Each must return the
reset value of the register map without PSLVERR within 16 cycles. From the second read on, for 16,000
cycles, ``pready_o``, ``pslverr_o``, ``irq_o``, ``link_active_o``, ``link_data_o``, ``pdm_clk_o``,
``tdm_bclk_o``, ``tdm_fsync_o``, every ``status_*`` output, ``rcv_data_o`` and ``rcv_en_o`` are checked at
every falling edge, and the test fails on any X or Z. The acoustic output stays off in its reset
configuration, so both receiver pins must also be low while ``rst_ni`` is low and from the second read
on.

The window of 16,000 cycles holds the first four microphone sample periods, so the first samples, wake
decisions and the sleep state that follows them are checked as well. The half-band and pre-emphasis lines
and the beamformer's previous samples are reset, so no unknown value reaches them from the decimators.

Both builds pass on the netlists of ``make synth`` at a2186c3, each in a run of 16,017 cycles. Every
read completed with no wait state.

.. list-table::
   :header-rows: 1

   * - Build
     - ID
     - BUILD
     - STATUS
     - Outputs known
   * - large
     - 0x57430100
     - 0x8816162E
     - 0x00000001
     - pass
   * - small
     - 0x57430100
     - 0x44101011
     - 0x00000001
     - pass

Frontend check of wci_env
=========================

wci_env narrows the squares of the real and imaginary parts and the weighted share of the lower channel
with a size cast of a part-select (``PowerW'(re_square[PowerW-2:0])`` and
``ENV_ACC_W'(weighted[WeightedW-2:0])``). The products are signed, but a part-select is unsigned, so the
language zero-extends both casts. The square of -2^19 sets the selected top bit, and a frontend that
extended the sign there would make the power term 2^39 too large.

``make equiv-env``, which ``make formal`` runs, shows that the slang frontend reads both casts as the
language defines them. ``syn/equiv_env.tcl`` writes a copy of ``rtl/env/wci_env.sv`` below
``$(BUILD_DIR)/equiv-env`` with the two casts written as zero-extending concatenations, and fails when
either cast is not found exactly once. The unit and the copy are read with the ``read_slang`` options
and defines of the flow, with the cells of the typical Liberty file as black boxes, so
``wci_clock_gate`` holds ``sg13g2_lgcp_1`` as in synthesis. Both are flattened and compared with
``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_status -assert``, and any unproven bit fails the
target. The check compares the netlists that the frontend writes, before technology mapping.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
     - Time
   * - large
     - equal, 6,317 of 6,317 equivalence cells proven
     - 15.8 s
   * - small
     - equal, 6,197 of 6,197 equivalence cells proven
     - 21.5 s

The times are wall times beside three layouts. The same pair was also proved equal with eqy in both
builds (sat strategy, 2,098 partitions in the large build), which took 134 s with two jobs and is not
kept. A copy of the script that writes sign-extending concatenations instead was run by hand on the
small build and left 20 bits unproven: bit 39 of ``power``, bits 50 to 55 of ``lower_share`` and the
bits of the sums and of the multiplier operand that depend on them.

A module on its own with the same construct (signed output ports of a submodule, widths from a package
parameter, two casts added) was read by hand with and without ``--compat=vcs``. ``sat -prove`` showed
every cast of a part-select equal to its zero-extending concatenation, while the cast of the whole
signed signal, the control, was sign-extended.

Not run
=======

The following steps were not run:

* Hold timing of the paths between units. They are timed only by ``make synth`` of the whole block,
  which times setup. The layout of a unit times hold at its ports against the minimum input and output
  delays of a unit laid out alone (Constraints).
* Gate-level simulation of a routed netlist, and any simulation with cell delays. The gate-level checks
  use the synthesized netlist with zero-delay cell models.
* KLayout DRC and LVS of the layouts, and an equivalence check of the mapped netlist against the RTL.
  The frontend check of wci_env stops before technology mapping.
* ``syn/report.tcl`` on the synthesis step of the layouts of ``wci_ctl``, ``wci_sel``, ``wci_stim`` and
  ``wci_fe`` on the current RTL, and ``make synth SYN_TOP=wci_<unit>`` for these units. Their rows under
  Units alone are older than the RTL (Units alone). No row under Units alone was taken with ``rst_ni``
  timed.
