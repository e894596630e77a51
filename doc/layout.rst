Layout
======

The design is laid out unit by unit with the stock OpenROAD flow (OpenROAD-flow-scripts in
``$FLOW_HOME``) on IHP SG13G2. Every unit below ``pgh_top`` runs on its own, from the one
flow configuration ``syn/pnr/config.mk`` and the one constraint file ``syn/pnr/pgh.sdc``,
at 64 MHz (15.625 ns) and at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners.
The whole top is not laid out, because the engines and the rest of the top come to about
1.6 million cells (``make synth``), far more than one run can place and route. You need the flow in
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
   * - ``make pnr-synth-<unit>``
     - Runs the flow's synthesis alone and prints the unit's cell count
   * - ``make pnr-signoff-<unit>``
     - Times a finished layout again against ``PNR_SIGNOFF_SDC`` and checks the figures, in
       ``build/pnr/<unit>/signoff``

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

The core of a unit is sized for 40 % utilization, with 20 um between the core and the die
edge, so that the power ring stays clear of the pins. ``pgh_rst_sync`` and
``pgh_apb_split`` get a fixed core of 120 by 120 um, because the power ring needs 100 um
or more. The pin placer keeps two routing tracks between pins, on Metal2 (0.42 um tracks)
at the top and bottom edges and on Metal3 (0.48 um) at the sides. ``pgh_llr`` gets a core
sized for 30 %, because at 40 % global routing ended with 39 overflows, nearly all in a
channel between its macros that the wires of ``config_i`` cross.

The power grid (``syn/pnr/pdn.tcl``) is the platform's grid of Metal1 rails, TopMetal1 and
TopMetal2 stripes and a TopMetal ring, with one addition for the macros. A macro brings
``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as Metal4 columns. Metal5 stripes at a 15.12 um
pitch run across every macro, connect to each column below them and to the TopMetal1
stripes above them. ``VDD!`` and ``VDDARRAY!`` are both joined to ``VDD``.

Global routing (``syn/pnr/fastroute.tcl``) holds back half of the Metal2 tracks and 5 % of
the other layers, where the platform holds back 5 % of every layer. Every pin of a
standard cell is on Metal1 and is reached by a Via1 that lands on Metal2, and the global
router does not count those landings. With the platform's setting it put a third of all
wiring on Metal2 and almost none on Metal4 and Metal5, and the detailed router could not
clear the Metal2 spacing and short violations that followed (see the results).

.. list-table:: Units and sizes
   :header-rows: 1

   * - Unit
     - Laid out as (``syn/pnr/config.mk``)
     - Cells by the flow (``make pnr-synth-<unit>``)
   * - ``pgh_cpl``
     - Whole, ``Partitions`` = 2 of 8
     - 37,343 (55,858 at 8 partitions)
   * - ``pgh_regs``
     - Whole, ``Partitions`` = 2 of 8
     - 38,806 (121,659 at 8 partitions by ``make synth``)
   * - ``pgh_ladder``
     - Whole, ``Partitions`` = 2 of 8, ``Channels`` = 2 of 8, ``Contexts`` = 32 of 128
     - 37,703 (162,586 at the full size)
   * - ``pgh_match``
     - Whole, ``Partitions`` = 2 of 8, ``Channels`` = 2 of 8, ``Engines`` = 2 of 4
     - 26,072 (57,283 at 8 partitions, 2 channels and 2 engines, 168,393 at the full size)
   * - ``pgh_scrub``
     - Whole, ``Partitions`` = 2 of 8, ``NumRams`` = 8 with ``Scrubbed`` = ``8'h07``, the
       first 8 of the 103 memories of ``pgh_top`` and the top's mask for them
     - 21,434 (56,195 at 8 partitions)
   * - ``pgh_safe``
     - Whole, as in ``pgh_top``
     - 19,920
   * - ``pgh_llr``
     - Whole, ``Buffers`` = 4 of 16, ``Lanes`` = 8 of 128
     - 19,408 (45,278 at 16 buffers and 8 lanes, 243,745 at the full size)
   * - ``pgh_ldpc``
     - ``pgh_ldpc_input``, ``_issue``, ``_app``, ``_check``, ``_queue``, ``_update``,
       ``_hard`` and ``_control``, at ``Lanes`` = 8 of 128 where the block has lanes
     - 51,420 and 29 macros at 8 lanes (238,762 at 128 lanes by ``make synth``)
   * - ``pgh_chan``
     - One ``pgh_chan_port`` of its eight
     - 51,259
   * - ``pgh_bch``
     - ``pgh_bch_syndrome``, ``pgh_bch_solver``, ``pgh_bch_chien`` and ``pgh_bch_output``
     - 45,635
   * - Every other unit
     - Whole, as in ``pgh_top``
     - under 1,000

The cell counts are those of the flow's synthesis with the TMR copies and voters, which
stay separate modules (see below) and make up much of the smaller units. A run must stay
at or below 40,000 cells by this count, so that it ends within about three hours. A unit
that holds an array per partition or per buffer is laid out whole with fewer of them.
``pgh_cpl`` then has two retirement blocks instead of eight, ``pgh_scrub`` two patrols
with their counters, ``pgh_llr`` four buffers of two planes instead of 16, and
``pgh_match`` the deficits, bookings and entries of two partitions.

Three units stay above 40,000 cells at their smallest build and are laid out block by
block. Each block is a module of ``rtl/pgh_top.f`` and runs as its own top, from the same
configuration and with the same constraints, so you run it like any other unit
(``make pnr-pgh_bch_chien``). ``make pnr-synth-<unit>`` still gives the count of the whole
unit. A path between two blocks is timed like a path between two units, with the port
budget of the constraints below at each end. Where a unit holds several copies of one
block, one copy is laid out.

.. list-table:: Blocks by the flow's synthesis (``make pnr-synth-<unit>``)
   :header-rows: 1

   * - Block
     - Cells
     - Macros
   * - ``pgh_ldpc_queue``
     - 2,435
     - 6
   * - ``pgh_ldpc_control``
     - 2,853
     - 0
   * - ``pgh_ldpc_hard``
     - 3,357
     - 4
   * - ``pgh_ldpc_input``
     - 3,986
     - 4
   * - ``pgh_bch_syndrome``
     - 4,691
     - 0
   * - ``pgh_chan_port``
     - 6,612
     - 3
   * - ``pgh_ldpc_app``
     - 6,695
     - 10
   * - ``pgh_ldpc_update``
     - 8,775
     - 0
   * - ``pgh_ldpc_issue``
     - 9,380
     - 3
   * - ``pgh_ldpc_check``
     - 9,833
     - 2
   * - ``pgh_bch_output``
     - 10,752
     - 0
   * - ``pgh_bch_solver``
     - 12,115
     - 0
   * - ``pgh_bch_chien``
     - 13,216
     - 0

The logic of a split unit outside its blocks is in no run. The table gives its size by
Yosys with every module kept (the script of ``make synth-cells``, run by hand on each unit
with the parameters of the first column).

.. list-table:: Logic of the split units outside their blocks
   :header-rows: 1

   * - Unit
     - Cells
     - In the blocks
     - In no run
   * - ``pgh_ldpc`` at 8 lanes
     - 38,101
     - 38,037
     - 64, the sharing of the input read ports and the raw-copy select
   * - ``pgh_chan``
     - 38,623
     - 37,597 (8 ports of 4,700)
     - 1,026, the bind and completion pickers and their registers
   * - ``pgh_bch``
     - 42,259
     - 38,938
     - 3,321, the sector buffer and the decode control

``pgh_ldpc`` cannot go below 8 lanes, because the check-node summary is split into 8 parts
of whole lanes.

The reduced units keep the package widths of context, partition, channel and buffer
numbers, so their ports carry the same fields and only the arrays behind them shrink. A
request for a partition or buffer that the reduced unit does not have is illegal, and an
assertion of the unit catches it. Each unit stops elaboration with an error at a size it
cannot take. The last ``Partitions`` contexts of a reduced ladder are its patrol contexts
and the others are host contexts. A read queue is indexed by the channel above the
partition bits, so ``Partitions`` must be a power of two, and it must be at least 2,
because the ladder's request selects and the register file's prefetch addresses need a
partition bit. The register file maps the register pages of its own partitions only and
refuses an access to the others. ``pgh_top`` sets none of these parameters, so the product
build has the package's 8 partitions, 8 channels, 4 engines, 16 buffers and 128 contexts. A reduced ladder selects among 32 contexts where
the full one selects among 128, so its layout does not time the widest context selects.
``make sta-pgh_ladder`` times them at the full size.

A memory whose width follows the lanes would fall below the 4,096-bit macro threshold in a
narrowed unit and be built of flip-flops. ``pgh_ldpc`` and ``pgh_llr`` therefore pass
``WidthScale`` = 128 / ``Lanes`` to each such RAM, and the array chooses macros as it
would at that many times its width. At ``Lanes`` = 128 the factor is 1, so the product
build does not change. Without it, the engine at 16 lanes counted 68,583 cells by Yosys
with every module kept (the script of ``make synth-cells`` with ``Lanes`` set to 16 by
hand), of which 19,540 were the hard-decision buffers. At 8 lanes the same script gave
92,641 cells, 38,267 of them in the input buffer, and 38,101 with the factor.

Engine size
~~~~~~~~~~~

Most of the engine does not grow with its lanes. With every module kept, ``pgh_ldpc`` has
38,101 cells at 8 lanes and 51,191 at 16 (the script of ``make synth-cells`` with
``Lanes`` set by hand). Each further 8 lanes therefore add about 13,090 cells, and 25,011
cells are the same at every lane count, about two thirds of the 8-lane engine and of its
51,420 cells by the flow. They fall into these parts:

.. list-table:: Cells of ``pgh_ldpc`` that do not follow the lanes
   :header-rows: 1

   * - Part
     - Cells
   * - Triplicated registers, 5,139 copy flops and 10,343 cells of voters and mismatch
       logic in ``pgh_tmr_reg``
     - 15,482
   * - Per-column counts of corrected bits in ``pgh_ldpc_update``, 130 columns wide
     - 3,162
   * - Column scoreboard and table fetch of ``pgh_ldpc_issue``
     - 1,787
   * - Clear and scrub sweeps of the 14 memories (``pgh_ram_sweep``)
     - 1,568
   * - Fixed part of the SECDED decoders
     - 968
   * - Queues, memory wrappers and the glue of the blocks
     - 2,044

The triplicated registers hold the table word control through the pipeline stages, the
visited and pending scoreboards of the 148 columns, and the counters of the control. Their
widths follow the code table and the pipeline depth, never the lanes. The counters of
corrected bits are one per information column, and only their width of
log2(``Lanes`` + 1) bits grows with the lanes.

Because this part is the same at every lane count, the 8-lane blocks lay it out at its
full size. The lane datapaths are copies of one another, so an 8-lane block places and
times the logic of one lane as in the full engine. Three things of the full engine are not
laid out. They are the fan-out of the shared control to 128 lanes, the circulant shifters
with 7 rotation steps instead of 3, and the area and wire lengths of the whole engine.
They are timed at the full size only before placement and at the slow corner, where
``make synth`` gives the whole engine 0.914 ns of worst slack.

Constraints
-----------

``syn/pnr/pgh.sdc`` gives one clock, ``clk`` on ``clk_i``, with 0.1 ns of uncertainty.
The minimum input delay is 0.3 ns, the clock-to-output time of a neighbouring flop, and
the minimum output delay is 0 ns. Inputs are driven by ``sg13g2_buf_2`` and every output
carries 10 fF.

Every input except ``clk_i`` and every output has its own maximum delay, read from
``syn/pnr/budgets.tsv``. The table has one row per port of a unit or block, with the
module, the port, its direction and the maximum delay in ns. ``make budgets`` generates it
with ``syn/budgets.tcl`` from the netlists of ``make synth``, and it is never edited by
hand. Its first lines name the timing runs it was taken from.

The budgets come from the timing of the whole design before placement, with ideal clocks
and the buffers that ``make synth`` inserts. The first pass times ``pgh_top`` with every
unit kept as a module and the four engines linked to the timing model of ``pgh_ldpc``. At
each port bit of each unit it takes the latest arrival *a* of the paths that cross the pin
and their worst slack *s*, and it places the boundary at

.. math::

   b = \frac{a \, T}{T - s}

where *T* is the period of 15.625 ns. This divides the slack of the pin between the two
sides in proportion to their delays. The loading unit gets *b* as its maximum input delay
and the driving unit gets *T* - *b* as its maximum output delay, so the two add up to
exactly one period. The second pass times ``pgh_ldpc`` alone, with its own ports at the
budgets of the first pass, and gives the rows of the engine's blocks in the same way.

A bus takes the budget of its worst bit, and a module with several instances takes its
worst instance, so that a run at reduced size is covered by the same rows. The buffers
between two units count on both sides, because an input is timed at the first cells inside
its unit and an output at the cell that drives it. At every net the output budget of the
driver and the input budget of each load therefore add up to at least one period, and a
path that crosses a boundary meets the clock when both units meet their budgets.

The bits of one bus can differ widely. The event bus of a unit with memories
(``ram_event_o``) carries both a flag straight from a flop and the SECDED result of a
macro's read data, and the bus row leaves the slow bits less time than their own paths
take. Where that happens the table also gives every bit of the bus its own row
(``ram_event_o[17]``), taken the same way from the worst instance. A run whose bus has the
full width uses the rows per bit, and a run at reduced size uses the bus row.

A port without a row has no timed path in the top, for example a tied or unused bit or a
path that ends only in a false path, and keeps half the period (7.8125 ns). The top's own
ports keep the delays of ``syn/pgh.sdc``. The minimum delays are the same for every port.
``syn/pnr/pgh.sdc`` stops with an error if the table is missing, if a row cannot be
parsed or if a row names a port that the unit does not have.

Note that a budget follows the delays of the synthesized netlist. A port that goes
straight to a flop gets little more than the flop's setup time inside its unit, and the
wires and buffers that layout adds at that port must fit in the share of the slack that
the port was given. A path from an input to an output of the same unit takes both rows,
which come from different neighbours, and the two can leave it less than its own delay.

Every unit and block of ``PNR_UNITS`` has rows. The blocks of ``pgh_bch`` and ``pgh_chan``
take theirs from the first pass, because the synthesis of the top keeps them as modules
inside their units (``SYNTH_UNITS_pgh_top``), and ``syn/budgets.tcl`` times the ports of
every module of that list. The blocks of ``pgh_ldpc`` take theirs from the second pass.

You can time a finished layout again against the current constraints without running the
flow. ``make pnr-signoff-<unit>`` loads the final layout of the unit with
``syn/pnr/pgh.sdc``, or the file given by ``PNR_SIGNOFF_SDC``, instead of the constraints
it was routed with. It writes the figures to ``build/pnr/<unit>/signoff/pnr_report.txt``
and checks them as ``make pnr`` does.

The runs of this version of the design were routed with half the period (7.8125 ns)
outside every port, before the table existed, and were then timed against the table with
``make pnr-signoff-<unit>``. The results give both figures.

The delays of every input, the reset ``rst_ni`` included, and of every output are counted
from the clock pin of one of the unit's flops (``-reference_pin``) instead of the ideal
clock edge. The flop that launches an input or captures an output sits in the neighbouring
unit, and the flop that releases the reset sits in ``pgh_rst_sync``. Both are on the same
balanced clock tree as the unit's own flops, so their clocks arrive as late as the unit's.
Before clock tree synthesis the reference pin adds nothing. After it, every port moves by
the propagated clock latency of the reference flop, and the skew between that flop and the
others is left to the clock uncertainty. Counted from the ideal edge, the reset released up
to 0.9 ns too early at the end of a deep clock tree and failed removal, a path from a macro
at the end of the tree to an output lost its whole clock latency, and an input path gained
the clock latency of its capturing flop. A unit without flops keeps the ideal edge.

``rst_ni`` has the same delays as the other inputs, so its release meets the recovery and
removal checks of every flop. Until the resize stage has buffered it, the reset net drives
every flop directly and its delay means nothing. A stage hook (``syn/pnr/stage.tcl``)
therefore turns the recovery and removal checks off for the stages up to and including
resizing, and on from detailed placement onward, so that clock tree synthesis and global
routing repair the reset paths with the data paths.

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
* a missing or failed TMR check (below)

The run time is the sum of the elapsed times in the logs of the flow's stages, so that a
run resumed after a stop counts every stage once. ``make pnr`` prints one line a unit with
its parameters, cells, macros, core area, utilization, setup and hold slack at each corner,
reset recovery and removal slack, DRC count, unrouted nets, TMR bits and minutes, and
writes the table to ``build/pnr/report.txt``.

TMR copies
----------

Every triplicated register (``pgh_tmr_reg``) must reach the layout as three sets of
flip-flops. Each copy is a module of its own with ``keep_hierarchy``, so the flow's flat
synthesis keeps it apart, and OpenROAD names its flip-flops ``<register>/u_copy_a/...``
when it reads the netlist. After each run, ``syn/synth_tmr.py`` takes the registers and
their widths from the elaborated design (``1_1_yosys_canonicalize.rtlil``). It then counts
the flip-flops of each copy in the synthesized netlist (``1_2_yosys.v``) and in the final
one (``6_final.v``), and writes ``build/pnr/<unit>/tmr.txt``. A copy with more or fewer
flip-flops than its register has bits, or a copy of an unknown register, fails the run.
``make synth`` runs the same count on its netlists, against the registers that
``syn/synth.tcl`` writes before synthesis (``build/synth/<top>.tmr.rtlil``).

Results
-------

The table gives the figures of each unit that has been run, at 64 MHz. Slack is in ns,
and the recovery and removal columns are the worst reset checks (none where the unit has
no timed asynchronous reset). The run time is the time of the flow's stages on the given
number of cores of a shared machine. The last column gives the version of
``syn/pnr/pgh.sdc`` that the unit was run with, and version 5 is the current one. A row of
an earlier version holds no figure of the current constraints. ``make pnr-signoff-<unit>``
times a finished layout again against the current file.

.. list-table:: Constraint versions
   :header-rows: 1

   * - Version
     - Maximum port delay
     - Reset delays counted from
     - Data input delays counted from
     - Output delays counted from
   * - 1
     - A third of the period
     - The ideal clock edge
     - The ideal clock edge
     - The ideal clock edge
   * - 2
     - A third of the period
     - The clock pin of one of the unit's flops
     - The ideal clock edge
     - The ideal clock edge
   * - 3
     - A third of the period
     - The clock pin of one of the unit's flops
     - The ideal clock edge
     - The clock pin of one of the unit's flops
   * - 4
     - Half the period
     - The clock pin of one of the unit's flops
     - The clock pin of one of the unit's flops
     - The clock pin of one of the unit's flops
   * - 5
     - From ``syn/pnr/budgets.tsv``, half the period for a port without a row
     - The clock pin of one of the unit's flops
     - The clock pin of one of the unit's flops
     - The clock pin of one of the unit's flops

.. list-table:: Layout results (``make pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Core (mm2)
     - Utilization
     - Setup slow / fast
     - Hold slow / fast
     - Recovery slow / removal fast
     - DRC
     - Routed
     - TMR bits (copy flops)
     - Cores
     - Minutes
     - Constraints
   * - ``pgh_rst_sync``
     - 33
     - 0
     - 0.014
     - 4.3 %
     - 7.818 / 9.267
     - 0.607 / 0.188
     - none / none
     - 0
     - yes
     - 2 (6)
     - 1
     - 1
     - 3
   * - ``pgh_apb_split``
     - 223
     - 0
     - 0.014
     - 17.0 %
     - 3.343 / 4.411
     - 0.579 / 0.356
     - none / none
     - 0
     - yes
     - 0 (0)
     - 1
     - 1
     - 3
   * - ``pgh_bch_arb``
     - 910
     - 0
     - 0.022
     - 64.7 %
     - -0.801 / -0.383
     - 0.547 / 0.221
     - 6.544 / 0.335
     - 0
     - yes
     - 8 (24)
     - 2
     - 7
     - 4
   * - ``pgh_ldpc_control``
     - 2,778
     - 0
     - 0.115
     - 42.8 %
     - 3.296 / 4.392
     - 0.347 / 0.177
     - 4.455 / 0.336
     - 0
     - yes
     - 170 (510)
     - 2
     - 8
     - 3
   * - ``pgh_ldpc_hard``
     - 3,391
     - 4
     - 0.576
     - 41.5 %
     - 1.246 / 6.880
     - 0.354 / 0.171
     - 3.813 / 0.346
     - 0
     - yes
     - 173 (519)
     - 2
     - 21
     - 2
   * - ``pgh_ldpc_queue``
     - 3,636
     - 6
     - 0.868
     - 42.1 %
     - 0.125 / 6.369
     - 0.016 / 0.038
     - 6.784 / 0.447
     - 0
     - yes
     - 56 (168)
     - 2
     - 14
     - 2
   * - ``pgh_ldpc_input``
     - 4,905
     - 4
     - 0.854
     - 41.8 %
     - 0.464 / 4.747
     - 0.448 / 0.164
     - 4.207 / 0.329
     - 0
     - yes
     - 175 (525)
     - 2
     - 14
     - 3
   * - ``pgh_bch_syndrome``
     - 5,176
     - 0
     - 0.192
     - 45.8 %
     - 2.731 / 4.481
     - 0.515 / 0.155
     - 2.731 / 0.412
     - 0
     - yes
     - 120 (360)
     - 2
     - 11
     - 3
   * - ``pgh_chan_port``
     - 7,876
     - 3
     - 0.799
     - 43.2 %
     - 0.454 / 4.340
     - 0.551 / 0.167
     - 0.994 / 0.360
     - 0
     - yes
     - 249 (747)
     - 2
     - 26
     - 3
   * - ``pgh_ldpc_issue``
     - 9,086
     - 3
     - 0.727
     - 40.7 %
     - 1.077 / 4.131
     - 0.543 / 0.152
     - 1.267 / 0.422
     - 0
     - yes
     - 529 (1587)
     - 2
     - 78
     - 3
   * - ``pgh_ldpc_app``
     - 10,415
     - 10
     - 1.744
     - 43.0 %
     - 0.456 / 6.603
     - 0.337 / 0.074
     - 1.282 / 0.426
     - 0
     - yes
     - 336 (1008)
     - 2
     - 39
     - 3
   * - ``pgh_ldpc_check``
     - 11,499
     - 2
     - 0.955
     - 43.1 %
     - 0.950 / 3.707
     - 0.249 / 0.057
     - 4.675 / 0.579
     - 0
     - yes
     - 80 (240)
     - 2
     - 45
     - 3
   * - ``pgh_bch_output``
     - 11,743
     - 0
     - 0.424
     - 45.4 %
     - 1.100 / 4.409
     - 0.560 / 0.176
     - 1.100 / 0.422
     - 0
     - yes
     - 514 (1542)
     - 2
     - 105
     - 3
   * - ``pgh_ldpc_update``
     - 11,990
     - 0
     - 0.412
     - 51.3 %
     - 4.196 / 7.908
     - 0.536 / 0.150
     - 4.196 / 0.441
     - 0
     - yes
     - 198 (594)
     - 2
     - 40
     - 3
   * - ``pgh_bch_solver``
     - 12,749
     - 0
     - 0.364
     - 42.1 %
     - 3.189 / 7.534
     - 0.537 / 0.167
     - 3.189 / 0.403
     - 0
     - yes
     - 10 (30)
     - 2
     - 105
     - 3
   * - ``pgh_bch_chien``
     - 13,152
     - 0
     - 0.492
     - 41.9 %
     - 0.999 / 6.685
     - 0.552 / 0.175
     - 0.999 / 0.377
     - 0
     - yes
     - 378 (1134)
     - 2
     - 36
     - 3
   * - ``pgh_scrub``
     - 22,377
     - 0
     - 0.786
     - 43.6 %
     - -3.867 / -1.538
     - 0.317 / 0.160
     - 0.143 / 0.315
     - 0
     - yes
     - 691 (2073)
     - 2
     - 77
     - 4
   * - ``pgh_llr``
     - 22,647
     - 8
     - 2.233
     - 32.3 %
     - -7.958 / -3.267
     - 0.356 / 0.083
     - -0.373 / 0.314
     - 0
     - yes
     - 769 (2307)
     - 2
     - 114
     - 4
   * - ``pgh_match``
     - 24,085
     - 0
     - 0.919
     - 40.1 %
     - 0.520 / 4.711
     - 0.544 / 0.181
     - 0.520 / 0.371
     - 0
     - yes
     - 954 (2862)
     - 2
     - 93
     - 4
   * - ``pgh_safe``
     - 24,454
     - 0
     - 0.739
     - 49.4 %
     - 0.473 / 4.822
     - 0.569 / 0.163
     - 0.473 / 0.398
     - 0
     - yes
     - 43 (129)
     - 2
     - 83
     - 4
   * - ``pgh_cpl``
     - 37,080
     - 5
     - 2.410
     - 41.7 %
     - -5.717 / -2.365
     - 0.185 / 0.063
     - 0.412 / 0.371
     - 0
     - yes
     - 1925 (5775)
     - 2
     - 157
     - 4
   * - ``pgh_regs``
     - 38,181
     - 0
     - 1.597
     - 42.8 %
     - 0.280 / 3.241
     - 0.426 / 0.146
     - 0.485 / 0.347
     - 0
     - yes
     - 2091 (6273)
     - 2
     - 148
     - 3

The minutes are those that ``syn/pnr/check.py`` adds up from the stage logs. Every total
negative slack is 0 where the worst slack of its corner is positive. Each TMR check found
three copy flops for every protected bit in the synthesized and in the final netlist.

The rows of version 4 were run up to three at a time on two cores each, in their own
copies of the tree, while a synthesis run and unit tests shared the machine. ``pgh_match``
at 2 partitions, 2 channels and 2 engines and ``pgh_safe`` pass sign-off. The worst setup
slack of both at the slow corner is the recovery check of the reset (0.520 and 0.473 ns).
Their worst data paths run from the booking register of ``pgh_match`` to ``rank_o`` with
0.531 ns, and from ``ram_event_i`` of ``pgh_safe`` into its state register with 0.639 ns.

``pgh_scrub`` routes clean and misses setup at both corners, by -3.867 ns (total -685.695
ns) at the slow corner and -1.538 ns (total -92.691 ns) at the fast one. Its worst paths run
from ``patrol_config_i`` through the patrol address logic to the patrol counters
(``counts_q``) and, with no flop between the ports, to ``patrol_address_o``.

``pgh_llr`` at 4 buffers was first run with its core sized for 40 %, and global routing
stopped with GRT-0116 after 9 minutes. It left 39 overflows (2 on Metal2, 11 on Metal3, 7 on
Metal4 and 19 on Metal5) in 29 cells of the routing grid, nearly all in one channel between
macros that the wires of ``config_i`` cross. With 5,090 pins on 5,946 positions the pins
were not the limit. Run again with the core sized for 30 %, it routes clean and misses
setup at both corners and reset recovery at the slow one. Its worst path runs from
``config_i`` to ``can_bind_o`` with no flop between, with -7.958 ns (total -883.078 ns) at
the slow corner and -3.267 ns (total -50.540 ns) at the fast one. Recovery misses by
-0.373 ns at the reset pins of the pointer copies of a load queue.

``pgh_cpl`` at 2 partitions routes clean and misses setup at both corners, by -5.717 ns
(total -12.949 ns) at the slow corner and -2.365 ns (total -4.629 ns) at the fast one. Its
worst path runs from ``config_i`` to ``idle_o`` with no flop between. The paths from
``open_i`` and ``finish_i`` to ``ram_event_o`` follow at -2.274 and -2.176 ns, then a path
from a macro of the open-context memory through the SECDED decode to ``ram_event_o`` at
-0.678 ns. Its hold slack at the fast corner, 0.063 ns, is below the repair's hold margin
of 0.2 ns.

``pgh_bch_arb`` routes clean and misses setup at both corners, by -0.801 ns (total
-120.515 ns) at the slow corner and -0.383 ns (total -58.684 ns) at the fast one, on its
paths from ``engine_valid_i`` and ``engine_data_i`` to the BCH side, which have no flop
between the ports. ``pgh_ladder`` has no row of version 4. Its run was stopped during the
antenna repair of detailed routing, after the repair that follows global routing had left
-5.475 ns of setup slack at ``ram_event_o[16]``.

Timed before placement on version 4, most of the other units fail too. The check takes the
flow's netlist, buffers it as ``make synth`` does and times it at the slow corner with
ideal clocks. The following units have paths from an input to an output with no flop
between, which fail whatever their length (see Constraints): ``pgh_regs``, ``pgh_ladder``,
``pgh_apb_split``, ``pgh_bch_arb``, ``pgh_bch_syndrome``, ``pgh_bch_output``,
``pgh_chan_port``, ``pgh_ldpc_input``, ``pgh_ldpc_issue``, ``pgh_ldpc_check`` and
``pgh_ldpc_control``. In ``pgh_ldpc_hard``, ``pgh_ldpc_queue``, ``pgh_ldpc_input``,
``pgh_ldpc_issue`` and ``pgh_ldpc_check`` a path from a macro through the SECDED decode to
``ram_event_o`` or to the read data misses the 7.7 ns left to it by up to 0.899 ns, and in
``pgh_ldpc_app`` it keeps 0.135 ns before wiring. ``pgh_bch_solver``, ``pgh_bch_chien``,
``pgh_ldpc_update`` and ``pgh_rst_sync`` pass this check with 5.601 ns or more.

``pgh_rst_sync`` and ``pgh_apb_split`` were run on version 3 one after the other on one
core. ``pgh_apb_split`` has no flops, so its paths run from port to port. A first run of
``pgh_bch_arb``, with the platform's core margin of 17.5 um, ended with six Metal3 spacing
violations between its pins and the power ring and led to the 20 um margin.

The rows of version 2 (``pgh_ldpc_hard`` and ``pgh_ldpc_queue``) were measured two blocks at
a time on two cores each while other work shared the machine. The blocks of version 3 were
run up to three at a time on two cores each. ``pgh_ldpc_control``, ``pgh_ldpc_input`` and
``pgh_bch_syndrome`` were first run on version 2 and run again on version 3, one after the
other on two cores, and their rows come from those runs. The rows of the blocks with
memories predate the change that lets the scrub sweep (``pgh_ram_sweep``) start a read in
the result cycle of the previous one. The blocks of ``pgh_ldpc`` run at ``Lanes`` = 8 and
place the macros of their full width.

The first run of ``pgh_chan_port``, with the output delays counted from the ideal clock
edge, failed sign-off. Its two worst paths at the slow corner ran from the read data of a
256 by 48 macro of the merge memory through the SECDED decode to ``ram_event_o[18]`` and
``ram_event_o[17]``, with -0.318 and -0.133 ns of slack and a total of -0.450 ns. The
macro's clock arrived 0.671 ns late and the macro took 5.343 ns from its clock to its
data, while the required time at the port held no clock latency at all. The repair after
global routing ran and did not close the path.

Run again with the output delays counted from a flop's clock pin, ``pgh_chan_port`` passes
sign-off. A report on its final layout, through the flow's ``run`` target, gives the path
to ``ram_event_o[18]`` 0.622 ns of slack at the slow corner, with the macro's clock 0.669
ns late and the reference flop's clock 0.628 ns late. The worst setup path at that corner
now runs from the same macro through the decode and a chain of 50 buffers to a flop of
``low_q``, which holds the corrected read of the merge memory, with 0.454 ns of slack. The
repair after global routing inserted 56 buffers, 50 of them in that chain, and left the
output path at -0.173 ns by its global routing estimate. On the final layout with extracted
parasitics it has the slack above.

``pgh_ldpc_app`` ended with 10,415 cells, against 6,605 by the flow's synthesis of that
run. Its antenna repair took four rounds, inserted 24, 15, 1 and 4 diodes and routed five
times before no antenna violation was left. Its hold slack at the fast corner, 0.074 ns, is below the repair's hold margin of 0.2 ns.

Detailed routing of ``pgh_ldpc_update`` converged in five iterations (5,004, 1,626, 1,496,
44 and 0 violations). The block ends with 11,990 cells against 8,775 by the flow's
synthesis, and its hold slack at the fast corner, 0.150 ns, is below the repair's hold
margin of 0.2 ns.

``pgh_ldpc_check`` routes clean at both corners. Its hold slack at the fast corner,
0.057 ns, is the smallest of any block and below the repair's hold margin of 0.2 ns.

Detailed routing of ``pgh_ldpc_issue`` converged in eight iterations (5,830, 2,571, 2,257,
196, 11, 1, 1 and 0 violations). The antenna check then found 2 violations, the repair
inserted 5 diodes, and the router cleared the violations of the new diodes in three
iterations (44, 15 and 0). The block has no ``Lanes`` parameter and runs as in the full
engine. Its hold slack at the fast corner is 0.152 ns.

Detailed routing of ``pgh_bch_output`` converged in eight iterations (7,005, 2,903,
2,889, 443, 49, 1, 1 and 0 violations), and the router cleared the violations of the
antenna repair's diode in five more (40, 50, 30, 1 and 0). Its setup slack at the slow
corner, 1.100 ns, is the smallest of the BCH blocks. Detailed routing of
``pgh_bch_solver`` converged in six iterations (7,388, 3,354, 3,150, 218, 22 and 0), and
the antenna repair's diodes took three more (27, 2 and 0). Both ran on version 3, three
blocks at a time on two cores each, and both took 105 minutes. Detailed routing of
``pgh_bch_chien``, the largest block, converged in six iterations
(8,204, 3,500, 3,356, 109, 1 and 0 violations), and the antenna repair's diodes took two
more (8 and 0). It ran in 36 minutes on two cores, with less other work on the machine
than the three before it.

The first run of ``pgh_ldpc_queue`` stopped in the repair after global routing with
GRT-0183, a heap underflow in the maze router, on a read data net of one of its macros.
Resumed at that stage, it stopped at the same net. ``syn/pnr/config.mk`` therefore skips
that repair for this block, and the run then ended clean. Its margins are the thinnest of
the table, 0.125 ns of setup at the slow corner and 0.016 ns of hold.

Reset removal in the larger units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After clock tree synthesis, the first runs of ``pgh_ladder`` and ``pgh_regs`` kept hold
violations that the flow's repair did not clear. The stage log gives a worst hold slack of
-0.899 ns for ``pgh_ladder`` and -0.776 ns for ``pgh_regs``, both at the reset pin of a
triplicated register, while the repair fixed every data pin. A timing report on the clock
tree database of ``pgh_regs`` (``4_1_cts.odb`` with placement parasitics, fast corner,
through the flow's ``run`` target) finds 60 violating removal checks and no other hold
violation. The worst, -0.551 ns, is a flop whose reset pin hangs on the first buffer behind
``rst_ni``. Its reset arrives at 0.398 ns, after 0.3 ns of minimum input delay and two
cells, and its clock at 0.918 ns through four levels of the clock tree.

The minimum input delay was counted from the ideal clock edge, while the clock inside a
unit of this size arrives about 0.9 ns late. The flop of ``pgh_rst_sync`` that drives the
reset sees a similar clock latency, so the constraint made the reset earlier than it can
be. ``pgh_safe`` met removal with 0.491 ns at 23,704 cells. The repair after global routing
left -0.887 ns in ``pgh_ladder`` and -0.812 ns in ``pgh_regs``, at the same pins, with a
worst setup slack of 0.098 and 0.148 ns. Both runs were cut off after three hours in the
first iteration of detailed routing, ``pgh_ladder`` at 30% with 3,426 violations and
``pgh_regs`` at 50% with 3,482.

The reset delays are now counted from the clock pin of one of the unit's flops (see
Constraints). In the worst removal path of each of the ten blocks run with it, the
reference flop's clock arrived 0.187 to 0.328 ns late at the fast corner, and the worst
removal slack at that corner came to 0.311 to 0.447 ns. Read with the former constraint
file, through the flow's ``run`` target on the same final layouts and parasitics, the same
blocks have 0.069 to 0.231 ns of removal slack at the fast corner and 0.002 to 0.348 ns at
the slow one. None of these blocks had the violations of the ladder and the register file,
whose clocks arrive about 0.9 ns late.

The second runs of ``pgh_ladder`` and ``pgh_regs``, with version 3 of the constraints,
close removal. The figures below are the worst of both corners in the flow's stage reports
(``4_cts_final.rpt`` and ``5_global_route.rpt``). The repair after clock tree synthesis
started from a recovery slack of -8.671 ns in ``pgh_ladder`` and -12.427 ns in
``pgh_regs``, at the reset pins of triplicated registers, and closed it by sizing up 478
and 656 cells. It then inserted 4,735 and 1,250 hold buffers.

.. list-table:: Reset and hold slack of the second runs of the ladder and the register file (ns)
   :header-rows: 1

   * - Unit and stage
     - Removal
     - Hold
     - Recovery
   * - ``pgh_ladder`` after clock tree synthesis
     - 0.42
     - 0.20
     - 0.09
   * - ``pgh_ladder`` after global routing
     - 0.58
     - 0.19
     - 0.05
   * - ``pgh_regs`` after clock tree synthesis
     - 0.37
     - 0.20
     - 0.05
   * - ``pgh_regs`` after global routing
     - 0.35
     - 0.18
     - 0.10

Detailed routing converged in five iterations for ``pgh_ladder`` (18,113, 5,694, 5,248, 253
and 0 violations) and in six for ``pgh_regs`` (19,258, 7,319, 6,664, 233, 2 and 0). The
first iteration took 20 and 19 minutes on two cores. The antenna repair inserted 7 and 14
diodes. ``pgh_regs`` then passed sign-off (see Results), with 0.347 ns of removal slack at
the fast corner and 0.485 ns of recovery slack at the slow one. ``pgh_ladder`` routed clean
with 0.426 ns of removal slack at the fast corner and 0.827 ns of recovery slack at the slow
one, and failed sign-off on setup at the slow corner, with -0.296 ns of worst and -0.758 ns
of total slack.

The four failing paths of ``pgh_ladder`` ran from ``config_i`` through a few gates to
``patrol_refund_cost_o`` and ``patrol_cost_o``, with no flop between the ports. The worst
held eight hold buffers, which added 5.117 ns at the slow corner to 1.219 ns of logic and
port buffers. The hold repair put them there because the two ends of such a path were
counted from different clocks. The minimum output delay followed the reference flop's
clock, 0.932 ns late, while the minimum input delay was counted from the ideal clock edge,
so the path had to be slower than the clock latency and the 0.2 ns hold margin. Version 4
counts the data inputs from the reference pin too, and the ladder now registers both patrol
prices.

Routing of ``pgh_safe``
~~~~~~~~~~~~~~~~~~~~~~~

With the platform's global routing setting, detailed routing of ``pgh_safe`` did not
converge. One run stopped after three iterations with 11,121 violations, nearly all Metal2
spacing (5,659) and Metal2 shorts (5,042), while global routing reported no overflow. The
candidates were checked in this order:

* Pins. The unit has 2,061 ports on a die of 881.88 um, and the pin placer had 3,922 slots
  at its minimum distance of two tracks. It placed 915 pins on Metal3 on the west edge,
  which fills that edge, 726 and 361 on Metal2 on the north and south edges and 59 on the
  east edge. A full edge is a local problem at the ring, not one of 11,000 violations on
  Metal2, and the unit's pin count stays as it is.
* Placement density. With a target of 0.60 and 39 % of the core in cells, 90 % of the
  20 um bins held at most 72 % cells after detailed placement and the densest reached
  100 %. The gcd design of the flow, run with this unit's core utilization (40 %),
  placement density (0.60), core margin and timing margins, routes with no violation.
* Power grid. ``syn/pnr/pdn.tcl`` is the platform's grid with the macro straps added, and
  ``pgh_safe`` has no macro, so its grid is the stock one.
* Global routing. Global routing put 31.8 % of the Metal2 tracks and 30.1 % of Metal3 to
  use, but only 2.9 % of Metal4 and 2.1 % of Metal5. It counted 133,615 vias to pin
  nodes, and each cell pin needs a Via1 with its Metal2 landing, which the 5 % reserve of
  the platform does not cover.

The evidence points at the last one. A repeat of the run with the platform's setting had
9,272 violations at 60 % of the first detailed routing iteration when it was stopped.
Holding back half of Metal2 (``syn/pnr/fastroute.tcl``) moved global routing on the same
placement (equal cell count and wire length) from 80,686 to 61,169 Metal2 and from 7,336 to
26,478 Metal4 track segments, with no overflow. At 60 % of the first detailed routing
iteration this run (``make pnr-pgh_safe``) had 4,795 violations, about half as many as with
the platform's setting. A complete repeat of it ended its six detailed routing iterations
with 12,082, 5,458, 4,941, 211, 3 and 0 violations, against 11,121 after three iterations
with the platform's setting. The first three took about 16 minutes each on three cores.
Detailed routing of ``pgh_safe`` therefore converges with the Metal2 reserve, and the run
ends with no violation and positive slack at both corners (see Results). Run again on
version 3 of the constraints on two cores, detailed routing converged in eight iterations
(10,656, 5,541, 5,067, 248, 3, 1, 1 and 0 violations), and the router cleared the
violations of the antenna repair's diodes in four more (147, 20, 30 and 0).
