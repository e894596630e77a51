Layout
======

The design is laid out unit by unit with the stock OpenROAD flow (OpenROAD-flow-scripts in
``$FLOW_HOME``) on IHP SG13G2. Every unit below ``pgh_top`` runs on its own, from the one
flow configuration ``syn/pnr/config.mk`` and the one constraint file ``syn/pnr/pgh.sdc``,
at 64 MHz (15.625 ns) and at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners.
The whole top is not laid out, because the engines and the rest of the top come to about
1.5 million cells (``make synth``), far more than one run can place and route. You need the flow in
``$FLOW_HOME`` (``/opt/orfs/flow`` by default) and the PDK under ``$PDK_ROOT``.

.. list-table:: Layout targets
   :header-rows: 1

   * - Target
     - Does
   * - ``make pnr-<unit>``
     - Runs the flow for one unit to the final layout, writes its sign-off figures and
       checks them
   * - ``make pnr``
     - Runs every unit in turn, then checks all of them and writes
       ``build/pnr/report.txt``
   * - ``make pnr-flow-<unit>``
     - Runs the flow and writes the figures without checking them

Each run works in ``build/pnr/<unit>``, with the flow's own ``logs``, ``reports`` and
``results`` folders below it. Set ``PNR_CORES`` to the number of cores a run may use (3 by
default). The flow reads the SRAM macros where the PDK keeps them, so nothing of the PDK
is copied.

Flow settings
-------------

Synthesis reads the sources of ``rtl/pgh_top.f`` through the slang front end with
``PGH_SRAM_MACROS`` defined, so that every array of more than 4,096 bits becomes SRAM
macros (see the chapter on memories). The flow maps with ABC after Yosys's own
``synth -noabc``. The Liberty views of every macro are read at the slow, typical and fast
corners, and their LEF and GDS views join the cells'. Timing repair keeps 0.1 ns of setup
and 0.2 ns of hold margin.

The power grid (``syn/pnr/pdn.tcl``) is the platform's grid of Metal1 rails, TopMetal1 and
TopMetal2 stripes and a TopMetal ring, with one addition for the macros. A macro brings
``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as Metal4 columns. Metal5 stripes at a 15.12 um
pitch run across every macro, connect to each column below them and to the TopMetal1
stripes above them. ``VDD!`` and ``VDDARRAY!`` are both joined to ``VDD``.

.. list-table:: Units and sizes
   :header-rows: 1

   * - Unit
     - Size run
     - Reason
   * - ``pgh_ldpc``
     - ``Lanes`` = 16 of 128
     - One engine at full width is about 240,000 cells (``make synth``). At 16 lanes the
       flow's synthesis still gives 143,638 cells, because most of the engine does not
       scale with the lanes
   * - ``pgh_scrub``
     - 103 memories, as in ``pgh_top``
     - The unit's own default is one memory
   * - Every other unit
     - As in ``pgh_top``
     -

Constraints
-----------

``syn/pnr/pgh.sdc`` gives one clock, ``clk`` on ``clk_i``, with 0.1 ns of uncertainty.
Every other input and every output has its own minimum and maximum delay. The maximum
takes a third of the period (5.208 ns) outside the unit, which leaves the unit a third at
each boundary. The minimum input delay is 0.3 ns, the clock-to-output time of a
neighbouring flop, and the minimum output delay is 0 ns. Inputs are driven by
``sg13g2_buf_2`` and every output carries 10 fF.

The reset input ``rst_ni`` is timed like any other input, so its release meets the
recovery and removal checks of every flop. Until the resize stage has buffered it, the
reset net drives every flop directly and its delay means nothing. A stage hook
(``syn/pnr/stage.tcl``) therefore turns the recovery and removal checks off for the stages
up to and including resizing, and on from detailed placement onward, so that clock tree
synthesis and global routing repair the reset paths with the data paths.

``pgh_rst_sync`` is the one exception. Its reset input comes from outside the block and
is asserted at any time, and its two flops release it in step with the clock. Its paths
from ``rst_ni`` are therefore false paths.

Sign-off figures
----------------

After the final stage, ``syn/pnr/report.tcl`` loads the routed layout with its extracted
parasitics and writes ``build/pnr/<unit>/pnr_report.txt``, one figure a line, and the
worst paths of each corner to ``pnr_report.txt.paths``. ``syn/pnr/check.py`` reads the
figures of each run and fails the run on any of the following:

* a missing report, a missing figure or a line it cannot parse
* a report of a stage before the final one, or without extracted parasitics
* a net with pins and no wire
* a violation left by the detailed router
* a port or endpoint without a constraint
* a negative worst or total setup or hold slack at either corner

The run time is the sum of the elapsed times in the flow's logs.

Results
-------

The table gives the figures of each unit that has been run, at 64 MHz. Slack is in ns,
and the recovery and removal columns are the worst reset checks (none where the unit has
no timed asynchronous reset). The run time is the wall time of the flow on three cores
of a shared machine.

.. list-table:: Layout results (``make pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Core (mm2)
     - Utilization
     - Setup slow / fast
     - Hold slow / fast
     - Recovery slow / removal fast
     - DRC
     - Routed
     - Minutes
   * - ``pgh_rst_sync``
     - 9
     - 0.014
     - 1.3 %
     - 9.651 / 10.036
     - 0.554 / 0.176
     - none / none
     - 0
     - yes
     - 16
   * - ``pgh_apb_split``
     - 223
     - 0.014
     - 17.0 %
     - 3.354 / 4.416
     - 0.579 / 0.356
     - none / none
     - 0
     - yes
     - 23
   * - ``pgh_bch_arb``
     - 881
     - 0.022
     - 57.5 %
     - 4.314 / 4.791
     - 0.423 / 0.213
     - 8.999 / 0.272
     - 0
     - yes
     - 38

Every total negative slack above is 0, and no unit has a macro. The ``pgh_rst_sync`` row was
measured before its two stages were triplicated and has not been run since. ``pgh_apb_split`` has no
flops, so its paths run from port to port. The first run of ``pgh_bch_arb``, with the
platform's core margin of 17.5 um, ended with six Metal3 spacing violations between its
pins and the power ring and led to the 20 um margin.

The remaining units have not been laid out to the end. ``pgh_safe`` has been run twice.
The first run, with the 17.5 um core margin on a heavily loaded machine, was stopped in
the second iteration of detailed routing after three hours and eighteen minutes, with
16,459 violations open. The second run, with the 20 um margin on three otherwise idle
cores, reached detailed routing in 27 minutes with 22,755 cells on a 0.695 mm2 core
(49.9 % utilization). Global routing left no overflow, with Metal2 and Metal3 at 30 % of
their tracks and Metal4 and Metal5 below 3 %, and its worst slack over both corners was
0.174 ns setup and 0.207 ns hold. Detailed routing then left 20,979 violations after its
first pass and 11,530 and 11,121 after the next two iterations of about 20 minutes each,
nearly all Metal2 spacing (5,659) and Metal2 shorts (5,042). The run was stopped after
1 hour 46 minutes, because at that rate it could not finish within three hours. The
violations sit on Metal2 while global routing saw room on every layer, which points at
pin access in dense groups of cells rather than at congestion, but the cause has not
been found.

``pgh_ldpc`` at 16 lanes synthesized in the flow to 143,638 cells and 40 macros on a core
of 11.7 mm2, which is far beyond one run of three hours. Yosys with every module kept
(the script of ``make synth-cells`` with ``Lanes`` set to 16) counts 68,583 cells, of
which 19,540 cells and 6,144 flops are the two hard-decision buffers, because the arrays
narrowed with the lanes fall below the 4,096-bit macro threshold and are built of flops.
``pgh_scrub`` with its 103 memories synthesizes to 93,428 cells. No further unit has been
run.
