Synthesis and layout
====================

Tornio-CE is synthesized and laid out with the stock OpenROAD flow scripts on
the ASAP7 PDK, at one 2,712 ps clock (368.64 MHz). The flow is driven by the files in
syn/, and the Makefile includes syn/syn.mk:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - syn/config.mk
     - Flow configuration: design files, build defines, macros, corners and floorplan
   * - syn/constraint.sdc
     - Clock and port constraints
   * - syn/synth_report.tcl
     - Post-synthesis OpenSTA report
   * - syn/merge_copies.tcl
     - Merge of repeated modules before synthesis
   * - syn/pnr_report.tcl
     - Post-route extraction and OpenSTA report
   * - syn/pnr_check.awk
     - Pass or fail of ``pnr`` on the report's figures
   * - syn/syn.mk
     - The make targets ``synth``, ``pnr``, ``gate`` and ``gate-top``
   * - dv/gate/
     - Gate-level reset check of a synthesized netlist

You need OpenROAD-flow-scripts with Yosys and its slang front end, and
``FLOW_HOME`` must point at its ``flow`` directory. Every output goes to
build/syn/, which is not committed.

Running
-------

``make synth`` synthesizes the full default build (tce_top with the IRC path,
the LMMSE banks and sounding reports) and times the netlist at the slow corner.
``make pnr`` takes the layout build (2 antennas, 2 layers, 52 PRB and an
8-symbol ring, selected by ``+define+TCE_BUILD_LAYOUT`` in rtl/tce_layout.f)
through floorplan, placement, clock tree synthesis, global and detailed
routing, then extracts the routed parasitics and times the layout at both
corners. It fails unless every signal net is routed, the router reports no
DRC violation, and the worst setup and hold slack at WC and at BC are all
zero or better.

The layout build of tce_top is far larger than 40,000 cells (tce_ras alone
has 31,569), so it is laid out unit by unit (``PNR_TOP=<unit>``) with the
same syn/config.mk and syn/constraint.sdc. A unit alone has every bus to its
neighbours as pins, and the pins rather than the cells can set the size of
its die, so a unit may need a lower ``CORE_UTILIZATION`` (see Results).

.. code-block:: sh

   make synth
   make synth SYN_TOP=tce_eq     # one unit alone, default build
   make pnr PNR_CORES=2
   make pnr PNR_TOP=tce_ras CORE_UTILIZATION=15

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - SYN_TOP
     - tce_top
     - Top of ``synth``. A unit is read with tce_pkg, the primitives and its own files (rtl/<unit>.sv and rtl/<unit>_*.sv), and with the files of other units that it uses, which syn/config.mk lists as ``TCE_NEEDS_<unit>`` (tce_fsmooth reads tce_dft, tce_report reads tce_stats_pkg).
   * - PNR_TOP
     - tce_top
     - Top of ``pnr``. A unit alone can be laid out at the layout build when the whole block is too large for the machine.
   * - TCE_EXTRA_FILES
     - empty
     - Further design files to read, relative to the repository root
   * - SYN_WORK
     - build/syn
     - Work area of the flow
   * - SYN_CORES
     - 4
     - Threads of the synthesis steps
   * - PNR_CORES
     - 2
     - Threads of placement and routing

The full design is read from rtl/tce_common.f, and the build's defines from
rtl/tce_default.f or rtl/tce_layout.f, so a file added to the design needs no
change in syn/.

A layout run of the whole block takes hours. Start it in the background on a
copy of the repository and keep other builds small while it runs. A unit run
of ``synth`` can take up to an hour and 6.5 GB when the machine is loaded.

Flow settings
-------------

The design is read by slang (``SYNTH_HDL_FRONTEND = slang``) with ``SYNTHESIS``
defined, which selects the macro views of tce_ram_sp and tce_ram_1r1w. Yosys
runs with ``SYNTH_ARGS = -noabc -noshare``, so the stock flow maps the logic
with its own ABC step against the liberty files. The adder map is empty
(``ADDER_MAP_FILE``) so that adders are left to ABC.

A unit alone is synthesized hierarchically (``SYNTH_HIERARCHICAL = 1``).
Every module larger than ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2
equivalents) is optimized and mapped as a module of its own, and smaller ones
are flattened into their parent. The whole block is synthesized flat
(``SYNTH_HIERARCHICAL = 0``) with each unit instance of tce_top named in
``SYNTH_KEEP_MODULES``, so the flattening stops at the units and each unit is
still optimized alone. The names follow the front end, which names a module
after its instance (``tce_ring$tce_top.u_ring``). The flat mode is needed
because the stock script applies ``SYNTH_ARGS`` only there, and ``-noshare``
must reach every pass: SHARE did not finish within 30 minutes on the layout
build or on tce_stats. A flat run without kept units optimizes the context
multiplexers of every unit in one module, and the default build ran out of
memory that way. ``SYNTH_ARGS``, ``SYNTH_HIERARCHICAL`` and
``SYNTH_MINIMUM_KEEP_SIZE`` are set with ``?=``, so you can override them on
the make command line.

The front end builds a module of its own for every instance, named after
the instance (``tce_solve_engine$tce_solve.g_engine[0].u_engine``), so the
twelve solver engines would be optimized and mapped twelve times. The flow's
``SYNTH_CANONICALIZE_TCL`` hook runs syn/merge_copies.tcl after reading,
which points every instance of a module named in ``TCE_MERGE_MODULES`` at
one copy and names it after the module. The module is then mapped once, and
the netlist instantiates it as often as the design does. In a flat run the
script also marks it ``keep_hierarchy``, so that it is not flattened. A
hierarchical run keeps it by its size like any other module, because
``keep_hierarchy -min_cost`` does not look into a module that is already
marked, and its submodules would otherwise be flattened into it. This is only correct while every instance
gets the same parameters. The default list holds the modules for which that
is true:

.. list-table::
   :header-rows: 1

   * - Module
     - Copies in tce_top
   * - tce_solve_engine
     - 12
   * - tce_dft (the engines of tce_fsmooth)
     - 4
   * - tce_dft_twiddle, which has no parameters
     - 32, 8 in each engine
   * - tce_fsmooth_rotate, one lane of the ramp rotation of tce_fsmooth_collect
     - 16

No optimization crosses the ports of a merged module. The canonicalize log
prints a line such as ``merge: tce_solve_engine from 12 copies`` for each
module that it finds, and ``TCE_MERGE_MODULES=`` on the command line turns
the merge off.

Arrays over 4,096 bits must be behind the RAM wrappers, which tile the ASAP7
fakeram7 and fakeregfile macros. The flow stops on any other memory over
``SYNTH_MEMORY_MAX_BITS`` (4,096 bits), and that includes a constant table
that Yosys turns into a ROM, so a table must be split below that size. Yosys
builds one ROM for every read of a table with a signal index, as wide as the
whole entry, even when only one field of a struct entry is used. A table is
therefore split into tables of one field each, or into rows that are read
with a constant row index and muxed after the read, as in
rtl/tce_dft_rom_pkg.sv. A wrapper of 4,096 bits or less is built from flops
unless its instance sets ``MACRO``, which the DMA write buffers do because a
32 by 128-bit buffer in flops took about 22,700 cells. The
macros are passed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. They have no
GDS, which ``GDS_ALLOW_EMPTY = fake.*`` allows. Macros are placed with a 2 um
halo.

Two corners are loaded, WC (slow, 0.63 V, 100 C) for setup and BC (fast,
0.77 V, 25 C) for hold. The flow optimizes at WC.

A unit laid out alone places its pins on M4 and M6 (left and right edges)
and on M5 and M7 (top and bottom). On M4 and M5 alone, the 10,239 pins of
tce_ras would need a die of about five times the area that its cells need
at the default utilization.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,712 ps period
   * - Clock uncertainty
     - 50 ps
   * - Input delay, maximum and minimum
     - 813.6 ps (30% of the period) and 50 ps
   * - Output delay, maximum and minimum
     - 813.6 ps and -20 ps (20 ps hold at the receiver)
   * - Input driver
     - BUFx4_ASAP7_75t_R
   * - Output load
     - 4 fF

Every port other than ``clk`` gets both delays, ``rst_n`` included. There is
no timing exception in the SDC.

Reports
-------

``make synth`` prints the worst setup slack at WC and the cell count, then the
cells and the worst endpoint of each instance below the top (one line a unit
for tce_top, one line a submodule for a unit alone). A path belongs to the
unit of its endpoint, and a unit whose endpoints are not among the 20,000
worst of the block is given as above the slack of the last of them:

.. code-block:: text

   synth: tce_top default worst setup slack WC <slack> ps
   synth: tce_top default cells <count> (macros <count>)
   synth: unit u_ring cells <count> worst setup slack WC <slack> ps, <startpoint> to <endpoint>

The full report, with the ten worst endpoints, the worst path in full and the
worst register-to-register paths, is in
build/syn/synth/logs/asap7/<top>_default/base/1_3_synth_report.log. Before
placement the reset net has no buffer tree, so its slew is meaningless. The
report therefore drops recovery and removal checks and the paths that start
at ``rst_n`` or at the reset synchronizer. The layout times all of them.

``make pnr`` prints the routed nets, the cells other than fill and tap
cells, the router's DRC count, and the worst
setup and hold slack at each corner, from the routed database with
propagated clocks. OpenRCX extracts the routed wires, and its SPEF is written
to build/syn/pnr/results/asap7/<top>_layout/base/5_4_pnr_report.spef and read
back into OpenSTA before any path is timed, because OpenSTA does not see
what OpenRCX keeps on the database. The rules have one RC corner, which is
applied to both timing corners.

.. code-block:: text

   pnr: routed nets <routed> of <signal nets>
   pnr: cells <count> (macros <count>)
   pnr: DRC violations <count>
   pnr: WC worst setup slack <slack> ps, worst hold slack <slack> ps
   pnr: BC worst setup slack <slack> ps, worst hold slack <slack> ps

Its log is build/syn/pnr/logs/asap7/tce_top_layout/base/5_4_pnr_report.log,
next to the logs of every flow step. syn/pnr_check.awk then reads these four
lines and fails the target on a net left unrouted, a DRC violation, a
negative slack, a missing DRC report or any figure it cannot read:

.. code-block:: text

   pnr check: PASS, every net routed, no DRC violation, no negative slack at WC or BC

Gate-level check
----------------

``make gate`` starts a synthesized netlist from X in Icarus Verilog, holds
every input at zero and ``rst_n`` low for 16 cycles, and then checks for 64
cycles that every control output is known (neither X nor Z). The flops of
the ASAP7 cell models start at X, and the macro models in rtl/macros/ start
with unknown contents. The cell models are read in place from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. Their timing checks and
delays are ignored, so the check is functional.

.. code-block:: sh

   make synth && make gate
   make gate GATE_TOP=tce_ras \
     GATE_NETLIST=build/syn/pnr/results/asap7/tce_ras_layout/base/1_2_yosys.v

.. list-table::
   :header-rows: 1

   * - Top
     - Control outputs checked
   * - tce_top
     - s_axis_iq_tready, m_axis_eq_tvalid, irq, the ``aw_ready``,
       ``w_ready``, ``b_valid``, ``ar_ready`` and ``r_valid`` bits of
       s_axil_rsp, and the ``aw_valid``, ``w_valid``, ``b_ready``,
       ``ar_valid`` and ``r_ready`` bits of m_axi_req
   * - A unit
     - Every output whose name ends in ``valid`` or ``ready``

The bit of each AXI field in the flattened struct ports of tce_top is read
from tce_pkg by dv/gate/tce_top_fields.sv, which Verilator runs first.
``GATE_NETLIST`` defaults to the netlist of ``make synth``
(build/syn/synth/results/asap7/<top>_default/base/1_2_yosys.v). The
testbench and the log are in build/gate/<top>/. The target is not in CI.

``make gate-top`` runs one top-level test with the netlist of ``GATE_TOP``
in place of its RTL. For a unit it takes the layout build's testbench
(dv/top_layout, run ``layout_clean``), and for tce_top the default one
(dv/top, run ``clean``), which you can change with ``GATE_TEST`` and
``GATE_RUN``. The unit's own RTL files are left out, and a wrapper with the
RTL's header and port types instantiates the netlist. Verilator does not
take the primitive tables of the ASAP7 cell models, so the cells are
modelled from the functions in the liberty files, which Yosys writes to
build/gate/top_<top>/cells.v. A netlist of tce_top is run without the
stream checks that dv/top binds into tce_top, because it does not keep the
nets they watch. The target builds the top level with Verilator, so it
needs a top-level build slot on a shared machine.

.. code-block:: sh

   make gate-top GATE_TOP=tce_ras \
     GATE_NETLIST=build/syn/pnr/results/asap7/tce_ras_layout/base/1_2_yosys.v

Only unit netlists have been checked, because no netlist of tce_top exists:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Check
     - Result
   * - tce_ras, layout build, synthesized by ``make pnr PNR_TOP=tce_ras`` at
       5c30f96
     - ``make gate GATE_TOP=tce_ras``
     - Pass, with rec_ready, flush_req_valid, wr_req_valid, wr_data_valid
       and wr_rsp_ready known from the first cycle after reset
   * - Same
     - ``make gate-top GATE_TOP=tce_ras``
     - Pass, run ``layout_clean``
   * - tce_job, default build, ``make synth SYN_TOP=tce_job`` at ce79215
     - ``make gate GATE_TOP=tce_job``
     - Pass, with desc_req_valid, desc_rsp_ready, irq, pilot_ready,
       pilot_req_valid and rec_valid known from the first cycle after reset
   * - tce_report, default build, ``make synth SYN_TOP=tce_report
       SYNTH_HIERARCHICAL=0 SYN_CORES=1 ABC_AREA=1`` at 8ccc414
     - ``make gate GATE_TOP=tce_report``
     - Pass, with rec_valid, wr_data_valid, wr_req_valid, wr_rsp_ready and
       wt_ready known from the first cycle after reset

Elaboration check
-----------------

``make elab`` checks the whole tce_top of the default build, every instance
included, in two tools. Verilator lints the flattened synthesis view
(``-DSYNTHESIS``) with UNDRIVEN, MULTIDRIVEN and UNOPTFLAT as errors, so an
undriven or multiply driven bit or a combinational loop through any number
of modules stops the target first. UNOPTFLAT works on whole variables, so it
can also flag a loop that exists only between different bits of one
variable, which then has to be split. Yosys then reads the hierarchy
(syn/elab.tcl) and runs these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Commands
     - Fails on
   * - Read
     - ``read_slang --keep-hierarchy``, ``hierarchy -check``
     - a missing module, an unassigned variable or an unconnected port
   * - Processes
     - ``select -assert-none p:*``
     - a process that the front end left unconverted
   * - Latches
     - ``select -assert-none`` on the latch cell types
     - any latch
   * - Modules
     - ``check -assert``
     - a loop, a conflicting driver or an undriven wire inside any module

A loop across modules was first looked for in Yosys on a flattened copy that
kept only the logic between module ports, but the selection of that logic
ran for over 4 minutes on the block without finishing, so Verilator's flat
check takes that part.

The front end elaborates every instance as a module of its own, so the twelve
solver engines are read twelve times. Without ``--keep-hierarchy`` it builds
the whole block into one module of 1,156,721 cells and 28.4 million wire bits
at 7a9c954, of which the twelve solver ALUs hold 876,600 (73,050 each), and
``proc`` on that module went past 11.7 GB before it was stopped. The script
does not run ``proc``, because the front end leaves no process and ``proc``
still took about 4 minutes on the hierarchical design. A check of the whole
flattened block went past 10 GB in 5 minutes and was stopped, and
``opt_clean`` before it took 10 minutes, 145 seconds of them on the two
tce_ls_calc instances, whose indexed accumulator writes build 1.6 million wire
bits each.

Results
-------

Slack is the worst setup slack at WC before placement. A unit synthesized
alone has the port budgets of the table above at its own ports, so an
input-to-output path has about 985 ps. Runs with ``ABC_AREA=1`` map with
the stock flow's area script, because the speed script spent over 12
minutes on the first tce_dft butterfly alone on a loaded machine. Their slack comes
from a mapping that does not aim at timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Worst path
     - Measured by
   * - tce_dma
     - 23,161
     - 10
     - +799.5
     - quiesce input to rd_req_ready output
     - ``make synth SYN_TOP=tce_dma`` at 8bb924b
   * - tce_job
     - 97,635
     - 8
     - +1,104.9
     - unit_busy input to u_regs.jobs_done_q (CNT_JOBS_DONE)
     - ``make synth SYN_TOP=tce_job`` at ce79215
   * - tce_ring
     - 109,207
     - 304
     - +779.4
     - wr input through the mirror slot lookup to the mirror_miss_inc output
     - ``make synth SYN_TOP=tce_ring`` at 277cb36
   * - tce_ras
     - 31,239
     - 0
     - +677.1
     - ctrl input (rec_base) to u_queue.req_addr_q
     - ``make synth SYN_TOP=tce_ras`` at 0766074
   * - tce_ingress
     - 78,092
     - 0
     - +524.4
     - ctx_flush input to the entries of the record job queue (u_jobq.mem_q)
     - ``make synth SYN_TOP=tce_ingress SYNTH_HIERARCHICAL=0 SYN_CORES=2
       ABC_AREA=1`` at 5c30f96, flat, area script
   * - tce_dft
     - 803,418
     - 314
     - +375.8
     - read count of stage 6 (g_stage[5].u_stage.rec_read) to its own
       buffer read address
     - ``make synth SYN_TOP=tce_dft SYN_CORES=2`` at 3cdbb5e, hierarchical,
       speed script
   * - tce_dft_butterfly, the radix-5 butterfly of stages 2 to 5 with its
       rotation and twiddle generator
     - 152,927
     - 0
     - +965.9
     - in_turn input through the 729-point table to g_rotate.u_twiddle.rom_729_q
     - ``make synth SYN_TOP=tce_dft_butterfly SYN_CORES=2 ABC_AREA=1
       TCE_EXTRA_FILES="rtl/tce_dft_pkg.sv rtl/tce_dft_rom_pkg.sv
       rtl/tce_dft_twiddle.sv rtl/tce_dft_rotate.sv"`` at a6a9ad8,
       hierarchical, area script
   * - tce_dft_stage, stage 2 (radix 5 and rotation)
     - 175,886
     - 39
     - -3.4
     - out_free_words input to the read address of the stage buffer
     - ``make synth SYN_TOP=tce_dft_stage SYN_CORES=2 ABC_AREA=1
       VERILOG_TOP_PARAMS="STAGE 1" TCE_EXTRA_FILES="rtl/tce_dft_pkg.sv
       rtl/tce_dft_rom_pkg.sv rtl/tce_dft_butterfly.sv rtl/tce_dft_twiddle.sv
       rtl/tce_dft_rotate.sv rtl/tce_dft_input.sv rtl/tce_dft_space.sv"`` at
       a6a9ad8, hierarchical, area script
   * - tce_dft_reorder, the lane stage and the natural-order output
     - 182,216
     - 80
     - +1,285.9
     - record read count (rec_read) to the free_frames output
     - ``make synth SYN_TOP=tce_dft_reorder SYN_CORES=2 ABC_AREA=1
       TCE_EXTRA_FILES="rtl/tce_dft_pkg.sv rtl/tce_dft_rom_pkg.sv
       rtl/tce_dft_lane.sv rtl/tce_dft_twiddle.sv rtl/tce_dft_rotate.sv
       rtl/tce_dft_input.sv rtl/tce_dft_space.sv"`` at a6a9ad8,
       hierarchical, area script
   * - tce_eq
     - 479,302
     - 227
     - +274.2
     - ctx_flush input to the flushed-sample totals (u_flush.open_q)
     - ``make synth SYN_TOP=tce_eq SYN_CORES=2`` at 9733562, hierarchical,
       speed script
   * - tce_finterp
     - 557,229
     - 130
     - +144.0
     - LMMSE row index (u_lmmse.r_idx_q) to the products of each filter
       (u_mac.prod_q)
     - ``make synth SYN_TOP=tce_finterp SYN_CORES=2`` on the unit files of
       1e86542, hierarchical, speed script
   * - tce_fsmooth
     - 3,772,096
     - 2,000
     - not measured
     - the timing step ran out of memory (see below)
     - ``make synth SYN_TOP=tce_fsmooth SYN_CORES=2`` at d896951,
       hierarchical, speed script, whose own timing report ran out of
       memory
   * - tce_fsmooth_in, group capture and sub-band setup
     - 43,253
     - 128
     - +626.0
     - ctx_flush input to the holder output
     - ``make synth SYN_TOP=tce_fsmooth_in SYN_CORES=2
       TCE_EXTRA_FILES="rtl/tce_fsmooth_table_pkg.sv
       rtl/tce_fsmooth_pkg.sv"`` on the unit files of 9aa3a22,
       hierarchical, speed script
   * - tce_fsmooth_feed, with the per-port extension and the delay buffer
       reads
     - 161,230
     - 24
     - +452.5
     - groups input to the forward job register (fwd_group_q)
     - ``make synth SYN_TOP=tce_fsmooth_feed SYN_CORES=2
       TCE_EXTRA_FILES="rtl/tce_fsmooth_table_pkg.sv rtl/tce_fsmooth_pkg.sv
       rtl/tce_fsmooth_ext.sv rtl/tce_fsmooth_read.sv"`` at 10caffc,
       hierarchical, speed script
   * - tce_fsmooth_collect, ramp removal and scaling
     - 178,412
     - 0
     - +577.1
     - xform input to the dly_wr_addr output
     - ``make synth SYN_TOP=tce_fsmooth_collect SYN_CORES=2
       TCE_EXTRA_FILES="rtl/tce_fsmooth_table_pkg.sv
       rtl/tce_fsmooth_pkg.sv"`` at 10caffc, hierarchical, speed script
   * - tce_fsmooth_out, output order
     - 30,099
     - 0
     - +933.7
     - pass_active input to the busy output
     - ``make synth SYN_TOP=tce_fsmooth_out SYN_CORES=2
       TCE_EXTRA_FILES="rtl/tce_fsmooth_table_pkg.sv
       rtl/tce_fsmooth_pkg.sv"`` at 10caffc, hierarchical, speed script
   * - tce_ls
     - 767,423
     - 340
     - +631.4
     - ctx_flush input to the busy output, and +715.2 ps between flops
       (u_est.u_seq)
     - ``make synth SYN_TOP=tce_ls SYN_CORES=2 SYN_WORK=build/syn_ls`` at
       bbf50a6, hierarchical, speed script
   * - tce_ls_emit (estimation pass of tce_ls)
     - 225,233
     - 66
     - +752.6
     - gen input to the stats_taken output
     - ``make synth SYN_TOP=tce_ls_emit TCE_EXTRA_FILES="rtl/tce_ls_pkg.sv
       rtl/tce_ls_calc.sv rtl/tce_ls_rot.sv" SYN_CORES=2`` at 09c8617,
       hierarchical, speed script
   * - tce_report
     - 45,822
     - 4
     - +353.6
     - ctx_cfg input to the wr_req register (the report address of a header)
     - ``make synth SYN_TOP=tce_report SYNTH_HIERARCHICAL=0 SYN_CORES=1
       ABC_AREA=1`` at 8ccc414, flat, area script
   * - tce_stats
     - 1,469,874
     - 476
     - -2,803.8
     - read pointer of the record queue (g_record_cov.u_records.rd_ptr_q)
       to itself (see below)
     - ``make synth SYN_TOP=tce_stats SYN_CORES=2`` at 9733562, whose unit
       files are those of b7b34ed, hierarchical, speed script

The tce_dma, tce_job, tce_ring and tce_ras rows were measured with the
hierarchical settings above on RTL that is on main. The tce_job run took
about 3 minutes in Yosys at 330 MB. Its modules are tce_job itself (29,373
cells), tce_job_regs (30,230), tce_job_check (25,647), tce_job_seg (6,625)
and tce_job_pilot (5,760), and its worst path between flops, in the layer
sort of tce_job_seg, has +1,203.3 ps. The unit was 72,643 cells at a8d11a0,
and the growth was not broken down by change. tce_solve has no row (see
below).

tce_finterp failed in ABC with status B in a hierarchical run with the area
script (``make synth SYN_TOP=tce_finterp SYN_CORES=2 ABC_AREA=1`` on the
unit files of 5c30f96 with the bank loader of 77d29fc), after 11 minutes of
Yosys at a peak of 4.2 GB, on tce_finterp_lmmse, which held all 192 filter
products and their sums in one module. The filter of each antenna is now a
module of its own (tce_finterp_mac), and the taps of the collection slots
and the queued bundles, which were 2 x 12,288 bits of flops, sit in twelve
tce_ram_1r1w of eight words (72 fakeregfile_32x46 macros,
doc/design/finterp.rst). A first run of this RTL at 3d96bbb passed the
memory check and was stopped by a SIGTERM from outside the flow, in ABC
after 6.8 minutes of Yosys at 1.7 GB. The same run at ca1cc5f, whose unit
files are those of 7b72723, took 19.7 minutes in Yosys at a peak of 2.1 GB
and gave 908,920 cells and 130 macros. It fails at the slow corner by
599.4 ps:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
   * - tce_finterp_mac (each of eight)
     - 88,600
   * - tce_finterp_lin
     - 73,519
   * - tce_finterp_avg
     - 67,347
   * - tce_finterp_lmmse, without its filters
     - 25,888
   * - tce_finterp_select
     - 16,658
   * - the rest
     - 16,708

The failing path started at the read buffer register of the tap RAMs, whose
output was one inverter that drove the read address of all 72 tap macros
(2,326 ps) and the compares of the twelve bypass flags. The compares now use
the next read buffer and the write enables one cycle ahead (a registered
match flag for each tap), so that register drives only the macros. The run
at 10caffc, which has that change, used the speed script and took 38
minutes in Yosys at a peak of 1.8 GB. The tap read address now meets with
+222.9 ps, which is also the worst path between flops. One endpoint still
fails, by 345.6 ps. Its path runs from the ctx_flush input through the
ready of u_lin and the whole pipeline of u_avg to the ls_est_ready output,
which leaves about 985 ps between the two port budgets. The next worst
endpoints meet with +189.3 ps. u_avg meets with +199.8 ps, u_lin with
+583.6 ps and u_select with +827.5 ps. A two-entry register slice between
u_avg and u_lin now gives u_avg a registered ready (doc/design/finterp.rst),
so ls_est_ready no longer depends on the ready of u_lin. The same run on
the unit files of 1e86542, which has the slice, took 53 minutes in Yosys
at a peak of 1.8 GB and meets with +144.0 ps at 557,229 cells and 130
macros. Its worst path runs between flops, from the LMMSE row index to the
products of the filters. u_avg meets with +498.5 ps, u_lin with +673.5 ps
and u_select with +855.8 ps, and ls_est_ready is no longer among the
worst endpoints.

The modules of tce_fsmooth meet at the slow corner when each is
synthesized alone (see the table above). tce_fsmooth_collect took 40
minutes of Yosys at a peak of 0.9 GB that way, most of it in ABC on its 64
rotation products and 32 rounding shifters in one module. The products now
sit in tce_fsmooth_rotate, one instance for each engine and bank, which the
merge maps once. The first run of tce_fsmooth_in stopped at the memory
check, because Yosys built a ROM of 512 entries by up to 90 bits from each
comb factor's sub-band table. The table is stored in rows of 128 entries of
28 bits (doc/design/fsmooth.rst, Sub-band table), so no ROM built from it
exceeds 4,096 bits, in tce_fsmooth_in, tce_fsmooth or tce_top.

The whole unit was synthesized with ``make synth SYN_TOP=tce_fsmooth
SYN_CORES=2`` at d896951, with the default merge list (hierarchical, speed
script). The canonicalize log printed ``merge: tce_dft from 4 copies``,
``merge: tce_dft_twiddle from 32 copies`` and ``merge: tce_fsmooth_rotate
from 16 copies``. Yosys took 48 minutes at a peak of 4.0 GB and wrote a
netlist of 3,772,096 cells with its four engines.
The timing report of that make target ran out of memory. OpenROAD passed
18 GB on the netlist with four engines at both corners and was killed by
the kernel, and the machine's memory guard stopped other builds while it
grew, among them the first run of tce_dft at 3cdbb5e. The netlist was
then timed at WC alone with engines 1 to 3 replaced by empty modules, which
leaves 1,357,885 cells and 1,058 macros. Paths inside those three engines
and across their ports were not timed. They are copies of engine 0 and its
ports, which were. This timing used an OpenSTA script kept outside the
repository. Because no make target measured them, its slacks are not given
here. It found three groups of failing endpoints, largest first: from
u_out.prb_q through emit_sc to the read address of each output buffer bank
(out_rd_addr), from u_out.prb_q to the output data register of u_out
(out_data), and, in engine 0, from the read count of stage 6 to the buffer
read address of stage 5, the path that 3cdbb5e removes. Every other
endpoint met. An output buffer bank is 64 fakeregfile_128x64 macros, and its read address is formed from
prb_q and driven to all 64 macros by one gate (a NOR2x1 and one BUFx2
behind it). tce_fsmooth_out met alone with +933.7 ps because its
out_rd_addr port saw none of that load. The read address of each bank
must come from a register of its own, formed a cycle ahead of the read.
This has not been done, and the unit has not been run again.

An earlier run of the unit with the engines merged, at b7b34ed with
``TCE_MERGE_MODULES="tce_dft tce_dft_twiddle"`` on the command line,
handed ABC the whole engine as one module of about 814,000 nodes, because the merge script then
marked every merged module ``keep_hierarchy`` and the size rule does not
look into such a module. It was stopped after 12 minutes in ABC of that
module, and the merge script was changed (see Flow settings).

The runs of tce_finterp and of the modules of tce_fsmooth at 10caffc,
9aa3a22 and 1e86542 were made on 2026-12-23, and those of tce_dft and
tce_fsmooth at b7b34ed, d896951 and 3cdbb5e on 2026-12-24.

tce_ingress meets at the slow corner. Its worst path enters at ctx_flush
with the 813.6 ps input budget and ends at the entry registers of the record
job queue, and its worst path between flops, from u_rec.bounds_q to
u_rec.eligible_q, meets with +1,114.6 ps. The register stage between the
tracker's record jobs and the queue removed the failing path of 61d1074 (ctx_cfg
through the tracker's count and the queue's merge add, -279.5 ps). The run took
2 minutes in Yosys at a peak of 1.6 GB.

tce_dft fails at the slow corner by 22.1 ps at b7b34ed, with 804,677
cells and 314 macros. The run took 42 minutes in Yosys at a peak of 3.0 GB.
Its six stages, with their butterflies, rotations and twiddle generators,
hold 674,081 cells, and tce_dft_reorder with the lane stage 130,596. Its
butterflies form every radix-3 and radix-5 output from five constant
products in shifts and adds, and each of its rotations and twiddle
generators takes three real products a complex product, none wider than 18
by 18 bits (doc/design/dft.rst). The last whole-engine figure before this
RTL, 1,994,099 cells at 5c30f96, had no slack.

The 78 failing endpoints are the read address pins of the 39 buffer macros
of stage 5. Each failing path starts at the record read count of stage 6.
That count selects the stage's record, so it reaches the free record count
of tce_dft_space only after a tree of 14 buffers (about 780 ps). The free
record count went to the credit compare of stage 5 with no register, and
the read address that the compare selects drives all 39 macros from one
gate (1,277 ps). The same path from the reorder memory to stage 6 had
+230.9 ps, and no other endpoint was within 400 ps of failing. At 3cdbb5e
the free record count is registered (doc/design/dft.rst, Lane stage and
reorder). The run at 3cdbb5e meets with +375.8 ps, with 803,418
cells and 314 macros, and took 32 minutes in Yosys at a peak of 2.6 GB,
with the eight twiddle generators mapped once. Its worst path now stays inside stage 6, from the read count
to the stage's own buffer read address, and the output side meets with
+1,112.8 ps.

The largest submodule was run alone in the small slot. It is the butterfly
of stages 2 to 5 with the radix-5 constants, its four rotations and its
twiddle generator, 152,927 cells, and it meets with +965.9 ps. Its worst
path enters at in_turn with the 813.6 ps input budget, which inside the
engine starts at a register of the stage. Its worst path between flops, an
18 by 18 product of the twiddle generator, has +1,656.2 ps. The run took 8
minutes in Yosys at 950 MB.

A whole radix-5 stage (the second, with its stage buffer of 39 macros, its
records, read walk and serializer beside the butterfly) has 175,886 cells,
of which the butterfly holds 141,967 and the stage logic 28,350. It fails
by 3.4 ps on a path that enters at out_free_words with the 813.6 ps input
budget and reaches the read address of the buffer through the credit
compare. Inside the engine out_free_words is a register of the next stage,
so the path there has the input budget to spare. Its worst path between
flops, from the record read pointer to the buffer's read address, has
+549.7 ps. The run took 8 minutes in Yosys at 960 MB. The output side
(tce_dft_reorder with the lane stage, its three twiddle generators and
three rotations, and the 16 reorder RAMs in 80 macros) has 182,216 cells,
147,456 of them in the lane stage, and meets with +1,285.9 ps, and its
worst path between flops has +1,611.8 ps. That run took 3 minutes in Yosys
at 530 MB.

tce_report meets with +353.6 ps. Its write data now leaves through an output
register, which removed the path from ctx_cfg to wr_data through no flop
that failed by 121.4 ps at 3866a4c (42,218 cells). The register adds about
3,600 cells. The worst path between flops, from hold_layer_q to the write
data of the entry queue's register-file macro, has +972.3 ps. The run took
about 90 seconds in Yosys at 680 MB. The tce_report changes after 8ccc414
only add the loaded and ended bits of each context to its busy term and were
not synthesized.

Size of the DMA and the job unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units were synthesized before and after their changes with the same
settings (``make synth SYN_TOP=<unit>``, hierarchical, speed script).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at d454b02
     - Cells after
     - Slack before and after (ps)
   * - tce_dma
     - 68,549
     - 23,161 (8bb924b)
     - +791.8 and +799.5
   * - tce_job
     - 74,174
     - 72,643 (a8d11a0)
     - +1,254.8 and +1,220.9

Of the DMA's cells, 45,508 were its two write buffers. Each is 32 beats of
128 bits, exactly 4,096 bits, so the wrapper built it from flops with a
write decoder and a 32-way read mux. Each now sits in three
fakeregfile_32x46 macros. The rest of the DMA (about 23,000 cells) is
mostly its four-deep output FIFOs, one for each read client and one for
the write data, about 2,250 flops in all.

The job unit holds a job context three times in flops, once for each of
the two contexts and once for the copy under validation, 2,836 bits each.
Of the 6,500 flops in tce_job itself (29,317 cells), 5,672 are the two
contexts, and of the 3,217 flops in tce_job_check (22,184 cells), 2,836 are
the copy. Each bit costs a reset flop, the inverter of its QN output, its
load mux and a share of the fanout buffers. Writes indexed by the descriptor
beat's user and by user_q built a decoder and a mask across all 16 users for
each field. Writing each user on a compare with its own index removed them,
but ABC had already shared most of that logic, so the change saves only
1,531 cells. Building the job straight into the free context would remove
most of the copy. That changes what ctx_cfg shows for a free context during
validation, so it needs the top-level runs, and it has not been done.

The engine solver (12 engines with 48 complex 18 by 18 bit multipliers in
all) meets 2,712 ps at the slow corner with +5.6 ps. ``make synth
SYN_TOP=tce_solve SYNTH_HIERARCHICAL=0 SYN_CORES=2`` at 2e274e8 gave
2,003,307 cells and 450 macros. Yosys took 15 minutes at a peak of 4.7 GB.
The worst path runs from the ring position of an engine
(g_engine[11].u_engine/turn_q) through the search for a free thread slot
to the dispatch (fe_slot_q). About 1 ns of it lies in one inverter that
drives the position to the slot logic of the engine, unbuffered before
placement. The worst endpoint of each register of that netlist, which
syn/synth_report.tcl reports, is given below by stage:

.. list-table::
   :header-rows: 1

   * - Stage
     - Worst path
     - Worst setup slack at WC (ps)
   * - Dispatch of tce_solve
     - An engine's turn_q to fe_slot_q
     - +5.6
   * - Read of the segment table
     - head_q to the read address of the weight and status RAMs
     - +14.7
   * - Rounding stage
     - u_alu.u_round.d3_q to u_alu.u_round.out_ma, and to out_data at
       +100.2
     - +61.1
   * - Sums stage
     - u_alu.u_mac.p5_q to u_alu.u_mac.out_raw
     - +84.8
   * - Final rounding
     - u_alu.u_result.amount7_q to the thread contexts (ctx0), and to the
       result queue (u_res_fifo) at +121.9
     - +87.1
   * - Operand stage
     - The operation (op1_q) to the alignment shifts in
       u_alu.u_operand.out_data
     - +113.2
   * - Maximum of the results
     - u_alu.u_mac.out_raw to u_alu.u_result.fmax7_q
     - +118.2
   * - Set stage
     - u_alu.u_operand.out_ctl to u_alu.u_round.d3_q
     - +288.0

The result bus, the candidate status of the segment table (entry_done_q and
entry_fail_q) and the product stage have no endpoint among the 20,000 worst,
so each meets with more than +343.9 ps. Against the run at fd0cc70, which
failed by 199.1 ps in the result bus, the granted result word is registered
ahead of the segment table, the set stage encodes the leading-one counts
from smears formed in the operand stage, the turn stage adds the step
exponents, and the product stage inverts the subtracted partial product
(tce_solve, Operation). The rounding, final rounding and result maximum
stages were not changed. Their figures differ from that run because ABC
mapped a different engine.

The figures below are of the earlier run at 4639ecd, before the front end,
the dispatch and the engine were changed as described after the table.

``make synth SYN_TOP=tce_solve SYNTH_HIERARCHICAL=0 SYN_CORES=2`` at
4639ecd (the solver files of 4733bd0) gave 2,196,968 cells and
450 macros (444 fakeregfile_128x64 and 6 fakeregfile_32x46), of which each
engine holds 175,936 cells and tce_solve outside the engines 85,736. Yosys
took 21 minutes at a peak of 4.8 GB, and the timing step held 12.7 GB. The
results are:

.. list-table::
   :header-rows: 1

   * - Part
     - Worst setup slack at WC (ps)
     - Worst path
   * - tce_solve
     - -16,366.3
     - u_front.raw_q to u_front.largest_q, the largest channel component
       found by a chain of 64 compares in one cycle
   * - tce_solve outside u_front
     - -2,129.3
     - From u_front.raw_q[5] (bit 0 of the covariance exponent) through the
       frame and shift of the pass to the rounding of the loaded covariance
       at load_word_q
   * - One engine, between registers
     - -353.3
     - From the set stage register (u_alu.u_round.d3_q) to the diagonal
       of a factor column in u_alu.u_round.out_data, through the amount,
       the rounder, the add of the identity and the limit
   * - One engine, sums stage
     - -347.6
     - To the sums (u_alu.u_mac.out_raw) at the end of the sums stage

The engine figures come from OpenSTA on the engine module of that netlist
alone, with the clock and uncertainty of syn/constraint.sdc and no port
delays, because the unit report gives one line for the top only.

4733bd0 gives every engine its start strobe, slot and context, and its
thread input write strobe, slot and entry, from registers of its own that
load only for that engine. At b6fa625 the unit failed by -44,690.1 ps,
because two unbuffered gates of the dispatch drove the starting context of
all twelve engines (fe_cand_q[1] to g_engine[0].u_engine ctx0), and that
path is gone. The thread input word (load_word_q) is still one register
that drives the input RAM of all twelve engines, one macro data pin a bit
in each.

The compare chain of u_front has since been replaced by an OR of the
channel bits and a compare tree (be4d86d). The dispatch now registers the
loading and the shift of the pass one cycle ahead of the rounders of the
loaded covariance, which it can do because it always spends a cycle in
FE_DISPATCH before it loads (b765487). The sums stage has no round increment
and the inverse rows are rounded in the final stage (069f35b, 7e88895). The
run at fd0cc70 holds all of these, and neither the front end nor the
dispatch path appears among its worst paths.

Two earlier runs of the same command on the files of 4733bd0, beside a
layout run, were stopped by the machine's memory guard, the first as Yosys
handed the flattened module to ABC after 11 minutes at 4.8 GB, the second 2
minutes into the synthesis script at 4.3 GB. The restructured engine of
7e88895 is in the run at fd0cc70 above.

Its run is ``make synth SYN_TOP=tce_solve
SYNTH_HIERARCHICAL=0 SYN_CORES=2``, in which syn/merge_copies.tcl maps the
twelve engine copies as one module. On the unit files of 106b65a that run
(with ``ABC_AREA=1``) read and merged the design in 6.5 minutes and was
killed by the kernel after 29.6 minutes in the synthesis script, in an OPT
pass at a peak of 3.6 GB, while the shared machine had run out of memory. On
the files of ee836f4 it was run twice. Each time it read and merged the
design in about 2 minutes and was stopped in the OPT pass that follows
technology mapping, after 7 and 3 minutes of the synthesis script, at a peak
of 4.8 and 4.9 GB, when the shared machine ran short of memory beside a
layout run of 10.8 GB. Neither gave a cell count or a slack. The flat run
holds one engine and the rest of tce_solve, which the proxy below puts at
122,486 cells at ee836f4 when the engines are left as black boxes.

An engine is larger than the architecture allows, which is about the size
of its 16 real multipliers twice over (roughly 60,000 cells). The table
gives the cells that a quick Yosys run of tce_solve_engine alone hands to
ABC (``synth -top tce_solve_engine -flatten -noabc -noshare`` after
read_slang of the solver files with ``-DSYNTHESIS``, then ``stat``). This is
a proxy to compare versions, not a flow figure.

.. list-table::
   :header-rows: 1

   * - Commit
     - Change
     - Proxy cells
   * - 5c30f96
     - before the changes below
     - 319,876
   * - f78ebb4
     - one rounder a component in the operand and result stages, one adder
       a mac lane
     - 271,575
   * - bb69b3e
     - rounding amounts limited to seven bits ahead of the rounders
     - 269,198
   * - 64724aa
     - base values rounded in the round stage, only the read context fields
       carried down the pipeline, thread input loaded and read by word
     - 240,970
   * - 09c8617
     - one weight exponent and one An exponent a layer
     - 241,713
   * - ee836f4
     - the range maxima of the exponents in one network, only the fields
       read later carried between stages, the thread contexts in a ring,
       the loaded covariance rounded once at dispatch, leading-one counts
       by a prefix chain
     - 177,892
   * - 77ee783
     - limits by the upper bits of a value instead of two compares
     - 172,862
   * - 069f35b
     - the round bit of the alignment taken as the carry of the lane adder,
       six-bit amounts for the final rounding, a result queue of four words
     - 165,676
   * - 7e88895
     - inverse rows rounded by the final rounding instead of their own
       rounders in the sums stage
     - 163,750

Run by the same proxy with the hierarchy kept (and ``--keep-hierarchy`` for
read_slang) at 7e88895, the mac stage holds 56,418 cells, of which the
sixteen 18 by 18 bit products take about 38,000 (one such product alone is
2,378), the rounding stage 35,411, the result stage 23,501, the operand
stage 21,856, the reciprocal square root 13,013, the contexts, turns and
write-back 10,714 and the result queue 2,813. About 16,900 of the cells are
flops. What remains above the aim is mostly the 16 rounders and 8
leading-one counters of the rounding stage (about 16,600 of its cells are
multiplexers), the 16 rounders and 8 counters of the result stage, the
alignment shifters and adders of the sums and the pipeline registers.

A stage of the engine is not yet one arithmetic step. The write-back of an
operation lands seven cycles after its turn, one cycle before the next turn
of its thread, so another stage needs a ring of more than eight thread
slots. That lengthens every thread and raises the segments in flight, which
the 64 entries of the segment table then limit, so it has not been done.
By reading, the sums stage chains the partial-product add, the alignment
and the lane adder, or for a dot product one adder tree of the aligned
terms, and the rounding stage chains the subtraction of the amount with a
rounder. The operand stage smears each value for the leading-one count of
the set stage, the product stage adds the identity to the diagonal of a Gram column, and the
rounding amounts of the result stage come from the maximum of a scaling
alone.

A run of the engine alone (``make synth SYN_TOP=tce_solve_engine
SYNTH_HIERARCHICAL=0 ABC_AREA=1`` on the unit files of bb69b3e, which
syn/config.mk reads through ``TCE_NEEDS_tce_solve_engine``) spent 51.7
minutes in Yosys at a peak of 5.2 GB and then failed when the kernel killed
ABC (status 9) in the same shortage of memory, so it gave no figure either.
A run of the engine at 64724aa was queued and withdrawn for lack of time.

The other units were run alone and flat at d250970 (``make synth
SYN_TOP=<unit> SYNTH_HIERARCHICAL=0 SYN_CORES=2``), one after the other at a
lowered priority on a machine shared with other builds. None gave a figure:

.. list-table::
   :header-rows: 1

   * - Unit
     - Outcome
   * - tce_ls, tce_stats
     - Failed at elaboration, because tce_phase_trig, which both rotate
       through, was not read with a unit's own files
   * - tce_report
     - Failed at elaboration within seconds, because it uses the package
       tce_stats_pkg of another unit, which ``SYN_TOP`` alone did not read

syn/config.mk now reads tce_phase_trig and tce_eq_sine with the primitives
and the files of other units that a unit needs, and these units pass
elaboration with the flow's read_slang settings. The largest memory that
Yosys infers in tce_dft is 2,304 bits, because its plan and twiddle tables
are split into rows of one field each (rtl/tce_dft_rom_pkg.sv).

tce_ls holds 168 products of 16 by 16 bits: 64 in the measurement instance
of tce_ls_calc (four lanes of four antennas), 32 in its estimation instance
(one lane of eight antennas), 32 in the relative ramp rotation and 4 in the
pilot ramp rotation of tce_ls_emit, and 36 in tce_ls_seq. The estimation pass
takes the lanes of an RE one a cycle, at the rate of its pilot reads
(doc/design/ls.rst, Lanes). The code rotation of every lane and antenna
negates the 16-bit parts once and scales in shifts and adds, and the despread
sums of each tce_ls_calc instance are held in one array per block parity,
each under 4,096 bits, with one adder per lane and parity.

With four lanes in the estimation pass the unit held 372 products, and it
had no cell count or slack. ``make synth SYN_TOP=tce_ls SYNTH_HIERARCHICAL=0
SYN_CORES=2 ABC_AREA=1`` at 5c30f96 was killed by the kernel for lack of
memory, at a peak of 6.8 GB, as it wrote the flat netlist out for ABC. The
hierarchical run (``make synth SYN_TOP=tce_ls SYN_CORES=2 ABC_AREA=1`` on the
design files of a36171e) crashed in ABC on the estimation instance of
tce_ls_calc (status B), at a reported peak of 9.4 GB against the 9 GB limit
of the synthesis slot. Before mapping, Yosys now hands ABC 207,085 cells of
tce_ls_emit, against 801,151 with four lanes (``synth -flatten -noabc
-noshare`` of the module alone, at a peak of 0.8 GB against 2.7 GB).

The restructured unit meets at the slow corner. ``make synth SYN_TOP=tce_ls
SYN_CORES=2 SYN_WORK=build/syn_ls`` at bbf50a6 (hierarchical, speed script,
run on 2026-12-23) took 45 minutes of Yosys at a peak of 2.6 GB beside other
synthesis runs and gave 767,423 cells, 340 macros and +631.4 ps. Its
submodules have these worst endpoints:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Worst setup slack (ps)
     - Worst path
   * - tce_ls itself
     - 5,261
     - +631.4
     - ctx_flush input to the busy output
   * - u_meas
     - 311,887
     - +718.2
     - code removal stage of u_calc (lanes_q to rot3_q)
   * - u_est.u_emit
     - 224,592
     - +715.6
     - code removal stage of u_calc (lanes_q to rot3_q)
   * - u_est.u_seq
     - 103,380
     - +715.1
     - s2_code_q to s3_entry_q
   * - u_est.u_join
     - 36,775
     - +1,265.9
     - ctx_flush input to the item queue
   * - u_est.u_walk
     - 34,183
     - +1,168.3
     - plan_ctx to the pilot RE test of u_lanes (s1_hit_q)
   * - u_store
     - 29,636
     - +1,117.2
     - pilot_rsp input to the registered write row (bank_row_q)
   * - u_users
     - 17,524
     - +833.7
     - ctx_cfg input to the geometry table (geo)
   * - u_shared
     - 4,185
     - +1,105.9
     - meas_beat input to the event queue

The same run (``make synth SYN_TOP=tce_ls SYN_CORES=2``) on the design files
of 09c8617 gave 763,964 cells and -3,288.5 ps, at the write address of the
pilot store macros, which was computed from pilot_rsp and the beat count in
the cycle that wrote it and drove every macro of the store. tce_ls_store now registers the row, value
and enable of each bank ahead of its macros, so the write lands one cycle
after the beat. The measurement pass missed by 23.0 ps in that run, from the
ctx_flush input through the despread slot search of tce_ls_calc, which no
longer reads ctx_flush. The estimation pass was also synthesized alone
(``make synth SYN_TOP=tce_ls_emit TCE_EXTRA_FILES="rtl/tce_ls_pkg.sv
rtl/tce_ls_calc.sv rtl/tce_ls_rot.sv" SYN_CORES=2`` at 09c8617, hierarchical,
speed script, in 10 minutes of Yosys at a peak of 0.86 GB). It meets with
225,233 cells and 66 macros. Its estimation instance of tce_ls_calc has
114,931 cells and +855.7 ps between flops, and its two ramp rotations have
63,623 and 12,656 cells.

tce_stats was run flat with the speed script (``make synth SYN_TOP=tce_stats
SYNTH_HIERARCHICAL=0 SYN_CORES=2``) on the unit files of fd91ff4, started on
an idle machine. It passed the memory check and the coarse and fine scripts, handed
the flattened module to ABC after 50 minutes of Yosys at 7.3 GB, and was
stopped after 80 minutes, 30 of them in ABC at 2.1 GB, without a figure.

The unit was then restructured to products of at most 18 by 18 bits between
registers, one noise lane and one queue for the results and one for the
records, each with its covariance (doc/design/stats.rst, Datapath). The
table gives the cells that Yosys hands to ABC for each changed submodule
alone (``synth -top <module> -flatten -noabc -noshare`` and ``stat`` after
read_slang of the unit files with ``-DSYNTHESIS`` and empty macro modules).
It is a proxy to compare versions, not a flow figure.

.. list-table::
   :header-rows: 1

   * - Module
     - fd91ff4
     - 94fd938
     - Change
   * - tce_stats_cov
     - 653,082
     - 574,881
     - one sum per entry, no imaginary sums on the diagonal, products and
       scaling in parts of at most 18 by 18 bits
   * - tce_stats_doppler
     - 343,185
     - 174,863
     - one layer a cycle, user sums written on a compare with the user
   * - tce_stats_resid, with tce_stats_lane
     - 275,156
     - 279,717
     - reference and energy products in parts
   * - tce_stats_lane
     - 189,034
     - 187,776
     - energy squares in parts
   * - tce_stats_finish, with tce_stats_noise
     - 163,712
     - 99,143
     - mean by shifts and adds, squares in parts, mean scaling one layer a
       cycle
   * - tce_stats_noise
     - 28,328
     - 7,263
     - one lane for the five terms

tce_stats_chan (71,174), tce_stats_timing (114,369) and tce_stats_quality
(206,814) were not changed at 94fd938.

Over the seven submodules of the unit, the proxy falls from 1,827,492 to
1,520,961 cells. The flat run of the restructured unit (``make synth
SYN_TOP=tce_stats SYNTH_HIERARCHICAL=0 SYN_CORES=2`` on the unit files of
94fd938) was started at 07:40 UTC beside a layout run at 10.5 GB. It passed
the memory check and the coarse script and was in the technology mapping of
the fine script after 4.9 minutes at 6.2 GB, where the run of fd91ff4 was
after about 7 minutes, when the machine's memory guard stopped it with 1.4 GB
left on the machine. A second run of the same unit files, started at 07:56
UTC with the layout run at 12.5 GB, was stopped by the guard the same way
after 2.7 minutes at 4.2 GB. tce_stats therefore still has no cell count,
macro count or slack.

The record assembly alone, with its noise lane (``make synth
SYN_TOP=tce_stats_finish SYNTH_HIERARCHICAL=0 SYN_CORES=2
SYN_WORK=build/syn_finish TCE_EXTRA_FILES="rtl/tce_stats_pkg.sv
rtl/tce_stats_noise.sv"`` at c2ee97f, in the small synthesis slot), took 4.2
minutes of Yosys at 0.6 GB and gave 114,616 cells and 4 macros. It meets at
the slow corner with +455.7 ps, on the path from the res_seg input with its
813.6 ps budget to the pass_done output. Its worst path between registers,
from the slot noise sums RAM through the accumulate add to energy_keep_q,
has +913.2 ps.

The Doppler path alone (``make synth SYN_TOP=tce_stats_doppler
SYNTH_HIERARCHICAL=0 SYN_CORES=2 SYN_WORK=build/syn_doppler
TCE_EXTRA_FILES="rtl/tce_stats_pkg.sv rtl/tce_stats_cordic_mag.sv"``, in the
small synthesis slot) first gave 202,921 cells and 44 macros at 7e1d48a and
failed at the slow corner by 690.2 ps, from the ctx_flush input through the
clearing of the user sums, the read of one user's sums and the block
floating-point add of a layer to acc_q, all in one cycle. The update of the
user sums now takes four cycles (read, operand selection, shift and add), and
a flush clears the sums at their registers and drops the record in flight.
The same command on the Doppler file of 5c89dcc, run on 2026-12-23, took 14.7
minutes of Yosys at 0.7 GB and gave 171,851 cells and 44 macros. It meets at
the slow corner with +267.8 ps, on the path between registers from
drain_user_q through the read of the finished pass into the magnitude CORDIC
(u_mag.y_q). The worst path from an input, rec to s1_seen_q, has +366.2 ps.

The covariance was then cut further, measured with the same proxy on
2026-12-23 (module tce_stats_cov with tce_pkg and the RAM wrappers).

.. list-table::
   :header-rows: 1

   * - Commit
     - Cells
     - Change
   * - 10caffc
     - 574,881
     - none since 94fd938
   * - 47cad21
     - 573,676
     - the 64 stored sums scaled eight a step in eight lanes, each with one
       shifter and one rounding add, where every one of the 72 entry parts
       had a shifter of its own
   * - 433d1d1
     - 502,361
     - three products for an entry off the diagonal instead of four, so 100
       residual products of 18 by 18 bits instead of 128

Two hierarchical runs of the whole unit (``make synth SYN_TOP=tce_stats
SYN_CORES=2``) were made on 2026-12-23, and the machine's memory guard
stopped both while the layout run and other synthesis runs held most of the
memory. The run at 10caffc, started at 18:23 UTC, was stopped after 20.5
minutes of Yosys at a peak of 5.4 GB, in the technology mapping of the fine
script, with 1.6 GB left on the machine. The run of the unit files of
433d1d1, with the Doppler and covariance changes above, started at 19:57 UTC
and was stopped after 31.6 minutes at a peak of 5.3 GB, while the layout run
held 12.2 GB. It was in ABC after 26 minutes and had mapped the top module,
the RAM tiles, the two queues and tce_stats_chan.

tce_ring failed by 491.6 ps on the first of these runs, because the write
queue formed the flat address of its oldest entry with a multiply and
decoded the bank in the same cycle as it drove 32 banks. With the bank and
row worked out at queue entry and the bank selects registered, the first
attempt gave -294.1 ps: the path went from the head register through one
unbuffered inverter that drove the write data pins of 64 macros (2,060 ps)
and back to the head register. Holding the write data once per antenna group
and bank quarter gave +633.5 ps. At 277cb36 the two read ports hold 30,674
(eq) and 34,165 (est) cells, the mirror 21,410 and the write queue with the
bank drive 22,958. Most of a read port is its bank select, a 32-to-1
multiplexer on each of the 312 code bits of an RE, and the est port also
decodes the mirror word. tce_ras failed by 34.9 ps on the path from
the rec_base input through the record address adder to the wr_req output.
The address is now registered.

A third hierarchical run of the whole unit (``make synth SYN_TOP=tce_stats
SYN_CORES=2``) at 9733562, whose unit files are those of b7b34ed, was
started at 01:31 UTC beside synthesis runs of tce_eq, tce_dft and
tce_fsmooth. It took 88.6 minutes of Yosys at a peak of 5.4 GB and gave
1,469,874 cells and 476 macros. It fails at the slow corner by 2,803.8 ps:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Worst setup slack (ps)
     - Worst path
   * - tce_stats itself, with the covariance, the queues and the RAM tiles
     - 526,686
     - -2,803.8
     - read pointer of the record queue (g_record_cov.u_records.rd_ptr_q)
       to itself
   * - u_chan
     - 74,298
     - +280.2
     - chan_est input to seen_q
   * - u_doppler
     - 175,311
     - +52.9
     - phase_q to s2_d1_q
   * - u_finish
     - 116,086
     - +270.7
     - chan_est input to stall_q
   * - u_quality
     - 188,297
     - +13.4
     - anchor RAM of the triple sums to weighted_q
   * - u_resid
     - 276,650
     - +421.6
     - stats_re input to s_sum_re_q
   * - u_seen
     - 2,774
     - -133.6
     - res_seg of u_resid to seen_q
   * - u_timing
     - 109,772
     - +246.7
     - meas_est input to anchor_sc_q

The pointers of tce_fifo have asynchronous reset, which the ASAP7 flops
offer only with an inverted output. Synthesis put one small inverter behind
each pointer bit, and before placement that inverter drove the address pins
of all 30 tiles of the record queue, unbuffered (4,113.2 ps), ahead of the
pointer's own increment. The write pointer fails the same way by 2,739.0
ps. The RAM of a queue now takes its addresses from copies of the pointers
without reset, which are loaded with the next pointer values, so the reset
pointers drive only their own logic. The second failing path went from
res_seg of u_resid through the decode of the 1,024 seen bits of u_seen. The
set is now registered ahead of the decode, and the read port also takes a
set that is still in flight, so every read returns the same bit as before.
These two changes and the measurement path below are not yet in a
whole-unit figure, because tce_stats has not been synthesized whole again
since 9733562.

The measurement path was restructured after that run. tce_stats_timing and
tce_stats_quality each kept the anchors of every stream and formed their own
products, and tce_stats_timing also formed sums that nothing read. One front
end, tce_stats_meas, now serves both (doc/design/stats.rst, Datapath), and a
beat of the measurement pass takes 40 products of 16 by 16 bits instead of
112. The proxy above gives:

.. list-table::
   :header-rows: 1

   * - Module
     - b7b34ed
     - 886b7c8
   * - tce_stats_meas
     - not a module of its own
     - 93,240
   * - tce_stats_timing
     - 114,369
     - 19,562
   * - tce_stats_quality
     - 206,814, with the triple sums
     - 48,319, without the triple sums
   * - Sum
     - 321,183
     - 161,121

Each of the three was synthesized alone in the small synthesis slot, flat
with the speed script, and each meets at the slow corner:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Worst path
     - Command
   * - tce_stats_meas
     - 94,187
     - 34
     - +341.2
     - meas_est input to the anchor positions (anchor_sc_q), and +464.5
       between registers, from the sum RAM through the stream word update
       back to the sum RAM
     - ``make synth SYN_TOP=tce_stats_meas SYNTH_HIERARCHICAL=0 SYN_CORES=2
       SYN_WORK=build/syn_meas TCE_EXTRA_FILES="rtl/tce_stats_pkg.sv"``
   * - tce_stats_timing
     - 24,260
     - 0
     - +399.3
     - ramp input to the user sum (user_im_q)
     - ``make synth SYN_TOP=tce_stats_timing SYNTH_HIERARCHICAL=0
       SYN_CORES=2 SYN_WORK=build/syn_timing
       TCE_EXTRA_FILES="rtl/tce_stats_pkg.sv rtl/tce_stats_cordic_vec.sv"``
   * - tce_stats_quality
     - 45,467
     - 0
     - +346.2
     - sums_q through the normalization of the B magnitude (u_mag_b.y_q),
       between registers
     - ``make synth SYN_TOP=tce_stats_quality SYNTH_HIERARCHICAL=0
       SYN_CORES=2 SYN_WORK=build/syn_quality
       TCE_EXTRA_FILES="rtl/tce_stats_pkg.sv rtl/tce_stats_cordic_mag.sv"``

The meas and timing rows were measured at 8758b14, whose files of these two
modules are those of 886b7c8. At 8758b14 tce_stats_quality failed alone by
298.3 ps, on the path from its sums input (with the 813.6 ps input budget
of a unit run) through the normalization of the magnitude CORDICs. Inside
tce_stats that input comes from a register of tce_stats_meas. The sums are
now registered at the input, and the port result takes one stage less, so
the latency is unchanged.

tce_eq is synthesized hierarchically with the speed script (``make synth
SYN_TOP=tce_eq SYN_CORES=2``), so ABC maps each submodule alone. On the unit
files of 2c5d9c2 the run took 30 minutes in Yosys at a peak of 2.2 GB and
gave 543,016 cells and 227 macros, and it failed at the slow corner by
5,168.9 ps:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Worst setup slack (ps)
     - Worst path
   * - tce_eq itself
     - 26,425
     - +543.6
     - ctx_cfg input to the seg_rd_valid output
   * - u_flush
     - 91,004
     - -94.1
     - sym_event input to the open counts (open_q)
   * - u_interp
     - 37,814
     - +765.8
     - align1_q to prod_q
   * - u_mac
     - 291,552
     - +913.5
     - y1_q to prod2_q (a 16 by 16-bit product)
   * - u_pack
     - 36,874
     - +1,074.7
     - ctx_flush input to ctx_beats_q
   * - u_res_fifo
     - 20,080
     - above +1,705.4
     -
   * - u_sched
     - 14,291
     - +726.6
     - ctx_cfg input to new_info
   * - u_wstore
     - 24,976
     - -5,168.9
     - wt_rec input through the word address to addr_in of the store's
       macros

The weight store was one tce_ram_sp of 1,352 words by 1,189 bits, tiled
from 209 fakeram7_128x64 macros, and a single unregistered address bit drove
the address pins of all of them. Before placement that net has no buffer,
and its driver took 6,690.7 ps. The store is now eleven banks of 128 words
behind a registered port, with a copy of the word address for each bank that
loads only for accesses to its own bank, so synthesis does not merge the
copies. The open counts of tce_eq_flush failed by 94.1 ps on a path from the
sym_event input through two multiplies by 12 to the open count registers.
The owned subcarriers of every user are now registered ahead of it.

Two earlier changes made the run fit. The 448 open flushed-sample counts of
tce_eq_flush (6,720 bits) were flops with read-modify-write ports for the
commit, the carried lanes and the walk. The yosys proxy put the module at
147,000 gates before ABC, and an earlier run spent 18 minutes of ABC on it.
Each symbol row is now written once into one of three 1R1W RAMs of 32 by 240
bits (18 fakeregfile_32x46 macros), and the proxy gives 96,000 gates. The
MAC array now forms each complex product on three multipliers of 16 by 17
bits instead of four of 16 by 16 bits (96 products instead of 128), which
takes the proxy of tce_eq_mac from 345,000 to 300,000 gates. The run above
has the flushed-count change but not the three-multiplier MAC.

The same run at 0dfc628, which has both fixes and the three-multiplier MAC,
took 64 minutes in Yosys at a peak of 2.0 GB on a machine with a load
average near 50, and gave 508,453 cells and 227 macros. The weight store now
meets with +1,061.4 ps and the MAC array (251,371 cells) with +821.1 ps. The
unit still fails by 130.7 ps, on the path from the sym_event input through
the received subcarrier count and the owner's samples to the open count
totals (open_q) of tce_eq_flush. That input has the 813.6 ps budget of a
unit run, and the worst path between flops meets with +616.1 ps.

At cfbe1ba the weight store word holds one exponent a layer (1,210 bits),
and the time interpolation and the MAC array align and scale each layer by
its own exponent. The same run took 30 minutes in Yosys at a peak of 2.0 GB
and gave 510,423 cells and 227 macros. It fails by 161.4 ps on the same
path from the sym_event input to open_q of tce_eq_flush (94,209 cells),
which this change does not touch. The units that it changes meet: u_interp
(38,431 cells, +800.1 ps), u_mac (248,774 cells, +847.8 ps) and u_wstore
(29,965 cells, +1,252.3 ps).

The accepted symbol, its received subcarrier count and each owner's
symbol-range test are now registered in tce_eq_flush, and the samples are
added to the totals one cycle later (doc/design/eq.rst, Records). The same
run at 5eb2828, which has that change on the RTL of fd91ff4 before the
per-layer exponent, took 41 minutes in Yosys at a peak of 2.0 GB and meets at the slow corner with
+205.2 ps, at 509,773 cells and 227 macros:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Worst setup slack (ps)
     - Worst path
   * - tce_eq itself
     - 26,762
     - +543.3
     - ctx_cfg input to the seg_rd_valid output
   * - u_flush
     - 93,685
     - +205.2
     - ctx_flush input to the open count totals (open_q)
   * - u_interp
     - 37,018
     - +865.1
     - align0_q to prod_q
   * - u_mac
     - 251,353
     - +821.1
     - w1_q to prod2_q
   * - u_pack
     - 37,198
     - +1,083.6
     - ctx_flush input to ctx_beats_q
   * - u_res_fifo
     - 20,080
     - above +1,907.6
     -
   * - u_sched
     - 14,390
     - +764.8
     - ctx_cfg input to new_info
   * - u_wstore
     - 29,287
     - +1,061.4
     - u_interp.step_q to the bank word register (bank_word_q)

The worst path between flops, from the register in front of the packers
(u_res_skid) through the carried lanes to open_q, meets with +620.1 ps.
The same run at 9733562, which has the registered accept, the per-layer
exponent and the owner search below, took 23 minutes in Yosys at a peak of
1.9 GB and meets with +274.2 ps, at 479,302 cells and 227 macros. Its
instances are tce_eq itself (26,978 cells, +543.9 ps, ctx_cfg input to the
seg_rd_valid output), u_flush (63,482 cells, +274.2 ps, ctx_flush input to
open_q), u_interp (38,431 cells, +800.1 ps, align1_q to prod_q), u_mac
(248,765 cells, +847.8 ps, w_sum1_q to prod2_q), u_pack (37,198 cells,
+1,089.0 ps), u_res_fifo (20,080 cells, above +1,923.0 ps), u_sched
(14,403 cells, +790.9 ps) and u_wstore (29,965 cells, +1,251.2 ps).

tce_eq_flush holds no multiplier, yet it is the second largest module of
the unit. By the Yosys proxy (``synth -flatten -noabc -noshare`` of the
module alone) it held 97,700 gates, about 65,000 of them in the owner
search, which compared every ordered pair of users and took a 16-way
maximum for every user of both contexts in every cycle. The search now
compares each pair once and serves the two contexts in alternate cycles,
which gives 61,800 gates by the same proxy (534af5d). By the same proxy a
registered product of 16 by 17 bits alone takes about 2,070 gates, so the
96 products of the MAC array make up about two thirds of its 302,000 gates
(534af5d). The rest holds the 16 products of the phase rotation, the sums
over the antennas, the exponent shift and the saturation.

No figures exist yet for the whole block. A flat ``make pnr`` of the layout
build (``SYNTH_ARGS="-noabc -noshare"``, commit 288a1f8) spent 57 minutes in
the coarse optimization loop of ``synth -flatten`` at 2.5 GB and was stopped
there to free the machine. A hierarchical ``make synth`` of the full default
build reached the CHECK pass of the coarse script in about 30 minutes at
under 1 GB, on a machine with a load average near 30, and was stopped there
when other jobs left less than 2 GB free. Started again at 764df59, it passed
CHECK and reached the SHARE pass after 25 minutes at 2.9 GB, and was stopped
there for lack of time. A third run, at b908483 with the same settings,
reached the SHARE pass after about 25 minutes and was stopped there after
another 30 minutes in it. The stock script runs its first, unflattened
``synth -run :fine`` without ``SYNTH_ARGS``, so ``-noshare`` does not reach
that pass in hierarchical mode. The next run should therefore be flat
(``SYNTH_HIERARCHICAL = 0``, where ``SYNTH_ARGS`` applies) with every unit
instance named in ``SYNTH_KEEP_MODULES``, which the flattening respects.
``make pnr`` of the layout build has not been run with these settings.

The flat run with the units kept was then made twice on a machine shared with
other builds. At 13882f6 it stopped at the memory check after 36 minutes
(4.7 GB peak): Yosys had inferred a 5,248-bit memory from the unrolled writes
of the covariance products in tce_stats_cov, which are pipeline registers.
They are now a packed array (0d93735). At that commit the run passed the
memory check and the coarse script, and was killed for lack of memory in
the fine optimization after 72 minutes, at 15.9 GB, while other builds ran.
That RTL still has the per-layer solver and no DFT smoothing in tce_top, so
even a finished run would not have described the present block. No cell
count or slack of the whole block exists.

The whole block has not been synthesized with the engine solver. ``make
synth SYN_CORES=2`` at e416943, flat with the units kept and the twelve
engines merged into one, waited 17 minutes for a synthesis slot. Its
canonicalize step, which merged the engines, took 4 minutes 22 seconds at a
peak of 1.7 GB. The run was then in the coarse optimization loop of the
flattened design, 12 minutes into the synthesis step at 2.9 GB, when this
page was last changed, so it has given no cell count or slack.

Layout
~~~~~~

The layout build is laid out unit by unit. One unit, tce_ras, passes
``make pnr``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Outcome
   * - tce_ras
     - ``make pnr PNR_TOP=tce_ras PNR_CORES=3 CORE_UTILIZATION=15`` on the
       design files of 10caffc with the hold margin of 4639ecd
       (``HOLD_SLACK_MARGIN`` of 8 ps), 2026-12-23, on a machine shared with
       synthesis runs. It passes: all 40,001 nets are routed, the router
       reports no DRC violation, and after extraction the worst setup and
       hold slacks are +55.7 ps and +71.5 ps at WC and +877.6 ps and +3.9 ps
       at BC. The layout holds 39,813 cells and no macro, of which 4,956 are
       hold buffers that the clock tree step inserted to reach the 8 ps
       margin at BC. The worst setup path leaves through the rec_ready
       output with its 813.6 ps budget. The run took 2 hours 41 minutes,
       61.5 minutes of it in detailed routing at a peak of 13.3 GB. The same
       run with a margin of 20 ps stopped in the clock tree step at the
       resizer's buffer limit (RSZ-0060) after 7,596 hold buffers, and the
       run at fd91ff4 with no margin failed by 3.0 ps of hold at BC after
       extraction.
   * - tce_dma, tce_job, tce_ring
     - Not started, because the one layout slot of the shared machine was
       held by tce_ras. These are the units expected to fit in memory at
       the layout build (tce_dma has 23,161 cells at the default build).
   * - tce_ingress, tce_ls, tce_stats, tce_finterp, tce_fsmooth, tce_dft,
       tce_solve, tce_eq, tce_report
     - Not started. Several of these have no synthesis figure yet or fail
       timing when synthesized alone, and a unit past about 60,000 cells
       needs about 18 GB to route, which does not fit beside the two
       synthesis slots of a 24 GB machine.

To check the layout flow and its report end to end, the smallest unit was
taken through ``make pnr PNR_TOP=tce_reset_sync CORE_UTILIZATION=2`` before
the report read the extracted parasitics, so the slacks below are those of
ideal wires. That run has not been repeated with the present report:

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Routed nets
     - 15 of 15
   * - Router DRC violations
     - 0
   * - WC worst setup and hold slack
     - +1,658.5 ps and +15.6 ps
   * - BC worst setup and hold slack
     - +1,759.7 ps and +4.2 ps
