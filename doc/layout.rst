Layout on ASAP7
===============

The block is laid out one unit at a time with OpenROAD-flow-scripts on the
ASAP7 platform, at 2,604 ps (384 MHz). A unit is a module that ``bbl_llc``,
``bbl_slice``, ``bbl_acc_cache`` or ``bbl_mesi_tu`` instantiates, and every
such module has a run of its own. The paths between units are checked on the
whole slice, the whole accelerator cache and the whole translation unit,
which are floorplanned and timed before placement. The flow is used where
``FLOW_HOME`` points, and nothing of it is copied into the repository.

Units
-----

Every slice unit is laid out at the size it has in the default build of one
64 KiB slice (``SETS=64``). The flow takes the run's name from ``UNIT``, and
its module and parameters from ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Block
     - Units
     - Parameters
   * - ``bbl_llc``
     - ``bbl_regs``, and the slice by its units below
     - defaults, which are the full size
   * - ``bbl_slice``
     - ``bbl_scrub``, ``bbl_maint_walk``, ``bbl_fwd_engine``, ``bbl_ingress``,
       ``bbl_mem_unit``, ``bbl_dir_pipe``, ``bbl_tsb``, ``bbl_datapath`` and
       the response credit link (run ``bbl_slice-rsp_rx``)
     - ``SETS=64`` for the ingress, directory pipeline, data path and
       maintenance walk, ``SET_W=6`` for the TSB, defaults for the rest
   * - ``bbl_acc_cache``
     - every unit (``ACC_UNITS`` in ``syn/Makefile``), and the forward and
       response credit links (runs ``bbl_acc_cache-fwd_link`` and
       ``bbl_acc_cache-rsp_link``)
     - defaults, which are the sizes the cache gives them
   * - ``bbl_mesi_tu``
     - ``bbl_mesi_tu_fwd``, ``bbl_mesi_tu_mshr`` and the four credit links
       (runs ``bbl_mesi_tu-u_fwd_rx``, ``-u_rsp_rx``, ``-u_req_tx`` and
       ``-u_rsp_tx``)
     - defaults, and ``CREDITS=8`` for the request link

A module that a block holds more than once is laid out once per instance,
because its port budgets depend on how the block wires it. Such a run is
named after the block and the instance. The logic written in the block tops
themselves (``bbl_llc.v``, ``bbl_slice.v``, ``bbl_acc_cache.v`` and
``bbl_mesi_tu.v``) has no run of its own. Its paths are timed by the whole
block's floorplan timing, but it is not placed or routed. The translation unit
is laid out by units because the whole block (45,568 cells) had 9,704 routing
violations at half of detailed routing and used 16.4 GB.

Running
-------

Set ``FLOW_HOME`` to the ``flow`` folder of OpenROAD-flow-scripts. Each run
has its own work folder, ``build/pnr/<unit>``.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make pnr``
     - every run of ``PNR_UNITS``, ``PNR_JOBS`` (2) at a time with the cores
       shared among them, then the runs of ``PNR_ALONE`` (``bbl_fwd_engine``,
       ``bbl_acc_mshr``, ``bbl_datapath`` and ``bbl_mesi_tu_mshr``) one at a
       time with every core, then the report of every run. It fails if any run
       fails a check
   * - ``make -C syn pnr-unit UNIT=bbl_tsb``
     - one unit, with its report
   * - ``make -C syn floorplan``
     - the whole slice, the whole accelerator cache and the whole translation
       unit, synthesized, floorplanned and timed before placement, with their
       worst paths
   * - ``make -C syn pnr-report``
     - one row of results per unit, then the time and peak memory of every
       stage
   * - ``make -C syn synth-flow UNIT=...``
     - the flow's synthesis of one unit, with its cell count

The detailed routing of the runs in ``PNR_ALONE`` took 11 GB or more, and
that of ``bbl_datapath`` more than 13 GB, so they run alone on a 24 GB
machine. The flow's own makefile is
called with ``-j1``, because some of its files are written as side effects of
other steps and a parallel make reaches them too early. A unit of 30,000
cells takes about an hour.

Floorplan
---------

The core is square. ``syn/floorplan_size.tcl`` sizes it before the flow's
floorplan: the macros stand in columns against the left and right core edges,
and the core grows until the standard cells fill 45% of the space between the
columns (``BBL_STDCELL_SHARE``). A unit without macros therefore starts at
45% utilization, unless its pins need longer edges: the top and bottom edges
must hold every pin at two M5 tracks, which makes the core of
``bbl_acc_reqq``, with its three line-wide buses, nearly seven times larger
than its cells need.

``syn/macro_columns.tcl`` places and fixes the macros in those columns, in
name order, so the register files of one array sit together. Each macro is
turned so that its pins face the standard cells. Macros abut inside a column,
because they have no pins at top and bottom, and the columns stand 8 um apart
(two 4 um halos).

A unit without macros whose pins would set its core size on two edges has
its pins on all four edges instead, and its core is sized for that. A core
stretched for its pins leaves long wires between the pins and the cells, and
in ``bbl_mesi_tu_mshr`` it made the core 214 um square for 5,862 um^2 of
cells. ``syn/floorplan_size.tcl`` makes the choice and ``syn/pin_edges.tcl``
applies it before pin placement.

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
the design's insertion delay before and after clock tree synthesis. A unit
without flops (``bbl_acc_finish``) has no clock tree, so its port delays are
given from a virtual clock of the same period, and a unit without a clock port
gets that virtual clock.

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
therefore kept. In ``bbl_ingress`` the macros take their clock 199 to 231 ps
after the clock port and the flops 202 to 223 ps after it. Merging the two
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

The figures of the last runs are in the README, under the measured results
and the known issues, each with the commit it was measured on. The units that
miss have one shape: a path from a unit input through logic to a unit output,
which the port budgets leave 30% of the cycle. ``bbl_acc_lookup`` and
``bbl_acc_finish`` have no flops at all, so every path through them has that
shape.
