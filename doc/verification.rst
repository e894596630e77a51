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
       cycle of its read, the next cycle and its write-back cycle, TMR copies flipped
       one at a time, FIFO against a queue, reset in mid-traffic.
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
   * - ``test-scrub``
     - Patrol balances over three and a half budget windows against the model
       (bookings and refunds on the window edges, engine refunds, host usage that must
       not count), grants, the walk order and its restart after a region change, pass
       and result counters, the refresh queue (merging, a pop meeting a request for the
       head's block, a full queue that drops), scrub step pacing, pass counts and the
       late check, access errors, interrupts, and the apply check on the budget.
   * - ``scrub-playback``
     - The top-level proof that the patrol budget holds under full playback: 256 host
       descriptors of partitions 0 to 6 on every channel at the operating point,
       patrol at 8,192 engine cycles per window in all eight partitions (partition 7
       patrols a damaged die and reads nothing else) and SRAM scrubbing on. It checks
       every completion record, host throughput of at least 47 bits per cycle, patrol
       engine cycles against the budget in every window, patrol progress in every
       partition, the refresh requests that the model predicts for the codewords
       patrolled, and a scrub pass of every scrubbed RAM within 131,072 cycles.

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
