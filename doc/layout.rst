Layout on ASAP7
===============

The block is laid out one unit at a time with OpenROAD-flow-scripts on the
ASAP7 platform, at 2,604 ps (384 MHz). A unit is a module that ``bbl_slice``,
``bbl_acc_cache`` or ``bbl_mesi_tu`` instantiates. The paths between units
are checked on the whole slice, the whole accelerator cache and the whole
translation unit, which are floorplanned and timed before placement. The
flow is used where ``FLOW_HOME`` points, and nothing of it is copied into the
repository.

Units
-----

Every unit is laid out at the size it has in the default build of one
64 KiB slice (``SETS=64``). The flow takes the unit from ``UNIT`` and its
parameters from ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Block
     - Units
     - Parameters
   * - ``bbl_slice``
     - ``bbl_scrub``, ``bbl_maint_walk``, ``bbl_fwd_engine``, ``bbl_ingress``,
       ``bbl_mem_unit``, ``bbl_dir_pipe``, ``bbl_datapath``, ``bbl_tsb``
     - ``SETS=64`` for the ingress, directory pipeline, data path and
       maintenance walk, ``SET_W=6`` for the TSB, defaults for the rest
   * - ``bbl_acc_cache``
     - the units of more than 1,000 cells (``PNR_UNITS`` in ``syn/Makefile``)
     - defaults, which are the sizes the cache gives them
   * - ``bbl_mesi_tu``
     - ``bbl_mesi_tu_fwd``, ``bbl_mesi_tu_mshr``
     - defaults

The credit links have fewer than 1,000 cells each and have no run of their
own. The translation unit is laid out by units because the whole block
(45,568 cells) had 9,704 routing violations at half of detailed routing and
used 16.4 GB.

Running
-------

Set ``FLOW_HOME`` to the ``flow`` folder of OpenROAD-flow-scripts. Each run
has its own work folder, ``build/pnr/<unit>``.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make pnr PNR_JOBS=3``
     - every unit of ``PNR_UNITS``, three flow runs at a time
   * - ``make -C syn pnr-unit UNIT=bbl_tsb``
     - one unit
   * - ``make -C syn floorplan``
     - the whole slice, the whole accelerator cache and the whole translation
       unit, synthesized, floorplanned and timed before placement, with their
       worst paths
   * - ``make -C syn pnr-report``
     - one row of results per unit, then the time and peak memory of every
       stage
   * - ``make -C syn synth-flow UNIT=...``
     - the flow's synthesis of one unit, with its cell count

Set ``NUM_CORES`` to limit the threads of each run. A unit of 30,000 cells
takes about an hour and a few GB, so plan the memory of parallel runs.

Floorplan
---------

The core is square. ``syn/floorplan_size.tcl`` sizes it before the flow's
floorplan: the macros stand in columns against the left and right core edges,
and the core grows until the standard cells fill 45% of the space between the
columns (``BBL_STDCELL_SHARE``). A unit without macros therefore starts at
45% utilization.

``syn/macro_columns.tcl`` places and fixes the macros in those columns, in
name order, so the register files of one array sit together. Each macro is
turned so that its pins face the standard cells. Macros abut inside a column,
because they have no pins at top and bottom, and the columns stand 8 um apart
(two 4 um halos).

The signal pins of the PDK's macros are one M4 track wide, on every second
track, so a macro must stand at a height that puts them on the M4 tracks.
``syn/macro_columns.tcl`` rounds each macro's height to that grid rather than
to the row grid. On the row grid the pins of ``bbl_ingress`` stood up to
42 nm off their tracks, and detailed routing could not reach some of them
(DRT-0255). The columns block M1 to M4, so the pins of the unit are
placed on the top and bottom edges only (``PLACE_PINS_ARGS``), and the core is
made wide enough for them at two M5 tracks apart with a fifth to spare. The flow's own macro placer is not run, because it took over
ten minutes on sixteen register files and then found no legal placement.

Timing constraints
------------------

``syn/constraint.sdc`` serves every run. Port delays are given relative to the
clock at one of the design's own flops (``-reference_pin``), because the far
side of every port hangs off the same clock tree. The delays therefore follow
the design's insertion delay before and after clock tree synthesis.

.. list-table::
   :header-rows: 1

   * - Port
     - Input arrives
     - Output is due
   * - Port of a whole block, or unit port wired straight to a block port or
       to a flop of the block's own glue logic
     - 20% of the cycle
     - 20% before the next edge (80%)
   * - Other unit port, which faces another unit
     - 40% of the cycle
     - 35% of the cycle
   * - Path from an input straight to a unit output
     - as the input
     - 30% of the cycle after the input arrives

``syn/block_ports.py`` lists the unit ports of the first kind for each run by
elaborating the unit's block with its hierarchy kept. Between two units, the
outputs are due at 35% and the inputs arrive at 40%, so 130 ps remain for the
wire. For hold, every port changes no sooner than 20 ps after the clock edge
(input delay ``-min 20``, output delay ``-min -20``).

Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every output drives
3.898 fF, the driver and load that the platform's synthesis assumes. The
clock has an uncertainty of 100 ps for setup and 30 ps for hold while it is
ideal, which covers the skew of the tree still to be built and the jitter of
the clock source. ``syn/cts_uncertainty.tcl`` lowers it to 50 ps and 10 ps
before clock tree synthesis, because from then on the propagated clock
carries the skew.

The rule was set from the synthesized units, in which a unit output that
faces another unit settles at most about 710 ps after the clock edge and such
an input reaches a flop at most about 1,250 ps after it arrives. The whole
block's floorplan timing (``make -C syn floorplan``) checks every path between
units, including the chains through several units without a flop, which the
per-unit budgets do not add up.

Clock tree
----------

In the flat layout of the slice the register files took their clock about
440 ps after the flops, which cost hold at their write ports. The flow's clock
tree synthesis builds one tree for the macro clock pins and one for the flops
and balances their latencies with delay buffers, and that balance holds when
the macros of a unit sit together in their columns. The flow's default is
therefore kept. In ``bbl_ingress`` the macros take their clock 220 to 252 ps
after the clock port and the flops 226 to 246 ps after it. Merging the two
trees (``-no_insertion_delay``) was tried on the same unit and stopped in
clock tree synthesis after 2,051 hold buffers. Every run writes the earliest
and latest clock arrival at its macros and flops to
``reports/asap7/<unit>/base/4_clock_arrival.rpt``.

The write ports of a register file need 50 ps of hold, so the flow adds hold
buffers where a port or a flop drives the write data with less delay than
that. Hold is repaired to 10 ps above the clock uncertainty
(``HOLD_SLACK_MARGIN``), because detailed routing adds wire after the last
repair. With no margin ``bbl_ingress`` once ended 2 ps short of hold at the
fast corner. A margin of 20 ps on top of the uncertainty took the hold
buffers of ``bbl_ingress`` past the repair's limit (RSZ-0060).

Full-size synthesis
-------------------

``make synth`` synthesizes the whole ``bbl_llc`` at its full size (four
512 KiB slices) in the flow and times it before placement. The flow's
Verilog front end elaborates one module per instance, and Yosys would map
the four identical slices one after the other. The slice is therefore
synthesized once:

#. The flow synthesizes ``bbl_llc`` with ``bbl_slice`` as a black box
   (``BBL_BOXES=bbl_slice`` in ``syn/full_config.mk``), which leaves the
   register block and the top's own logic.
#. The flow synthesizes ``bbl_slice`` alone at the parameters that
   ``bbl_llc`` gives it.
#. ``syn/full_timing.tcl`` reads both netlists in one OpenROAD run, links
   ``bbl_llc`` and reads the LLC's copy of ``syn/constraint.sdc``. It stops
   if the ``SETS`` of the slice instances differs from the size of the slice
   netlist. It times the netlist as synthesized, buffers fanout, slew and
   capacitance with ``repair_design -pre_placement`` (no wire, no timing
   repair) and times it again at the slow corner.

Every run starts from scratch in ``build/full``. Set ``BBL_SETS`` for a
smaller slice in both runs, for example ``make synth BBL_SETS=64``.

.. list-table::
   :header-rows: 1

   * - Result
     - Where
   * - Wall time and peak memory of both synthesis steps of each run and of
       the timing
     - ``synth:`` lines of ``make synth``
   * - Cells, flops and macros of the slice, of the top and of the whole LLC
     - ``synth:`` lines, where the whole LLC counts every slice instance
   * - Worst slack before and after buffering, buffers added, failing
       endpoints
     - ``synth:`` lines
   * - Ten worst endpoints and the worst path
     - ``build/full/reports/asap7/bbl_llc_boxed/base/1_synth_paths.rpt``

The whole LLC's cells, flops and macros are the top's plus those of the
slice once per instance. The script checks this sum against the netlist
that OpenROAD linked and fails if they differ, as it fails on any figure it
cannot read and on negative slack.

Reports
-------

``make -C syn pnr-report`` reads every run of ``PNR_UNITS`` and prints setup
and hold WNS and TNS at the slow corner (WC) and at the fast corner (BC),
unrouted nets, DRC and antenna violations, cells, flops and macros of the
final netlist, core area, standard-cell utilization and the macros' share of
the core, routed wirelength, and the time and peak memory of every stage. The
slack per corner and the unrouted nets come from ``syn/corner_report.tcl``,
which the flow runs after its final report. Any negative slack, unrouted net,
DRC or antenna violation fails the report, as does a missing run, report,
figure or step log. The report lists every failing or missing figure and
names a step that is still running. ``make -C syn pnr-unit`` runs the report
on its unit after the flow, so ``make pnr`` fails on a unit that fails a
check.

Results
-------

The three blocks were floorplanned and timed before placement by ``make -C
syn floorplan``, at the 64 KiB size with ideal clocks and no wire, on the
final RTL.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells, macros
     - Worst path
     - Worst path between units
   * - ``bbl_slice``
     - 141,289, 120
     - +359 ps, ``dir_pipe.s4_tsb_victim_way[2]`` to the write data of a tag
       register file
     - +523 ps, ``dir_pipe.s1_op_reg[26]`` to ``tsb.fields_bypass_reg[67]``
   * - ``bbl_acc_cache``
     - 163,145, 24
     - +679 ps, ``issue.p1_line[2]`` through the lookup to
       ``array.merge_mask_reg[10]``
     - the same path
   * - ``bbl_mesi_tu``
     - 53,507, 0
     - +1,104 ps
     - +1,117 ps, ``u_mshr`` to ``u_fwd.m_l2fwd_addr``

Every slice output leaves a flop (worst +1,942 ps), and the slice has no path
from an input straight to an output. The accelerator cache has one, from
``quiesce_req`` to ``s_dp_ready`` (+1,517 ps).

Five units have been laid out to the end, with every net routed, no DRC or
antenna violation and positive slack at both corners. The first four rows are
the output of ``make -C syn pnr-report PNR_UNITS="bbl_scrub bbl_maint_walk
bbl_fwd_engine bbl_ingress"`` over the runs of the tree in the last column,
whose RTL, file lists, port lists and flow files for these units are those of
the final tree. The ``bbl_mem_unit`` row is described below the table. The
full ``make -C syn pnr-report`` fails, because the other units have no
finished run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WNS, TNS (WC)
     - Hold WNS (BC)
     - Cells, flops, macros
     - Core, std-cell utilization
     - Wirelength
     - DRC, antenna
     - Route step
     - Tree
   * - ``bbl_scrub``
     - +237 ps, 0
     - +32 ps
     - 1,121, 162, 0
     - 358 um^2, 41.9%
     - 3,199 um
     - 0, 0
     - 2 min, 1.1 GB
     - 0469382
   * - ``bbl_maint_walk``
     - +716 ps, 0
     - +37 ps
     - 1,705, 152, 0
     - 568 um^2, 38.2%
     - 5,429 um
     - 0, 0
     - 5 min, 1.1 GB
     - 0469382
   * - ``bbl_fwd_engine``
     - +128 ps, 0
     - +20 ps
     - 28,444, 6,344, 0
     - 10,378 um^2, 45.0%
     - 162,457 um
     - 0, 0
     - 88 min, 8.9 GB
     - 0469382
   * - ``bbl_ingress``
     - +168 ps, 0
     - +18 ps
     - 13,281, 1,527, 14
     - 9,198 um^2, 20.8%
     - 116,574 um
     - 0, 0
     - 35 min, 6.3 GB
     - 4c20827
   * - ``bbl_mem_unit``
     - +24 ps, 0
     - +8 ps
     - 41,272, 6,635, 8
     - 16,608 um^2, 36.8%
     - 258,647 um
     - 0, 0
     - 132 min, 12.8 GB
     - dc0e233

The ``bbl_mem_unit`` row comes from a run on dc0e233 with the flow files of
the final tree, whose reports were not kept. Its RTL and file list are
unchanged since, but its port list is not: ``wb_ready`` now comes from a flop
of the slice's glue logic and has the block budget. A run on 0469382 was
stopped in the first optimization iteration of detailed routing, with 12,844
violations, to leave memory for the others.

The other units stand as follows. The slack figures are the flow's own
reports of each step (``reports/asap7/<unit>/base``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Tree
     - State
   * - ``bbl_datapath``
     - 4c20827
     - Response flits, victim and ``inject_applied`` from flops. +99 ps
       setup slack after clock tree synthesis and +55 ps after global
       routing, where the earlier RTL missed by 510 ps after clock tree
       synthesis (input ``rst`` to output ``rsp_flit_sent[1]``). 21,497
       cells and 42 macros in a core 344 um square. Detailed routing was
       still in its first iteration when this page was written
   * - ``bbl_acc_mshr``
     - e426880
     - Search in P0, response header registered in the unit, payload wired
       around it. +37 ps after clock tree synthesis and +9 ps after global
       routing, where the earlier RTL missed by 289 ps and 248 ps on
       ``lookup_line`` to ``lookup_req_mask`` and ``rsp_flit`` to
       ``sink_half_data``. 33,963 cells in a core 108 um square. Detailed
       routing had 7,331 violations halfway
       through its second iteration when the run was stopped to leave memory
       for the netlist checks
   * - ``bbl_tsb``
     - 0469382
     - Misses setup on the path from the input ``s1_lookup_addr`` through
       the line search to the output ``tsb_match_owner``: -157 ps (TNS
       -21,848 ps) after placement, -314 ps (TNS -8,200 ps) after clock tree
       synthesis and -262 ps (TNS -11,020 ps) after global routing. Detailed
       routing left 15,424 violations after its first iteration, and the run
       was stopped in the second
   * - ``bbl_dir_pipe``
     - 0469382
     - Misses setup by 275 ps (TNS -9,621 ps) after clock tree synthesis, on
       the path from the input ``pay_rd_data`` (the TSB payload read)
       through the operand pair select to the output ``s4_amo_operand``.
       Stopped in global routing
   * - ``bbl_acc_lookup``
     - not run
     - -157 ps before placement on ``p1_line`` to ``data_wr_mask``, with
       437 failing endpoints on 21 outputs, because its P1 stage runs from
       the unit inputs through the tag compare, the state decode and the
       access decision to its outputs. The same chain in the whole
       accelerator cache has +679 ps
   * - the other accelerator cache units, ``bbl_mesi_tu_fwd``,
       ``bbl_mesi_tu_mshr``
     - not run
     - Not reached. The machine's 24 GB held two or three runs in detailed
       routing at a time

The failing units share one shape: a path from a unit input through logic
to a unit output, which the port budgets give 30% of the cycle. The whole
slice's floorplan timing shows that the chains they belong to fit the cycle
(+523 ps from ``dir_pipe.s1_op_reg`` through the TSB search to
``tsb.fields_bypass_reg``), so the fix is in the RTL, as it was for the data
path and the MSHR: a search started a cycle earlier with a registered
result, or a payload wired around the unit.
