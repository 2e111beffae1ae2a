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
   * - syn/pnr_report.tcl
     - Post-route extraction and OpenSTA report
   * - syn/syn.mk
     - The make targets ``synth`` and ``pnr``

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
corners.

.. code-block:: sh

   make synth
   make synth SYN_TOP=tce_eq     # one unit alone, default build
   make pnr PNR_CORES=2

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - SYN_TOP
     - tce_top
     - Top of ``synth``. A unit is read with tce_pkg, the primitives and its own files (rtl/<unit>.sv and rtl/<unit>_*.sv).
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
runs with ``SYNTH_ARGS = -noabc``, so the stock flow maps the logic with its
own ABC step against the liberty files. The adder map is empty
(``ADDER_MAP_FILE``) so that adders are left to ABC.

Arrays over 4,096 bits must be behind the RAM wrappers, which tile the ASAP7
fakeram7 and fakeregfile macros. The flow stops on any other memory over
``SYNTH_MEMORY_MAX_BITS`` (4,096 bits), and that includes a constant table
that Yosys turns into a ROM, so a table must be split below that size. The
macros are passed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. They have no
GDS, which ``GDS_ALLOW_EMPTY = fake.*`` allows. Macros are placed with a 2 um
halo.

On the whole layout build the Yosys SHARE pass ran for more than 30 minutes
without finishing. You can skip it with ``SYNTH_ARGS="-noabc -noshare"`` on
the make command line, which costs some area where adders in exclusive mux
branches are no longer merged.

Two corners are loaded, WC (slow, 0.63 V, 100 C) for setup and BC (fast,
0.77 V, 25 C) for hold. The flow optimizes at WC.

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

``make synth`` prints the worst setup slack at WC and the cell count:

.. code-block:: text

   synth: tce_top default worst setup slack WC <slack> ps
   synth: tce_top default cells <count> (macros <count>)

The full report, with the ten worst endpoints, the worst path in full and the
worst register-to-register paths, is in
build/syn/synth/logs/asap7/<top>_default/base/1_3_synth_report.log. Before
placement the reset net has no buffer tree, so its slew is meaningless. The
report therefore drops recovery and removal checks and the paths that start
at ``rst_n`` or at the reset synchronizer. The layout times all of them.

``make pnr`` prints the routed nets, the router's DRC count, and the worst
setup and hold slack at each corner, from the routed database with extracted
parasitics and propagated clocks:

.. code-block:: text

   pnr: routed nets <routed> of <signal nets>
   pnr: DRC violations <count>
   pnr: WC worst setup slack <slack> ps, worst hold slack <slack> ps
   pnr: BC worst setup slack <slack> ps, worst hold slack <slack> ps

Its log is build/syn/pnr/logs/asap7/tce_top_layout/base/5_4_pnr_report.log,
next to the logs of every flow step.

Results
-------

Each unit was synthesized alone with ``make synth SYN_TOP=<unit>`` on an early
version of the RTL (commit 0f4a518 and the unit files that followed it). The
port budgets of the table above apply at the unit's own ports, so an
input-to-output path has about 985 ps. Slack is the worst setup slack at WC
before placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Worst path
   * - tce_job
     - 60,444
     - 8
     - +1,168.7
     - unit_busy input to u_regs.jobs_done_q
   * - tce_dma
     - 69,232
     - 4
     - +729.0
     - quiesce input to rd_req_ready output
   * - tce_ingress
     - 31,023
     - 0
     - +530.3
     - ctx_cfg input to idle_inc (commit abc0ca5)
   * - tce_finterp
     - 60,017
     - 12
     - +689.2
     - ctx_flush input to ls_est_ready output
   * - tce_ras
     - 30,655
     - 0
     - -34.9
     - ctrl input through an address adder to wr_req output
   * - tce_ring
     - 74,784
     - 256
     - -491.6
     - wbuf_head_q through the write-data broadcast to the ring macros
   * - tce_solve
     - 110,877
     - 0
     - -2,368.1
     - slot_issued_q through the h_mean select and the serial hmax search to u_pivot.tag_q

The tce_solve row is of the per-layer solver that the lane solver has
replaced, and the lane solver has not been run through synthesis.

The tce_dma run was made before the clock period reached ABC, so ABC mapped
it without a delay target. tce_eq did not pass the memory check at that
version. It has been changed since and has not been run again here. The
tce_ls run ran out of memory on a shared machine, and the tce_stats run was
stopped in the SHARE pass, so neither gave a result. The failing paths of
tce_ras, tce_ring and tce_solve are open in the RTL.

No figures exist yet for the whole block. ``make synth`` of the full default
build and ``make pnr`` of the layout build were both started with
``SYNTH_ARGS="-noabc -noshare"`` on commit abc0ca5. The full default run was
stopped in the coarse optimization for lack of memory, and the layout run had
not left Yosys when this page was written. One unit alone (tce_ls) reached 6.5 GB, so give a
full default run well over that.

To check the layout flow and its
report end to end, the smallest unit was taken through
``make pnr PNR_TOP=tce_reset_sync CORE_UTILIZATION=2``:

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
