Verification
============

The block is verified against one reference model, written in Python with NumPy from
the specification by engineers who did not read the RTL. The model constructs the code,
decodes bit-exactly on the layered schedule, decodes BCH, runs the matcher and the
ladder, and writes the vector files that the testbenches read. galois checks the BCH
model and SciPy judges the matcher. Expected values in every test come from the model,
from galois or SciPy, or from the specification coded independently in the testbench,
never from the RTL.

Every testbench is module-based SystemVerilog run in Verilator with assertions on, on
fixed seeds and from random initial state (``--x-assign unique --x-initial unique``).
Each has a cycle watchdog and ends with a line ``N passed, M failed``.

Running the checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every file list in ``syn/lint.mk``, with the
       waivers and their reasons in ``syn/verilator_waivers.vlt``
   * - ``make test``
     - ``make model-test`` and every ``test-<unit>`` target
   * - ``make elab``
     - Yosys reads every file list and fails on a latch, a combinational loop, an
       undriven or multiply driven net, and on a triplicated register whose copies
       synthesis merged
   * - ``make mutants``
     - every row of ``dv/mutants/mutants.tsv`` against its test

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it checks
   * - ``model-test``
     - Code construction rules on the committed table, encoding, the decoder against a
       hand-worked layer and a second, edge-by-edge decoder, BCH against galois, the
       matcher rules, the random single-iteration figure 1-(1-1/N)^N, quotas, the
       ladder's step rule and the die model's hash.
   * - ``test-common``
     - RAM wrappers against a reference array, every single-bit error corrected, double
       errors flagged, the clearing sweep, the scrubber with functional writes in the
       cycle of its read, the next cycle and its write-back cycle, write-back of
       corrected reads, scrub steps and pass pulses, TMR copies flipped one at a time,
       FIFO against a queue with pointer copies flipped under traffic, reset in
       mid-traffic.
   * - ``test-ldpc``
     - 44 model cases (hard and soft LLRs, raw jobs, limits 1 to 20, codewords that
       never converge and ones that converge only in the extension at the limit):
       hard decisions, status, iterations, corrected counts, cycles per iteration,
       load overlapping a decode, unload backpressure, reset in mid-decode, memory
       errors in the input RAM and on the load stream. ``test-ldpc-full`` runs 233 cases.
   * - ``test-bch``
     - Model cases with 0 to 8 errors anywhere (parity included), exactly nine errors
       (a reported failure, never a miscorrection), raw sectors, backpressure,
       cycles per sector, buffer ECC errors, reset in mid-sector, and four engine
       streams through the arbiter.
   * - ``test-match``
     - 100,000 random request matrices and 56 directed ones through the matcher core,
       compared bit for bit with the model and judged against SciPy, and slot-level
       runs of 8,000 and 20,000 slots (deficits, bookings, replenish, credit loss,
       debt floor, oldest buffer) with a reset in mid-decision.
   * - ``test-chan``
     - Eight channels of hard and soft reads with gaps and backpressure, the merge
       rule, zero counts, error flags, short and long transfers, two reads outstanding,
       held completions, reset in mid-transfer.
   * - ``test-llr``
     - Reservations against an independent model of the quota rule, LUT mapping lane
       by lane for hard and soft steps, four loads at once, release by verdict and at
       load end, buffer ECC errors on the load stream, reset in mid-load.
   * - ``test-ladder``
     - Every ladder path against the model's step rule, erased pages, channel,
       descriptor and memory errors, two partitions sharing a channel at quota,
       round-robin issue on a shared channel, patrol contexts, the scrubber racing a
       queue append, reset in mid-traffic.
   * - ``test-safe``
     - The safety unit against a counter model in its testbench that numbers the
       sources from the unit list on its own: the register map and access errors, one
       event of every wrapper instance, banks of one memory in the same cycle, a clear
       in a cycle with an event, saturation, the first uncorrectable error with its
       bank and address, upsets of each copy of the unit's own state, and random events
       under random register traffic.

Top-level corner tests
----------------------

These ``test-top`` tests run the whole block in the shared top-level testbench
against vectors from ``model/write_top_vectors.py``. Every completion record, sector
and ring index is compared with the model, and every run checks the port rule for
reset (assertion ``quiet_in_reset``). The tests that watch the channel ports also
check that no partition has more reads open than its buffer quota.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``nine``
     - Pages whose LDPC codeword carries exactly nine BCH errors
       (``dv/tests/cases/bch_nine.txt``, found with ``write_top_vectors.py bch-search``)
       on good and damaged dies. BCH must fail on every hard step and on the soft step
       that converges, and the record must be uncorrectable at step 9 with the raw read.
       A page with eight planted errors completes as OK with a BCH count of 8.
   * - ``erasedretry``
     - Erased pages on damaged and dead dies whose step-0 read has more zero bits than
       the erased threshold, so they climb the ladder to the raw step, beside an erased
       page that is recognized at step 0 and ordinary pages.
   * - ``resetsoft``
     - A reset between the center and low transfers of a soft sense, in the middle of
       a plane transfer, in a soft decode and in the BCH pass that follows it. An APB
       write lands in the first cycle after each reset, and a full run follows with
       every result checked. The first full run also times each read to its first
       sector write, which places the last two resets.
   * - ``stallsoft``
     - AXI writes stalled for 40,000 cycles while partition 0 fills its contexts and
       partition 6 climbs to the soft step. Partition 6 must sense and decode during
       the stall, no record may be written, and every completion must arrive in order
       afterwards.
   * - ``mix1`` to ``mix3``
     - 36 descriptors over six partitions with worn, damaged and dead dies on several
       channels, so that every step from 0 to 9 ends some read (the vector writer
       fails otherwise). Engine masks, weights, quotas and the LUT of every step differ
       by partition. Descriptor and completion rings of four entries wrap. Partition 1 applies new limits, offsets and LUTs
       after a third of its descriptors (accepted), partition 2 applies a reserve above
       its quota under traffic (refused), and the block is quiesced and resumed halfway.

Mutants
-------

The mutant table holds one-line RTL faults, drawn with ``shuf`` by
``dv/mutants/draw.py`` from each unit's own files once the unit's tests passed. Half
of them change a control operator (comparison, logical operator, constant bit) and
half a datapath operator (arithmetic, bitwise, shift). These are deliberate test bugs:
``dv/mutants/run.sh`` applies each to a copy of the repository and runs the unit's
test there, and a mutant counts as killed only when its test fails, which includes a
failure reported by the testbench's cycle watchdog. A mutant that does not build or
that runs into the wall-clock limit is not killed. Equivalent mutants are listed with
their reasons in ``dv/mutants/waivers.tsv``.
