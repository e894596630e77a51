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
   * - ``make formal``
     - every SymbiYosys task of ``dv/formal``, failing on any task that is not proven
       or whose cover is not reached
   * - ``make coverage``
     - every simulation of ``make test``, then the coverage report of section Coverage
   * - ``make mutants``
     - every row of ``dv/mutants/mutants.tsv`` against its test

CI schedule
~~~~~~~~~~~

``.ci/run`` installs the packages it needs and then runs lint, test, elab, formal and
the mutants as goals of ``make -k -j`` over every core. Each mutant is a goal of its own
(``mutant-<id>``) that waits for its unit's test, so the mutants of a unit start as soon
as that test has passed and run beside the longer checks. A mutant whose test failed is
not run and counts as failed. After the make, ``make coverage-report`` judges the
coverage files that the tests left, and ``dv/mutants/run.sh`` runs any selected mutant
that still has no outcome and counts them all.

The tests and the mutants run on the coverage builds, so coverage costs no build or
run of its own. ``formal`` is one goal, and ``dv/formal/run.sh`` runs its tasks four
at a time within it. Its limit of 300 seconds is CPU time per process rather than wall
time, so a task is not timed out because the machine is loaded. A task that is still
running after eight times the limit in wall time is stopped and fails too.

The top-level testbench is the longest chain. Its Verilator run is one process of about
1.4 GB and one minute (``make build-top`` with coverage), and the C++ compile and every
top-level simulation wait for it. Verilator inlines every task at each of its calls, and
before the long checking tasks of ``dv/top/tb_pgh_top.sv`` were marked
``/*verilator no_inline_task*/`` the one initial process held every copy and the run
peaked at 19.6 GB. Verilator does not see the blocking writes of a task so marked when it orders the
logic, so such a task, and every task it calls, must not make a blocking write to a
signal that combinational logic reads. The checks that use this build are listed in
``TOP_CHECKS`` in the Makefile, and ``.ci/run`` gives them a second make of its own
beside the first. In one make they waited for job slots held by unit builds and mutants,
up to 12 minutes after the build was done. A new top-level run in ``make test`` must be
added to ``TOP_CHECKS``. Every top-level run prints the CPU time of each test beside its
result line, and those times are what you need to size the run against the CI limits.

Every check leaves a pass mark (``build/ci/pass/<check>``), and both makes run with a
load limit of one job a core. A check that has no mark after the two makes is run
again alone, and its result then decides. Such a check is printed as having failed
beside the other checks, so a failure caused by the load is still seen.

Every top-level run of that make starts as soon as the build is done, so the order of
its goals does not matter. The short runs of ``test-top`` run at ``nice -n 10``
(``TOP_SHORT_PRIORITY`` in ``dv/top/unit.mk``). On 8 cores the long runs beside them
(``isolation``, the two upset campaigns and ``scrub-playback``) then share the cores with
the jobs of the first make only, instead of with some thirty processes, and the short
runs take what is left. On 2 cores the total CPU time decides, and the priority changes
nothing. The gain on 8 cores was not measured.

The top-level testbench is built once, with the upset writers. The upset DPI helper
reads the TMR copies and RAM words through VPI, which ``dv/top/tb_upset_public.vlt``
opens for reading only, and writes them through small writer modules
(``dv/top/pgh_upset_*_writer*.sv``) that are bound into ``pgh_tmr_copy`` and the two array
modules and export one DPI function each. Verilator evaluates the logic behind a
signal that VPI may write once more at the start of every time step, whether or not a
flip was made, and a ``perf record`` profile of an earlier build that opened these
signals for writing put 35.8% of ``smoke``, 38.2% of ``throughput8`` and 35.4% of
``upset2`` there. A write through an exported function sets Verilator's export trigger
instead, so that logic is evaluated again only in a time step in which a flip was made.
The writers flip with blocking writes beside the clocked writes of the copy or array,
which Verilator reports as ``BLKANDNBLK``, waived in the same file for those variables.

The CPU time of one ``.ci/run`` is split as follows. It was taken from every recipe of a
run of ``.ci/run`` on 6 cores, on the commit that made the mutants make goals, before
the top-level checks had a make of their own. Other jobs loaded the machine, which can
raise CPU times. The top-level compile took 12.8 CPU-minutes (user and system) here,
against 11.5 user CPU-minutes in an earlier cold ``make build-top``.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Work
     - CPU-minutes
   * - Top-level simulations (``test-top`` 22.4, ``isolation`` 6.1, ``scrub-playback``
       2.8, ``test-upset-registers`` 2.7, ``throughput`` 2.1)
     - 36.2
   * - Mutants, 41 builds and runs
     - 24.7
   * - Unit and BFM testbench builds (``tb_pgh_cpl`` 5.8 of them)
     - 18.3
   * - Top-level C++ compile
     - 12.8
   * - Model vectors in Python (``isolation`` 2.0 of them)
     - 5.0
   * - Lint and elaboration
     - 4.7
   * - Top-level Verilator run
     - 3.3
   * - Unit simulations
     - 2.5
   * - Model tests (``make model-test``)
     - 0.7
   * - Total
     - 108.3

The split above was taken before coverage and formal joined CI. What they add was
measured piece by piece on a machine that ran far more jobs than it has cores, where
CPU times run high and vary with the load.

.. list-table:: Cost of coverage and formal
   :header-rows: 1
   :widths: 40 20 20 20

   * - Piece
     - Without coverage
     - With coverage
     - Unit
   * - ``make build-top`` (Verilator and compile, empty cache)
     - 20.5
     - 29.5
     - CPU-minutes
   * - ``smoke`` of ``test-top``
     - 39.4
     - 45.3
     - CPU-seconds
   * - ``tb_pgh_chan`` and ``tb_pgh_llr`` runs
     - 3.3 and 4.3
     - 3.1 and 4.1
     - CPU-seconds
   * - ``make coverage-report`` on ``smoke`` and two unit files
     -
     - 0.5
     - CPU-seconds
   * - ``make formal FORMAL_JOBS=2``, every set proven
     - 7.0
     - 7.0
     - CPU-minutes

The build with coverage ran under a heavier load than the one without, so part of its
44% is the load. Its generated C++ is 12% larger (224 MB against 200 MB). A top-level
coverage file holds about 0.55 MB. The other top-level runs were not timed with
coverage.

Without ``-j``, one testbench compiles on ``COMPILE_JOBS`` jobs (every core by default).
With ``-j``, its compile shares make's job slots with the rest of the run.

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
       corrected reads, scrub steps and pass pulses, scrub steps taken by functional
       reads of the word at the scrub position (with a functional write to that word in
       the cycle of the read or of its result, and refused beside a write-back that waits
       or starts in the step cycle), steps in two cycles in a row beside a reread of the
       word that the first step checked, a waiting step taken by a later read of the
       word with the read port busy throughout, scrub steps in consecutive cycles (one
       scrub read a cycle and the pass count over more than one pass, a corrected word in
       the first, the second or both of two words read back to back, the pair at and
       across the pass end, a functional write to either word in each cycle of the pair,
       and the first write-back held up by a write to a third word),
       TMR copies flipped one at a time,
       FIFO against a queue with pointer copies flipped under traffic (entry copies too
       on a voted FIFO), reset in mid-traffic.
   * - ``test-ldpc``
     - 44 model cases (hard and soft LLRs, raw jobs, limits 1 to 20, codewords that
       never converge and ones that converge only in the extension at the limit):
       hard decisions, status, iterations, corrected counts, cycles per iteration,
       load overlapping a decode, unload backpressure, reset in mid-decode, memory
       errors in the input RAM and on the load stream, and an uncorrectable word in the
       hard-decision buffer of a converged and a raw case, which must mark exactly its
       column on the unload. A case decoded after double errors in every stale check
       summary and edge sign word must decode unchanged. Double errors put into every
       input word from three cycles before the result of the final layer up to that
       cycle must fail the decode with no unload, and errors put in one cycle after it
       must leave the decode unchanged, because the engine reads no input word after
       that result. ``test-ldpc-full`` runs 233 cases.
   * - ``test-bch``
     - Model cases with 0 to 8 errors anywhere (parity included), exactly nine errors
       (a reported failure, never a miscorrection), two cases whose error locator has
       degree 15 and 9 in the model (a codeword of the seven-error BCH code alone and
       with six more errors), which must fail without a Chien search and give exactly
       two solver results above degree eight, raw sectors, backpressure,
       cycles per sector, buffer ECC errors, reset in mid-sector, input beats marked
       with a memory error (status memory error and no sector, whatever the decode
       would give), and four engine streams through the arbiter with some codewords
       marked. One copy of the search control, of both error lists, of the
       correction mask and of both voted last flags of the output queue is inverted
       while a sector with eight errors is decoded, and each inversion must give one
       mismatch cycle and the expected sector.
   * - ``test-match``
     - 100,000 random request matrices and 53 directed ones through the matcher core,
       compared bit for bit with the model and judged against SciPy, 5,000 random
       matrices through a core of three channels and two engines, where the channel
       wrap is not a power of two, and slot-level runs of 8,000, 20,000 and 16,000
       slots (deficits, bookings, the round clock with its bonus, credit caps and
       capped partitions out of the round, credit loss, long decodes held to credit
       and to one per partition and slot, decodes without credit charged in full or
       down to zero, weight changes, a round over a lowered cap, oldest buffer) with a
       reset in mid-decision. Through the 20,000 slots one copy of a voted register of the
       matcher is inverted in every cycle, in turn over the nine registers and their
       copies, and each inversion must give one mismatch cycle and no change in the
       loads or ranks. A second slot testbench at ``Partitions`` = 2 runs 8,000 mixed and
       20,000 asymmetric slots that the model writes for partitions 0 and 1
       (``write_match_vectors.py --partitions 2``), with the same register upsets.
   * - ``test-chan``
     - Eight channels of hard and soft reads with gaps and backpressure, the merge
       rule, zero counts, error flags, short and long transfers, two reads outstanding,
       held completions, reset in mid-transfer. Buffers are bound from a pool of three
       with partitions refused at random, so that transfers wait at their first beat,
       every bind is checked to come at the first beat of a read's first transfer (the
       center transfer of a soft read), and a channel that may bind is passed over by at
       most seven picks, also with every partition allowed. A soft read whose center transfer fails still binds and
       completes with a channel error, and the block is reset while every channel's
       transfer waits for a buffer. One copy of a port's held request and
       zero counts and one of the completion register are inverted under traffic, and
       each must give one mismatch cycle and no change in the reads.
       A model of the channel fault rules in the testbench follows the handshakes, tags
       and timer of every channel in every phase, sets the expected status of every read
       open at a framing fault or timeout, predicts each pulse of the fault count and
       checks that every other beat is taken at once. Directed cases on one channel with
       ``CHAN_TIMEOUT`` at 300 cover a missing last followed by ordinary reads, an early
       last, an extra last inside a full transfer, a sequencer that stops in mid-transfer,
       a request never answered (its read binds a buffer for its verdict) and one never
       accepted, stray beats, the late transfer of a timed-out read ahead of the next
       read's data, a timeout in each of the three transfers of a soft sense, a fault with
       two requests outstanding and with the second one presented, a request accepted in
       the timeout cycle, beats with a stale tag, a first beat in the cycle of its request,
       ``CHAN_TIMEOUT`` at 0 and a value lowered below a running count. Each case checks
       the status of every read, the number of faults, the timeout cycle where it applies
       and that every buffer is released.
   * - ``test-llr``
     - 18,378 cycles of claims, dropped claims, binds and releases replayed from the
       quota model (``model/write_quota_vectors.py``), then claims and binds against an
       independent model of the quota and reserve rules in the testbench, LUT mapping
       lane by lane for hard and soft steps, four loads at once, release by verdict and
       at load end, buffer ECC errors on the load stream. Directed phases cover
       transfers that wait for a buffer and then bind, a partition at its quota, the
       enable of a partition cleared while its transfer waits, reserve 0 beside other
       reserves that add up to 16, and reset in mid-load with a transfer waiting. The
       same testbench runs again at ``Buffers`` = 4 and ``Lanes`` = 8 on quota vectors
       for that pool (``write_quota_vectors.py --buffers 4``), with its stimulus on the
       buffers that exist, reserves granted in partition order while the pool lasts, and
       the events of the memories that are not built checked to stay zero.
   * - ``test-ladder``
     - Every ladder path against the model's step rule, erased pages, channel, descriptor
       and memory errors, two partitions sharing a channel at quota, reads that wait at
       their first beat for a buffer while another partition's loads are held back
       (``bind_wait``), a quiesce for 16 cycles in every 64 of ``ladder_steps``, in which no
       read may be claimed and every command offered before it must still be taken, the
       claim dropped by a read whose descriptor word is lost, round-robin issue on a
       shared channel, patrol contexts, the scrubber racing a queue append, reset in
       mid-traffic, and applies that shrink and grow the context regions
       of drained partitions while another partition keeps reading with its admission
       enable cleared and set at random (``region_apply``), applies that move them with
       the ring position kept (``region_move``), a region shrunk to exactly the ring
       position (``region_edge``) and a region grown after its ring wrapped to the first
       context (``region_wrap``). Admission resumes in the cycle that takes the new
       settings, with the next descriptors already waiting, as the register file resumes
       it. Two small testbenches check the
       arbiter against a round-robin reference, with every bit of each pointer copy flipped
       and with two copies placed past the last request, and the event stage on a patrol
       refresh whose descriptor word is unreadable and on a booking offer that moves
       between the pick and its use. The event stage cases are run again with one copy of
       each voted register inverted in every cycle, against a second stage on the same
       inputs, and each flip must give one mismatch cycle and no change at the outputs.
       The admission ring properties of the formal ``ring`` set are bound into the
       admission unit of the main testbench as concurrent assertions.
   * - ``test-safe``
     - The safety unit against a counter model in its testbench that numbers the
       sources from the unit list on its own: the register map and access errors, one
       event of every wrapper instance, banks of one memory in the same cycle, a clear
       in a cycle with an event, saturation, the first uncorrectable error with its
       bank and address, upsets of each copy of the unit's own state, counted once in a
       cycle that also brings a mismatch of the APB split on the same source, a reset under
       dense events, and random events under random register traffic. The model counts each
       RAM event one cycle after it reaches the unit. The channel fault counters take zero to
       two faults per cycle from each channel and are checked for their clear, saturation and
       bit 3 of ``SAFE_IRQ_STATUS``.
   * - ``test-scrub``
     - Patrol balances over three and a half budget windows against the model
       (bookings and refunds on the window edges, engine refunds, host usage that must
       not count), grants held until the ladder takes them while the request stays up
       without a second booking, the walk order and its restart after a region change,
       pass and result counters, the refresh queue (merging, a pop meeting a request for the
       head's block, a full queue that drops), scrub step pacing, pass counts and the
       late check, a pass reported in the last cycle of an interval, which counts in the
       next one, clearing writes in the cycle of a drop and of the end of a late
       interval, access errors, interrupts (``irq_o`` from each enabled status bit
       alone), and the apply check on the budget. One copy
       of the window count, the refunds, the refresh queue and the interrupt registers
       is inverted during the stream, in five cycles that must give five mismatch
       cycles and leave every result as the model gives it. A second build at
       ``Partitions`` = 2 runs the model's cases for partitions 0 and 1
       (``make_cases.py --partitions 2``) and expects ``PSLVERR`` on the patrol
       registers of partitions 2 to 7.
   * - ``test-cpl``
     - The 21 cases of the completion unit against the models in its testbench, at the
       package's eight partitions and again at ``Partitions`` = 2. The second build maps
       the partitions of the directed cases onto the two that exist and scales the
       random traffic of each partition by four, so that records and resumes meet as
       often as at the full size.
   * - ``test-invariant-checker``
     - The top-level invariant checker alone, on legal reads that must fire no rule and
       on one deliberate test fault per case (section Invariants inside the block), each
       of which must fire exactly its rules and count one violation per failed sample.
   * - ``scrub-playback``
     - The top-level proof that the patrol budget holds under full playback: 256 host
       descriptors of partitions 0 to 6 on every channel at the operating point,
       patrol at 8,192 engine cycles per window in all eight partitions and SRAM
       scrubbing on. Partition 7 reads nothing else. It walks die 7 of channels 5 to 7,
       where the die on channel 7 is damaged, the first codeword on channel 5 carries
       twelve planted BCH errors and the codewords after the first three or four of each
       page are erased. The run checks every completion record and prints the host
       throughput of every budget window in sector data against 47 bits per cycle, as
       section Throughput judging describes (``scrub-playback-target`` fails on a
       miss). It checks the patrol engine cycles of every window against the budget
       twice, once from the engines' usage reports and once from the patrol reads at
       the channel ports, each costed at the table words that the model's decode of
       that step reads. Every
       patrol read must have the kind and offset of the model's step, the usage reports
       must lie between the table words and the booked cost of decodes stopped where the
       model stops, and the patrol result counters must match the model's walk. The
       refresh queue is drained and compared entry by entry with the model's queue
       (three blocks, one of them merged from requests with different reasons). Every
       RAM that the "Scrubbed RAMs" table of the interface chapter lists must pass
       within 131,072 cycles, and no other RAM may report a pass.

Top-level corner tests
----------------------

These ``test-top`` tests run the whole block in the shared top-level testbench
against vectors from ``model/write_top_vectors.py``. Every completion record, sector
and ring index is compared with the model, and every run checks the port rule for
reset (assertion ``quiet_in_reset``). The tests that watch the channel ports also
check that no partition has more reads open than its buffer quota.

Every run checks the channel request rule as well. A request may be taken only while
fewer than two requests are live on its channel and the final transfer of each live
one has delivered its first beat in an earlier cycle. The check follows the beats of
the oldest live request by its tag, and a transfer ends at its last flag or at beat
1,184. Beats with another tag are dropped beats and do not count. A read that the
channel model finds outstanding or presented at a channel fault is no longer live from
the cycle after the fault, and a request that was presented at the fault is not live
when it is accepted. Every run that decodes each
descriptor of its vectors once from a single reset compares ``ENGINE_CYCLES`` of every
partition, read after the last record, with the model's count. The model counts every
decode of the partition from its own layers by the rule of the interface specification
(section Engine shares), and every decode has ended by the time of the read, so the two
must be equal.

The five buffer pool tests below count a partition's reads from their request at the
channel port until their buffer is released, which must stay within the quota. They
also follow the first beat of every read, where it binds its buffer. When the beat
waits more than 32 cycles while its partition could bind a buffer (the free buffers
exceed what the other partitions still lack of their reserves), the test fails,
because a read may wait only while no buffer may be bound. ``make test-top-pool`` runs
the five alone.

The four settings tests change the schedule, region and ring registers of one partition
while the others stream, on the ``fullpool`` vectors. None of these settings changes
what a read decodes, so every record and sector is still compared with the model, and
``ENGINE_CYCLES`` with the model's count. The testbench follows the admissions, claims,
binds and engine loads that the invariant checker sees, and judges them against the
settings it wrote, not against the block's active copy. ``make test-top-modes`` runs
the four alone. None of them has found a fault in the design as it lands, and with them
``make test-top`` passed its 41 tests with 15,244 checks in the last ``.ci/run``.

The four limit tests (``bchlimit``, ``ldpclimit``, ``ladderlimit`` and ``refreshfull``)
also follow every channel request to its descriptor and compare the reads of each
descriptor, in order and with their kind and offset, with the steps of the model's ladder.
After the last record they compare ``ENGINE_CYCLES`` of every partition with the model's
count and drain the refresh queue against the model's blocks and reasons as the random
tests do. They then check that ``IRQ_STATUS`` holds the record bit of exactly the
partitions that wrote records and the apply bit, that ``irq_o`` rises for one enabled
record bit and falls when that bit is cleared, and that ``SAFE_IRQ_STATUS`` is clear,
because the runs have no upset and no channel fault. ``make test-top-limits`` runs the
four alone.

The three audit tests (``auditapb``, ``auditreset`` and ``auditscrub``) check register,
reset and scrub rules that the other runs leave to the unit tests, or read back without
their effect. Their expected values are coded from the interface specification, and the
records and sectors of their traffic are compared with the model as in every other run.
``make test-top-audit`` runs the three alone. Together they add about 160 CPU-seconds to
``make test-top``.

The five channel limit tests (``chanzero``, ``chanrewrite``, ``chanwait``, ``chansaturate``
and ``chanmemerr``) use the fault injection of the channel model and the records of
``model/write_top_vectors.py`` for every read that a fault can end, as ``chanfault`` does.
A read that the channel model finds outstanding or presented at a fault must complete as
channel error at its step, every other record and sector must equal the model's, and
``CHANNEL_FAULT`` must equal the count of the channel model, except where a case checks the
counter's limit. For the timeout cases, note that the silence of a read starts at the later
of its accept and the last beat taken as data on its channel, because every such beat
clears the timer. A read accepted while the transfer before it streams therefore times out
about 1,300 cycles later than the accept alone gives. ``make test-top-channel`` runs the
five alone. On the design as it lands they passed with 190, 119, 791, 91 and 114 checks
(13, 11, 30, 38 and 12 CPU-seconds) on a build with coverage, and with the same counts on
a build without it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``random1`` to ``random3``
     - Random traffic over eight partitions with malformed descriptors (channel 9,
       unaligned destination, codeword index 8 to 15) and bus errors. One bus error
       falls on a read that finishes at the soft step and crosses the step threshold of
       its partition, so the step and refresh flag of its record are checked. At the
       end the refresh queue is drained and compared with the model's blocks and
       reasons as a set, because the order depends on timing, and ``REFRESH_DROPPED``
       must be 0. ``SCRUB_IRQ_STATUS[0]`` must then raise ``irq_o`` while its enable bit
       is set, and not while it is clear or only another scrub enable bit is set.
       ``random1`` holds the channel model's ready high, so only the block keeps to two
       requests per channel, and at least one request must be taken while an earlier
       one is open. ``random3`` publishes the first half of its busiest partition's
       ring only. Once a quarter of the descriptors have completed, it publishes the
       rest and clears ``enable`` of that partition right after the doorbell. The AXI
       memory model holds the read addresses of that partition from before the
       doorbell until a register read after the clear, so the new descriptors are still
       unfetched at the clear. An address presented before the clear cannot be
       withdrawn and goes through at the release, and the partition must present no
       other. It must then retire exactly the contexts admitted by the clear, with no
       context in flight within 40,000 polls, while published descriptors are left
       unfetched. For 20,000 cycles more it must admit, fetch, read and retire
       nothing, and ``RING_CONSUMER`` must keep its value. Every other partition keeps
       back its descriptors from the last one that the model completes at step 0, and
       publishes them as the 20,000 cycles start. At least one partition must then owe
       records, and each must write within the 20,000 cycles all of its next records
       that the model completes at step 0. The partition is then enabled again and
       finishes the rest. On a build of the design before its fetch error change, ``random1``
       passed with 529 checks (221 CPU-seconds, 54 requests taken while an earlier one
       was open) and ``random2`` with 300 checks (202 CPU-seconds). ``random3`` passed
       with 313 checks (30 CPU-seconds) with the fetch hold. One address was waiting at
       the release, and ``RING_CONSUMER`` went from 3 to 4 of 6 published.
   * - ``erased``
     - Erased pages and channel errors of hard reads (error flag, short and long
       transfers), and two soft senses on damaged dies, one with no last on beat 1,184
       of its centre transfer and one whose low transfer ends at beat 600. Both must
       complete as channel errors at step 8 without a sector, and a soft sense on the
       same channel after each must decode as the model does. It passed with 216 checks
       (295 CPU-seconds) on a build of the design before its fetch error change.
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
   * - ``tablereload``
     - The 32 descriptors of ``random2`` with AXI writes stalled for 20,000 cycles, so
       that the engines keep their codewords. ``TABLE_DATA`` and ``TABLE_CONTROL.commit``
       must get ``PSLVERR`` with the table loaded, and again after double errors put
       into every word of engine 0's code table raise the table fault through the SRAM
       scrubber. No table word may reach an engine then. Once the writes resume and
       ``STATUS.engines_idle`` is set, the table is reloaded without ``PSLVERR`` and
       every descriptor completes. At most two records (the codewords engine 0 holds)
       may carry status memory error, and every other record is checked against the
       model.
   * - ``tablequiesce``
     - The 32 descriptors of ``random2`` under traffic. Once six records are written
       and an engine holds a codeword, double errors are put into every word of engine
       0's code table and the SRAM scrubber raises the table fault. ``CONTROL.quiesce``
       is then set, and once ``STATUS.engines_idle`` is set the table is reloaded
       without ``PSLVERR``. Only then is ``STATUS.idle`` awaited, which must come within
       20,000 polls with no AXI transaction or channel request open. Quiesce is cleared
       and every descriptor must complete in order. A record may carry status memory
       error only if its read had ended and no record of it had been checked when the
       fault was raised, and every other record is checked against the model. It passed
       with 591 checks (15 CPU-seconds), and 2 of the 9 reads ended at the fault had
       status memory error.
   * - ``mix1`` to ``mix3``
     - 36 descriptors over six partitions with worn, damaged and dead dies on several
       channels, so that every step from 0 to 9 ends some read (the vector writer
       fails otherwise). Engine masks, weights, quotas and the LUT of every step differ
       by partition. Descriptor and completion rings of four entries wrap. Partition 1 applies new limits, offsets and LUTs
       after a third of its descriptors (accepted), partition 2 applies a reserve above
       its quota under traffic (refused), and the block is quiesced and resumed halfway.
   * - ``memerr``
     - The ``smoke`` and ``dead`` vectors, each with two bits flipped in one column of
       the hard-decision buffer as the first converged (``smoke``) or raw (``dead``)
       codeword starts to unload. Exactly that codeword must complete with status
       memory error and no sector, its engine's ``ECC_UNCORRECTABLE`` count must be 1,
       and every other record must match the model.
   * - ``recorderror``
     - The ``random2`` vectors with the write of record 1 of the partition with the most
       descriptors answered with ``SLVERR`` once. The partition must enter its error
       state with its bit of ``IRQ_STATUS`` set and ``irq_o`` high (only that bit
       enabled), every other partition must complete, and for 20,000 cycles the
       partition must write no record and keep ``CPL_PRODUCER`` at 1. After a write of
       0x5 to ``PART_CONTROL`` the same record must be written again at index 1, once,
       and every record must match the model. ``IRQ_STATUS[21]`` must be set by the
       applies of the bring-up, and the record bit of every partition that wrote one.
       It passed with 294 checks (693 CPU-seconds on a build at ``-O0``).
   * - ``fetcherror``
     - The same vectors with the descriptor fetch of index 2 of that partition answered
       with ``SLVERR``. AXI writes are held from the first doorbell until the error
       state, which must then find contexts of the partition admitted and in flight and
       no record of it written. Error state and interrupts as above. In the error state the
       partition must issue no descriptor fetch, ``RING_CONSUMER`` must stay at 2 and no
       descriptor from index 2 on may be read. After 20,000 cycles in the error state
       the partition must have no context in flight, and every descriptor whose read was
       seen must have its record, so the contexts admitted before the error decode,
       write and retire while the error is held. The partition must retire exactly the
       contexts admitted by the error, in order, and admit none after it. After the clear (repeated while a fetch
       is outstanding) every descriptor must complete once, in order, equal to the
       model. It passed with 313 checks (283 CPU-seconds) on a build of the design before
       its fetch error change, where both admitted descriptors had retired before the
       error state was seen, so the retirement in the error state was not exercised.
       With the write hold that now exercises it, it passed with 316 checks (28
       CPU-seconds).
   * - ``quiescefull``
     - The ``ringfull`` vectors. Partition 1 fills its ring of four records, and once
       every read of it has ended and the sector of its fifth descriptor is in memory,
       ``CONTROL.quiesce`` is set. ``STATUS.idle`` must stay clear for 500 polls while
       that record waits, and must be set once the records are consumed and written.
       Clearing quiesce then finishes the run against the model. It passed with 169
       checks (276 CPU-seconds on a build at ``-O0``).
   * - ``quiescegap``
     - The ``random1`` vectors. ``CONTROL.quiesce`` is written as soon as the ladder
       issues a read (a claim on the quota) that no channel port has presented yet,
       and the trial is repeated, up to four times, if every issued read was presented
       by the end of the write. A read issued within two cycles after the write counts
       as issued before it. Every read issued before the quiesce must then present its
       request, no other read may be issued or presented, and when ``STATUS.idle`` is
       first read as set no channel request or transfer may be open and no buffer held.
       Quiesce is cleared without a reset and every descriptor must complete as the
       model gives, with ``ENGINE_CYCLES`` equal to the model's count. It passed with
       529 checks (26 CPU-seconds). The quiesce was set in the first trial with four
       reads issued and three presented, and idle was seen after the fourth.
   * - ``fullpool``
     - 96 descriptors of eight partitions, each reading every channel with a quota of 4
       and a reserve of 1, so that the quotas add up to twice the 16 buffers. Partitions 6
       and 7 go to the soft step on a damaged die. AXI writes are stalled until every
       buffer is held and a read has waited 64 cycles at its first beat on every channel
       with the pool full, then for 5,000 cycles more, in which no record may be
       written. Every descriptor must then complete in order and equal to the
       model.
   * - ``softquota``
     - Eight soft senses of a partition with a quota of 2 and a reserve of 1 that may
       use engine 0 only, beside 24 hard reads of a partition on every engine. At least
       one soft read must take its buffer while its partition has two reads counted
       from issue, and every partition must bind as many soft reads as the
       model has reads at the soft step.
   * - ``waitreset``, ``waitquiesce``, ``waitdisable``
     - The ``fullpool`` stall until a read has waited 64 cycles for a buffer.
       ``waitreset`` then resets the block with its models and runs every descriptor
       again. ``waitquiesce`` sets ``CONTROL.quiesce``, and ``STATUS.idle`` must stay
       clear while the writes are stalled, must be set once they resume and the waiting
       read has finished, and no channel request may be issued in between. The
       block is then reset alone and every descriptor runs again. ``waitdisable`` clears
       ``enable`` of the partition whose read waits. That partition must finish the
       descriptors it had admitted, admit no more and show no context in flight, while
       every other partition completes, and after ``enable`` is set again every
       descriptor must complete. Partition 7 publishes nothing until the disabled
       partition has been checked with its contexts in flight, so that its applies
       need not wait for the write stall. While ``PART_STATUS[4]`` of the disabled
       partition is set, an apply of partition 7 with ``REGION`` equal to the disabled
       partition's region must be refused, and writes that move ``RING_BASE`` and
       ``CPL_BASE`` of the disabled partition must read back the old value. Once its
       contexts have drained, the same apply must be accepted and the same writes must
       take effect. Each time partition 7 then applies its own region again and the
       bases are written back. On the design before the region check counted contexts
       in flight, the three checks made with contexts in flight fail as that design
       predicts. The apply is accepted and both writes take effect (748 checks passed,
       3 failed, 51 CPU-seconds). With that check and the held ring registers the run
       passed with 751 checks (52 CPU-seconds).
   * - ``enableoverlap``
     - The ``fullpool`` vectors and write stall. Partition 7 applies the region of
       partition 0 before any partition is enabled and stays disabled, and partition 6
       is applied and left disabled. Every apply must be accepted, and so must the
       enables of partitions 0 to 5. Once ``PART_STATUS[4]`` of partition 0 is set,
       its ``enable`` is cleared. The enable of partition 7 must then be ignored, which
       shows as ``PART_CONTROL[0]`` and ``PART_STATUS.enabled`` clear and
       ``apply_refused`` set, with no ``PSLVERR``, and its doorbell must fetch and admit
       nothing. The enable of partition 6 must be accepted with ``apply_refused``
       clear. Once the writes resume and partition 0 has retired what it admitted, the
       enable of partition 7 must be accepted and every descriptor of it must complete,
       an enable of partition 0 must now be refused, and after partition 7 is disabled
       and drained the enable of partition 0 must be accepted and every descriptor must
       complete as the model gives. It passed with 747 checks.
   * - ``modemask``
     - Partition 0 publishes five descriptors. Once two of its records are written and a
       context is in flight, it applies a new ``SCHEDULE`` with engine mask 0x2, weight 9
       and quota 2, and publishes up to ten while the apply is pending. After seven
       records it applies its first ``SCHEDULE`` again the same way and publishes the
       rest. Each apply must still be pending when ``PART_STATUS`` is first read after
       it. The active settings must change in one cycle with no context of the partition
       open, no descriptor of the partition may be admitted from the apply write to that
       cycle, and other partitions must write records meanwhile. Between the two applies
       every engine load of partition 0 must go to engine 1, and no read may be issued
       while the partition has two counted. The partition must have loaded more than one
       engine before the first apply, and must load and claim between the applies. In
       ``make test-top-modes`` it passed with 745 checks (31 CPU-seconds). The first apply
       copied about 1,200 cycles after its write, while the other partitions wrote seven
       records, and partition 0 then made five loads, all on engine 1, with at most two
       reads counted.
   * - ``modereserve``
     - The ``fullpool`` write stall with partition 7 idle, until the only free buffers
       are those kept for reserves. A ``SCHEDULE`` of partition 7 with reserve 10 must
       be refused (the reserves would add up to 17). Reserve 7 and quota 8 must be
       accepted, and partition 7 then publishes its ring. Until the free buffers cover
       what every partition lacks of the new reserves, a partition may take a buffer only
       below its previous reserve, and a first beat that may bind by the previous
       reserves must not wait more than 32 cycles. From then on a partition may issue a
       read only while it has fewer than its quota and fewer than 16 less the reserves of
       the others counted, and a first beat that may bind by the new reserves must not
       wait more than 32 cycles. In ``make test-top-modes`` it passed with 738 checks (35
       CPU-seconds). The raise was applied with 14 buffers held and took effect 7,710
       cycles later with eight free. Three binds were judged before it and 75 claims
       after it.
   * - ``moderings``
     - Partition 1 runs with a completion ring of one record and a descriptor ring of
       two entries. It publishes three descriptors at a time and is disabled as soon as
       the third is admitted, with a context in flight. Each other partition publishes
       three more descriptors at every disable, and must write records before the
       partition is enabled again. The partition must drain what it admitted,
       with ``RING_CONSUMER`` and ``CPL_PRODUCER`` kept. Both ring bases are then moved,
       and the old rings are filled with a malformed descriptor and a marker word.
       In the second gap the partition applies a region of contexts 64 to 71, which no
       partition uses, and in the third its own region again. The next three
       descriptors are published while it is disabled, and for 2,000 cycles nothing may
       be fetched or admitted. Every record must come from the ring in use, the marker
       of each ring left behind must stay, and every record must match the model.
       In ``make test-top-modes`` it passed with 765 checks (28 CPU-seconds). Each disable
       found two contexts in flight, and the other partitions wrote 15, 4 and 15 records in the three gaps.
   * - ``modepause``
     - Partition 2 publishes four descriptors and applies a ``SCHEDULE`` with weight 3
       once a record is written and a context is in flight. Its ``enable`` is cleared
       while the apply is pending, and it publishes up to eight. The apply must finish,
       accepted and copied in one cycle with no context open, and the partition must stay
       disabled and fetch and admit nothing for 4,000 cycles. After the enable it
       applies its first ``SCHEDULE`` again with a context in flight, the block is
       quiesced while that apply is pending, and the rest is published. For 4,000 cycles
       nothing may be fetched or admitted, and ``STATUS.idle`` must be set. Contexts that
       the quiesce parks keep the apply pending, so it must finish, under the same rules,
       once the quiesce is cleared. In ``make test-top-modes`` it passed with 738 checks
       (33 CPU-seconds). The first apply copied about 8,600 cycles after the disable. Under the quiesce the block went idle with contexts of
       partition 2 still parked and its apply pending, and the apply copied once the
       quiesce was cleared.
   * - ``regionshrink``
     - The ``fullpool`` vectors. Partition 0 (contexts 0 to 7) publishes six descriptors
       and partition 1 (contexts 8 to 15) four. Once partition 0 has completed its six,
       partition 1 publishes four more, and partition 0 clears ``enable``, drains,
       applies a region of three contexts and is enabled again. Its next admission must
       take context 0. After partition 0 has admitted four more descriptors it applies
       its region of eight again with ``enable`` set, and the apply waits for the
       contexts still in flight. Admission must go on at position 1. A ring model in the
       testbench follows every host admission and retirement of every partition and
       checks its context against the region and the rule of the interface
       specification (section Shadow settings and apply), and every record is checked
       against the model as in the other runs. It passed with 747 checks (32 CPU-seconds),
       following 96 host admissions and retirements with one restart of partition 0's
       ring. With the completion unit's restart taken out on a copy, partition 0 stopped
       at six records and the run failed 6 of 703 checks.
   * - ``chanfault``
     - Eight partitions, each reading seven pages on its own channel with
       ``CHAN_TIMEOUT`` at 8,192 cycles (about five senses). Channel 0 drops the last of
       its second read, channel 1 stops in its second read and sends the rest after the
       timeout, channel 2 never answers its second read and stops in its fifth, channel
       3 sends an extra last in its second read, channel 5 ends the low transfer of a
       soft sense early and channel 6 returns a wrong tag. Channel 4 gets 40 stray beats
       once its first three records are written, with the rest of its ring published
       only then, and later repeats a finished transfer under its stale tag. Channel 7
       is clean. Every read that the channel model finds outstanding or presented at a
       fault must complete as channel error at its step, with the record fields that
       the model gives for that read, and every other record, on every channel, must
       equal the model's. ``CHANNEL_FAULT[c]`` must equal the faults and dropped runs
       that the channel model predicts, no port may hold its ready low for a beat that
       it must drop, ``SAFE_IRQ_STATUS[3]`` must be set after the
       faults and clear before them, and both must clear. The channel request rule is
       checked as in every other run. On the design with request tags it passed with
       518 checks in 45,800 cycles (38 CPU-seconds) while the rule was not yet judged,
       and again with the rule judged by tags (518 checks, 57 CPU-seconds, no request
       hit) on a build without coverage. The 11 reads that the faults ended completed as channel errors at
       their model steps (10 at step 0, the soft sense at step 8), every other record
       matched the model, and ``CHANNEL_FAULT`` read 2, 3, 2, 3, 2, 2, 2 and 0 for
       channels 0 to 7, as the channel model predicted. The test was not run on the
       design before request tags.
   * - ``chanzero``
     - Three partitions each read five pages on their own channel, with ``CHAN_TIMEOUT``
       written to 0 before any read. Channel 0 never answers its second read, channel 1
       sends an extra last in its second read, and channel 2 is clean. For 20,000 cycles
       of silence after the silent request, ``CHANNEL_FAULT[0]`` must stay 0, partition 0
       may write no record past the silent read and ``STATUS.idle`` must stay clear, while
       the framing fault on channel 1 is counted as usual. ``CHAN_TIMEOUT`` is then
       written with 4,096, far below the running count, and the timeout must be counted
       within 32 cycles of the write. It was counted 4 cycles after the write, and the
       silent read completed as channel error at step 0.
   * - ``chanrewrite``
     - One partition reads six pages on channel 0 with ``CHAN_TIMEOUT`` at 8,192, and its
       second and fourth reads are never answered. 4,096 cycles into the first silence the
       limit is raised to 12,288. No timeout may be counted at the old limit, and the
       timeout must be counted 12,288 to 12,321 cycles into the silence. 3,000 cycles into
       the second silence the limit is lowered to 1,000 and set back to 8,192 in the next
       write, and the timeout must be counted within 32 cycles of the lowering write.
       ``ENGINE_CYCLES`` is compared with the model's count. The raised timeout was
       counted 12,292 cycles into the silence and the lowered one 8 cycles after its
       write.
   * - ``chanwait``
     - The ``fullpool`` run with ``CHAN_TIMEOUT`` written to 4,096 right after the
       doorbells. The pool is filled by the same steps as in ``fullpool``, because any
       other step before the doorbells changes the traffic, and in one such variant channel
       2 never held a first beat. AXI writes are stalled until every channel has held a
       first beat at its ready for 64 cycles with all 16 buffers held, and then for 12,288
       cycles more, in which no record may be written. Because the timer holds while a
       beat of the oldest live read waits for its buffer, no read may time out, so
       ``CHANNEL_FAULT`` must read 0 on every channel under the stall, as the channel model
       predicts, and every channel must have held a first beat for longer than
       ``CHAN_TIMEOUT``. Every record must then equal the model's, and the quota and bind
       checks of the pool tests apply. Each channel held a first beat for 13,931 to 17,669
       cycles.
   * - ``chansaturate``
     - One partition reads three pages on channel 3 with ``CHAN_TIMEOUT`` at 8,192. The
       channel model then sends 65,534 stray beats whose tags alternate, so that each beat
       is a run of dropped beats of its own. ``CHANNEL_FAULT[3]`` must read 65,534 and the
       channel model's count of runs must agree. ``SAFE_IRQ_STATUS[3]`` must be set, and
       ``irq_o`` must stay low with every enable clear or only bits 0 to 2 enabled, rise
       when bit 3 is enabled and fall when bit 3 is cleared. The fourth page then stops
       after 300 beats and sends its next beat in the cycle of its timeout
       (``FaultStopTimeout``), so that the timeout and a dropped beat add two in one cycle
       from 65,534. The counter must read 65,535, ``irq_o`` must rise again, and the read
       must complete as channel error at step 0. Five more stray beats must leave the
       counter at 65,535, and the other channels must read 0. After a write clears the
       counter, the last two pages must read as the model gives, with no fault counted.
       The beat lies in the timeout cycle by the channel model's timer. A port that took
       the timeout a cycle later would take the beat as data and finish the read, which
       fails the record check, while one that took it a cycle earlier would count the two
       faults in two cycles, which the counter cannot tell apart.
   * - ``chanmemerr``
     - One partition with no retries reads five pages of the damaged die 1 on channel 5,
       each to the soft step. Double errors are held in every word of the channel's merge
       plane from the last beat of the low transfer of the second and fourth reads to the
       end of their high transfers, and the high transfer of the fourth read is cut short
       (a last flag at beat 600). The second read must complete as memory error at step 8
       without a sector, as the model gives for a merge-plane error, and the fourth as
       channel error at step 8, because the merge-plane error gives way to the channel
       error. ``ECC_UNCORRECTABLE[8]`` must rise during each of the two reads,
       ``FIRST_ERROR`` must name source 8 and ``SAFE_IRQ_STATUS`` must hold bits 2 and 3.
       The count rose to 1 and then to 2, and the framing fault also ended the fifth read,
       which completed as channel error at step 8 as the model's record for that read
       gives. With the record of the fourth read's soft sense changed to memory error in a
       copy of the vectors, the run failed that one check (113 of 114 passed).
   * - ``bchlimit``
     - Pages with BCH errors planted in the stored codeword, so that every decode that
       converges hands exactly these errors to the BCH decoder. One set of eight lies at the
       ends of the data, metadata and parity fields and on a boundary of the 64-bit
       syndrome beats (BCH bits 0, 63, 64, 16,383, 16,384, 16,511, 16,512 and 16,631), and
       another in and around the last, partial beat of the BCH word and at a 32-bit
       boundary of the Chien search. Each set is read at step 0 from a good die and at the
       soft step from a damaged die, and all four pages must complete as OK with a BCH count
       of 8. Nine errors, the first set and one more that the model cannot correct, climb
       every retry and the soft step of a partition whose seven retries lie close to the
       base offset, so that every decode converges and BCH fails at every step, and every
       retry of a partition without the soft step. Both must complete as uncorrectable at
       step 9 with the raw read.
   * - ``ldpclimit``
     - Decodes that end at the iteration limit (code chapter, section Early stop). At a
       hard and soft limit of 1, an error-free page converges in iteration 1, a page
       converges in the extension layers and reports 2, and two pages fail at step 0 and
       converge in the extension of the soft step. At a hard limit of 6, pages converge in
       iteration 6, in the extension (7), or fail in the extension and go to the raw step.
       The corrected-count threshold of the refresh equals the LDPC count of the extension
       page, so that page must ask for a refresh and a page with one bit fewer must not.
       At limits of 63, a dead page fails both decodes and goes to the raw step, and the
       page of ``dv/tests/cases/late_page.txt`` (found with ``write_top_vectors.py
       late-search``) converges in the extension, in iteration 64. The iteration field of
       the record holds at 63 (interface specification, section Completion ring), as
       the model's field does, and the test expects 63.
   * - ``ladderlimit``
     - A partition with seven retries and the soft step, whose last retry offset is the
       threshold of a worn die. A page of a damaged die fails every retry and passes at the
       soft step, and a page of the worn die passes at retry step 7. The step threshold of
       the refresh is 8, so only the first asks for a refresh. A partition with seven
       retries, no soft step and rings of one entry (``RING_SIZE`` and ``CPL_SIZE`` 0)
       reads a dead page at the largest value of every address field (channel 7, die 7,
       block 4,095, page 1,023, codeword 7, tag 0xFFFF) through every retry to the raw
       step, and two good pages whose sectors start at 0x02000FF0, across a 4 KiB
       boundary, and at 0xFFFFE7F0. Dead pages go from step 0 through the soft step to the
       raw step in one partition and from step 0 straight to the raw step in another. Two
       erased pages of a damaged die, whose step-0 reads have 29 and 30 zero bits, are read
       with an erased threshold of 29. The first must complete as erased and the second
       as uncorrectable at step 9.

       On the design as it lands ``bchlimit`` passed with 117 checks (27 CPU-seconds),
       ``ldpclimit`` with 135 (28 CPU-seconds) and ``ladderlimit`` with 141 (36 CPU-seconds)
       in ``make test-top``, which passed with 15,244 checks in all in the last ``.ci/run``. Every record, sector,
       read sequence and counter equalled the model's, and the iteration field of the page
       that converges in iteration 64 at limit 63 read 63. With the expected iterations of
       the extension page at limit 6, the offset of one soft read and one ``ENGINE_CYCLES``
       count changed in a copy of the ``ldpclimit`` vectors, the run failed exactly those
       three checks.
   * - ``refreshfull``
     - Twenty reads of one partition on twenty blocks, each with at least one bit corrected
       by LDPC and a corrected-count threshold of 1, so that every read asks for a refresh
       and the queue of 16 entries overflows. Nothing is popped during the run. Afterwards
       ``REFRESH_COUNT`` must read 16, ``REFRESH_DROPPED`` 4 and ``SCRUB_IRQ_STATUS`` must
       have both the queued and the dropped bit. Each of the 16 entries must be a block of
       the model's, none twice, with the corrected reason, and the queue must then be
       empty. ``irq_o`` must rise for the dropped bit with its enable alone and fall when
       the bit is cleared. Which four requests are dropped depends on the order in which
       the reads finish, so the entries are compared as a set. It passed with 228 checks (15
       CPU-seconds) in the same run. With one of the model's twenty blocks left out of a
       copy of the vectors, it failed on ``REFRESH_DROPPED`` and on the entry of that block.
   * - ``auditapb``
     - The ``refreshfull`` vectors, which leave the refresh queue full with four requests
       dropped. With the block idle, one bit of a word of engine 1's code table and two bits
       of word 100 of each completion slot RAM are flipped, and the SRAM scrubber finds them.
       ``FIRST_ERROR`` must name the finish slot RAM (source 58, word 100) and keep it after
       the open slot RAM (source 57) fails too, and ``ECC_CORRECTED`` of the table must read
       1. With the scrubber off, 34 unmapped addresses across the three windows (gaps between
       registers, partition and patrol blocks past the eighth, ``RAM_PASSES[103]`` and the
       counters past the last source) must answer a read and a write of all ones with
       ``PSLVERR``. So must 29 writes whose strobes are not all ones, in every window and on
       W1C, write-clear and action registers (``REFRESH_POP``, ``TABLE_DATA``,
       ``TABLE_CONTROL``, ``PART_CONTROL``, ``FIRST_ERROR``). Neither kind may change any of
       the 334 registers that the test reads before and after, or send a table word to an
       engine. Transfers with each ``PPROT`` bit set must behave as with zero, and 16
       transfers back to back across the windows, with an unmapped read and a partial-strobe
       write among them, must each return their own data and error with ``PSEL`` held high.
       Every read-write field of the global, scrub and safety windows and of a spare
       partition is written with ones and must read back with its reserved bits zero. A
       ``TABLE_DATA`` write while the table is loaded and the engines are idle must reach no
       engine. An apply of all-zero settings must be refused and set ``IRQ_STATUS[21]``, and
       the enable that follows must be ignored. ``SAFE_IRQ_STATUS[2]`` must raise ``irq_o``
       with its own enable bit only, each W1C write must clear only its bits, and a write must
       clear ``FIRST_ERROR`` and each counter. The refresh queue is then drained against the
       model as in ``refreshfull``. It first found ``IRQ_ENABLE`` written with ones reading
       0x003FFFFF, where its fields are 0x0030FFFF, and the reserved bits are now kept at
       zero. On the design as it lands it passed with 390 checks (20 CPU-seconds) in
       ``make test-top``. Every unmapped address and partial-strobe write got ``PSLVERR``
       and changed none of the 334 registers.
   * - ``auditreset``
     - The ``random2`` vectors with every interrupt enable and ``CONTROL.scrub`` set and
       patrol and LUT shadow settings written. Once four records are written and a refresh
       request is queued, the block and its models are reset while a sector write or a
       channel transfer is open. A read of ``IRQ_ENABLE`` started two cycles into the reset
       must wait and then complete without ``PSLVERR`` and read 0, between 2 and 16 cycles
       after ``rst_ni`` rises. Every register whose reset value the interface specification
       gives must then hold it: ``CONTROL``, the table bits of ``STATUS``, the three interrupt
       status and enable pairs, the refresh queue, every ring index, ``PART_CONTROL``,
       ``PART_STATUS`` and every shadow register, with the LUT defaults. ``irq_o`` must be
       low. An enable after an accepted apply but before the table load, and an enable
       without an apply since the reset, must both be ignored with ``apply_refused`` set.
       The full run follows against the model, with the refresh queue drained as in the
       random runs. A ``TABLE_CONTROL.unload`` written while a transfer is open before the
       reset must be ignored. Once the block is idle after the run, an unload must clear
       ``table_loaded``, an enable must then be ignored, and after a reload it must be
       accepted. Throughout, no valid output and no ``irq_o`` may be high in reset or before
       the second edge after ``rst_ni`` rises, and the k-th request of every channel port
       since the last reset must carry tag k mod 8. It passed with 508 checks (40
       CPU-seconds). The reset fell with 26 of the 32 records written and a transfer of
       channel 6 under way.
   * - ``auditscrub``
     - An idle block with ``CONTROL.scrub`` set. At ``SCRUB_PERIOD`` 15, 3, 1 and 0,
       ``RAM_PASSES`` of each of the nine scrubbed instances must grow by the elapsed cycles
       divided by its words times ``SCRUB_PERIOD + 1``, within one pass, over at least
       20,000 cycles, and no other instance may count a pass. With ``CONTROL.scrub`` clear no
       instance may count a pass. With ``SCRUB_LIMIT`` at 6,000, above the 4,864-cycle pass
       of a code table at period 15, no RAM may be late. At 3,000 exactly the four code tables
       (instances 47, 61, 75 and 89) must be set in ``RAM_LATE`` with
       ``SCRUB_IRQ_STATUS[2]``, which must raise ``irq_o`` with its own enable bit only.
       With ``SCRUB_LIMIT`` at 0 the flags must clear bit by bit and stay clear for 20,000
       cycles. It passes with 544 checks (107 CPU-seconds). At ``SCRUB_PERIOD`` 0 the
       32-word prefetch RAM passed 638 times in 20,412 cycles, where 637.9 are due, and
       every other count at every period was within one pass. The late flags named
       exactly the four code tables. Before scrub reads could follow each other in
       consecutive cycles, every RAM passed at the pace of period 1 at period 0 (318
       passes of the prefetch RAM).

Requirements and their tests
----------------------------

The table lists what the interface specification and the customer's requirements ask a
test to check, and where it is checked. It was drawn up from the specification, the test
plan and the testbenches, without the RTL. The last column gives what no test checks
yet.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Requirement
     - Checked by
     - Not checked
   * - Bring-up, clearing sweep without transfers, table load
     - every ``test-top`` test
     -
   * - Descriptor fetch format and ring order, ``RING_CONSUMER``
     - AXI memory model in every top-level run, ``test-regs``
     -
   * - Malformed descriptor completes in order with status descriptor error
     - ``random1`` to ``random3`` (channel 9, unaligned destination, codeword index 8
       to 15), ``test-ladder``
     -
   * - Sector bursts, strobes, 256-byte boundary, record after every response of its
       sector
     - AXI memory model in every top-level run, ``ladderlimit`` (sectors at 0x02000FF0
       and 0xFFFFE7F0)
     -
   * - Record fields and phase for every status
     - every top-level run against the model (bus error records of ``random1`` to
       ``random3`` at the soft step with the refresh flag), ``test-cpl``
     -
   * - Ladder steps, erased threshold, raw step, refresh flag
     - ``mix1`` to ``mix3``, ``nine``, ``erased``, ``erasedretry``, ``dead``,
       ``ladderlimit`` (every retry, the raw step from retry 7, the soft step and step 0,
       each read's kind and offset), ``test-ladder``, ``model-test``
     -
   * - Iteration limit and extension layers, BCH correction of 8 bits and failure at 9
     - ``ldpclimit`` (limits 1, 6 and 63), ``bchlimit`` (errors at the ends of the BCH
       word), ``nine``, ``test-ldpc``, ``test-bch``
     - The iteration field of a convergence in iteration 64 at limit 63, which the
       interface specification leaves open (``ldpclimit`` expects the model's 63)
   * - Channel errors and the transfer after them
     - ``erased`` (hard reads, a failed centre and a failed low transfer of a soft
       sense), ``test-chan``
     -
   * - Framing faults, timeouts, request tags, dropped beats, the reads they end,
       ``CHAN_TIMEOUT``, ``CHANNEL_FAULT``, ``SAFE_IRQ_STATUS[3]``
     - ``chanfault``, ``chanzero`` (``CHAN_TIMEOUT`` of 0), ``chanrewrite`` (a new value
       while a timer counts), ``chanwait`` (reads that wait for a buffer past the timeout),
       ``chansaturate`` (saturation of ``CHANNEL_FAULT``, a timeout and a dropped beat in
       one cycle at its limit, ``irq_o`` from bit 3), ``chanmemerr`` (a merge-plane memory
       error and a framing fault on one read),
       ``test-chan``, ``test-safe``, ``test-regs`` (``CHAN_TIMEOUT``), channel model
       self-test in ``test-top-models``
     - At the top level, a timeout whose read then waits with the pool full for the buffer
       of its verdict alone. A silent read in the ``fullpool`` traffic did so on a build
       without coverage (16 of 16 buffers held at its timeout), but on a build with
       coverage its request was not accepted before the end of the stall, so no test
       relies on it
   * - Two requests per channel, next request after the first beat of the final transfer
     - request check in every top-level run, ``random1`` (channel model's ready held
       high), ``test-chan``
     -
   * - Bus error on a sector write
     - ``random1`` to ``random3``, ``test-cpl``
     -
   * - Error on a descriptor fetch or a record write, clear while enabled
     - ``test-regs``, ``test-cpl``, ``fetcherror`` (admitted contexts retire in the
       error state), ``recorderror``, ``test-upset-doubles`` (prefetch RAM)
     -
   * - Full completion ring stops only its partition
     - ``ringfull``, ``test-cpl``
     -
   * - Register access, ``PSLVERR``, reset values, shadow settings, apply and enable
       rules
     - ``test-regs``, ``test-scrub``, ``test-safe``, ``mix1`` to ``mix3`` (apply under
       traffic), ``random3`` (``enable`` cleared under traffic), ``waitdisable``
       (``enable`` cleared while a transfer waits, and the region check and ring
       registers of a disabled partition with contexts in flight), ``enableoverlap``
       (enable refused over a disabled partition with contexts in flight), ``modemask``
       (apply with contexts in flight), ``modepause`` (apply pending across a disable
       and a quiesce), ``moderings`` (ring bases and region moved between repeated
       disables, one-record completion ring),
       ``regionshrink`` and ``test-cpl`` (a region shrunk below the ring position and
       grown again, a region shrunk to exactly the ring position and grown after a wrap,
       and a drained partition's region moved onto the region of another drained
       partition and back), ``test-ladder`` (``region_apply``, ``region_move``,
       ``region_edge``, ``region_wrap``), ``make formal`` (``ring``, contexts inside their
       regions, one owner at a time and retired in admission order under every apply and
       enable the rules allow, at 2 partitions and 7 contexts, and the same properties
       bound into ``test-ladder``), ``auditapb`` (unmapped addresses and partial strobes in
       all three windows, ``PPROT``, back-to-back transfers, reserved bits, an apply of zero
       settings refused and the enable after it ignored), ``auditreset`` (every stated
       reset value after a reset in mid-traffic, enables ignored before the table load and
       without an apply since reset)
     - The enable of the same cycle as another partition's apply check, which one APB
       master cannot place on purpose. A weight change is applied in ``modemask``, but
       the shares that follow it are not judged there. At the top level, the apply refusals
       for a zero soft limit with the soft step, for the patrol budget bounds and for a
       region past context 119, applies of several partitions pending at once, and
       ``RANK``, which no top-level test reads. A register read in the cycle in which its
       value changes is checked in the unit tests only
   * - Interrupts and ``irq_o``
     - ``test-regs``, ``test-safe``, ``test-scrub``, ``test-upset``,
       ``test-upset-doubles``, ``recorderror``, ``fetcherror``, ``random1`` to
       ``random3`` (``SCRUB_IRQ_STATUS`` at ``irq_o``), ``bchlimit``, ``ldpclimit`` and
       ``ladderlimit`` (record bits of ``IRQ_STATUS`` at ``irq_o``), ``auditscrub``
       (``SCRUB_IRQ_STATUS[2]``), ``auditapb`` (``SAFE_IRQ_STATUS[2]``, W1C of single bits),
       ``auditreset`` (enables clear after reset), ``chansaturate`` (``SAFE_IRQ_STATUS[3]``
       at ``irq_o``)
     - A status event in the cycle of its clearing write, which one APB master cannot place
       on purpose (unit tests only)
   * - Quotas, reserves, engine masks, valid matchings
     - ``test-llr``, ``test-match``, ``make formal``, invariant checker, ``quota``,
       ``isolation``, ``fullpool``, ``softquota``, ``modemask`` (mask and quota changed
       under traffic), ``modereserve`` (reserve raised with every buffer held)
     -
   * - Code table reload, ``PSLVERR`` while an engine holds a codeword
     - ``tablereload``, ``tablequiesce``, ``test-regs``, ``test-upset-doubles``,
       ``auditapb`` (``TABLE_DATA`` ignored with the table loaded and the engines idle),
       ``auditreset`` (unload ignored while busy and accepted while idle)
     -
   * - SECDED and TMR events, counters, first error
     - ``test-upset``, ``test-upset-doubles``, ``test-safe``, unit upset cases, ``auditapb``
       (first error kept while a later one arrives, a write clears it and each counter, a
       partial-strobe write clears none)
     - At the top level, the lowest bank of the lowest source when several RAMs fail in one
       cycle, two banks that fail in one cycle, and counter saturation (all three in
       ``test-safe`` only), and the count of a stale double error of a completion slot in
       every scrub pass
   * - Patrol walk, budget, result counters, refresh queue, SRAM scrub passes
     - ``test-scrub``, ``scrub-playback``, ``random1`` to ``random3`` (refresh requests
       of host reads), ``refreshfull`` (a full queue, dropped requests and
       ``SCRUB_IRQ_STATUS[1]`` at ``irq_o``), ``auditscrub`` (scrub pace at ``SCRUB_PERIOD``
       0, 1, 3 and 15, no pass with ``CONTROL.scrub`` clear, ``SCRUB_LIMIT``, ``RAM_LATE``)
     - At the top level, ``PATROL_POSITION`` and ``PATROL_BALANCE``, a patrol region applied
       while the walk is outside it, saturation of ``REFRESH_DROPPED`` and the wrap of
       ``RAM_PASSES``
   * - Reset: quiet ports, reset in each AXI phase and soft-sense point, access in the
       first cycle after
     - ``quiet_in_reset`` in every run, ``reset``, ``resetsoft``, ``test-regs``,
       ``auditreset`` (a read started in reset, the reset values of every window, valid
       outputs and ``irq_o`` up to the second edge, request tags from 0)
     - The reset values that the interface specification does not give: ``ENGINE_CYCLES``,
       ``TABLE_INDEX``, ``SCRUB_PERIOD``, ``SCRUB_LIMIT``, the ring bases and sizes, the
       safety and patrol counters, ``FIRST_ERROR`` and ``RAM_LATE``
   * - Quiesce, reset of the block alone, resume, idle held by a waiting record
     - ``quiesce``, ``mix1`` to ``mix3``, ``quiescefull``, ``waitquiesce``, ``waitreset``,
       ``quiescegap`` (quiesce while an issued read waits to be presented)
     -
   * - One completion per descriptor, in order
     - invariant checker and record checks of every top-level run
     -
   * - ``ENGINE_CYCLES``
     - ``isolation`` (shares), ``stallsoft`` (growth), every ``test-top`` run from one
       reset against the model's count
     - A read while a decode runs, which must include the cycles that decode has spent
   * - Throughput, isolation and matching targets
     - ``throughput``, ``isolation``, ``test-match``, ``match-top``
     -

Throughput judging
------------------

The throughput target counts corrected user bits, 16,384 for every sector written.
``make throughput`` judges each run after start-up, from the first completion record
at the AXI port to the last. It counts the sectors after the first, at 16,384 bits
each, over the cycles between the two records. The figure from the first doorbell is
printed beside it and is not judged.

Records leave in order within a partition, while sector writes leave as their decodes
end. Every partition's descriptors are spread over all eight channels, and on each
channel a partition's first read waits behind the first reads of the others, so the
last partition delivers its first record about 35,000 cycles after reset. Until then
the engines run at full load and most decoded sectors wait for their records. In both
playback runs only 11 records leave in the first 24,585 cycles, while the engines end
72 and 67 host decodes, and from then on about 30 to 55 decoded sectors wait for their
records at any time. The span of ``make throughput`` ends with its last record, so it
contains both this fill and the drain that balances it.

A budget window closes in mid-run, with the fill or the drain but rarely both, so
``make scrub-playback`` judges each window in sector data instead. A window is judged
from the later of the first record and its opening edge to the earlier of its closing
edge and the end of streaming, which is the last host read of the first channel to run
out. After that, not every channel streams, which the target's conditions require. The
window's figure is its sector write beats, counted in the cycle of their burst's write
address at 16,384 user bits per 129 beats, over those cycles, and it must reach 47 bits
per cycle. A window that lies wholly after the
end of streaming is printed as not judged. The run also prints every window's records
from the first record and its whole-run figures after start-up and from the first
doorbell, none of them judged. ``make throughput`` prints its sector data on the same
rule beside its judged figure.

The breakdown below comes from the bins of 8,192 cycles that both runs print. Engine
cycles are taken from each engine's busy output and the context of its job, and a
decode counts in the bin of its usage report.

.. list-table:: Host and patrol load in budget window 0
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - ``throughput8``
     - ``scrub``
     - ``scrub``, 64 reads per channel
   * - Records, and host decodes ended
     - 192 and 192
     - 159 and 214
     - 162 and 215
   * - Engine cycles with host, patrol and no decode
     - 83.9%, 0% and 16.1%
     - 86.1%, 6.5% and 7.5%
     - 86.0%, 6.6% and 7.5%
   * - Engine cycles without a decode in each of bins 1 to 5
     - 0.1%
     - 0.1% to 0.7%
     - 0.1% to 0.7%
   * - Records in bins 1 and 2, and host decodes ended
     - 9 and 64
     - 10 and 62
     - 15 and 61
   * - Patrol decodes and bookings
     - none
     - 22 and 28
     - 22 and 28

Window 0 therefore holds the same fill as ``make throughput``, which also starts at the
first record, and patrol does not starve playback in it. Patrol took 6.5% of its engine
cycles, where eight budgets of 8,192 cycles allow 25%, and the engines stood idle in
0.1% to 0.7% of the cycles of each of bins 1 to 7. Each of partitions 0 to 6 books at
most two steps from a fresh budget, because a hard step books 6,784 cycles and returns
most of them only when its decode ends. In the longer run, whose window 1 streams
throughout with the carried balance, patrol took 10.7% of that window's engine cycles.

Of the figures below, only the sector data of the ``scrub`` windows is judged by the
rule above, and ``throughput8`` is judged in records.

.. list-table:: Window figures in corrected user bits per cycle
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run and window
     - Records from the first record
     - Sector data
     - Make target
   * - ``throughput8``, whole run
     - 62.1
     - 63.1
     - ``make throughput``
   * - ``scrub``, window 0
     - 45.0
     - 59.7
     - ``make scrub-playback``
   * - ``scrub``, window 1
     - 61.1
     - not judged, streaming ended at cycle 64,929
     - ``make scrub-playback``
   * - ``scrub`` at 64 reads per channel, windows 0, 1 and 2
     - 45.9, 60.0 and 53.0
     - 59.9, 56.5 and 60.4
     - outside ``make test``

Invariants inside the block
---------------------------

Every build of the top-level testbench binds two modules into ``pgh_top``. The
invariant checker (``dv/top/pgh_invariant_checker.sv``) watches the unit boundaries
and checks the rules below. It is part of every top-level build, so it runs in
``test-top``, ``throughput``, ``isolation``, ``scrub-playback``, ``test-upset``,
``match-top`` and the coverage run. It is written from
the interface specification and the engine scheduling chapter, and it keeps its own
state of every buffer and descriptor. Each rule is a concurrent assertion whose failure
prints an ``INVARIANT`` line and adds to a violation count. The testbench turns that
count into a failed check at the end of every run (``finish_checks``) and before its
result line, so a violation fails the test.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule
   * - ``ClaimWithinQuota``, ``QuotaHeldAtBoundary``
     - A partition claims a read at issue (``claim_valid``) only while it has fewer
       claims than the quota of its active settings, it never has more, and it never
       holds more buffers than claims. The counts are the checker's own, from claims,
       dropped claims, binds and releases, not the buffer unit's ``claimed_o`` and
       ``held_o``.
   * - ``CancelUnboundClaim``
     - A dropped claim (``cancel_valid``) belongs to a partition that has a claim
       without a buffer.
   * - ``BindFreeBuffer``, ``BindClaimedRead``
     - A bind (``bind_valid``) names a buffer that is free, that is, never bound since
       reset or released since its last bind, for a partition that has a claim without
       a buffer.
   * - ``VerdictOnReservedBuffer``
     - A decode verdict on the ready port names a buffer that its partition has
       bound and that is neither ready nor loading.
   * - ``ReleaseOnce``
     - A release verdict (``release_valid``) names a buffer that is bound and has no
       decode verdict, so a buffer is never released twice, never by both paths and
       never without a bind. The other release is the engine's acceptance of the
       last column of the buffer's load. Either release ends the claim of the read.
   * - ``LoadRequested``
     - A load command names a buffer with a decode verdict and no earlier load, and its
       job carries the partition, context and step of that verdict.
   * - ``LoadMasked``
     - The engine of a load command is in the engine mask of the job's partition.
   * - ``LoadEngineFree``
     - No load command goes to an engine while an earlier command for it has not
       started its load.
   * - ``LoadStartCommanded``, ``LoadEndCommanded``
     - An engine starts and ends a load only for a load command, in command order.
   * - ``RecordInOrder``
     - Every completion record written on the AXI port belongs to the oldest descriptor
       of its partition that the ladder admitted and that has no record yet. Its tag and
       destination must match, except for a record with status memory error whose tag
       and destination are zero (an unreadable admission slot), and it must sit in the
       next slot of the completion ring. A record whose write response is an error
       stays open, because the block writes it again after the clear.

At the end of every run in which each descriptor completed, the testbench also checks
that no admitted descriptor lacks its record and that no read is still claimed, bound
or not. At the end of every run but ``scrub-playback``, finished or not, it also checks
that every request that a sequencer accepted has had its verdict, either a decode
verdict on the ready port or a release verdict. A release verdict names only its
buffer, so the check counts releases apart, and on a failure it lists the reads without
a decode verdict with their channel, address and request cycle. The
buffer check is left out of ``scrub-playback``, because patrol reads keep their
buffers busy after the last host record. Descriptors and buffers are forgotten at
every reset of the block, since a reset drops parked contexts. The checker does not
check that an engine's ``input_free_o`` was high when it was granted, because the
matcher samples it at the start of a slot and the command leaves up to 12 cycles later.

Before the buffer was bound at the first beat, when the checker followed one
reservation per read, it ran in ``smoke``, ``quota``, ``mix1``, ``dead``, ``erased``,
``memerr``, ``nine``, ``quiesce``, ``random1``, ``ringfull``, ``stallsoft`` and
``throughput8``, each of which passed with no violation and with nothing left open at
its end (``throughput8`` checked 192 reservations, loads and records, and gave 62.7
bits per cycle after start-up as before). The other ``test-top`` tests, ``throughput1``
and the long runs have not yet run with it. The claim and bind rules have not yet run
in a top-level test.

``make test-invariant-checker`` (``dv/top/tb_pgh_invariant_checker.sv``) drives the
checker alone, without the block, on the current rules. It first runs legal reads:
two decoded reads of a partition at its quota of 2 and a third after their loads end,
a failed read released by its verdict, a buffer bound again after that release, a lost
read whose claim is dropped, a load of a partition masked to engines 0 and 1, and two
records written in descriptor order. Then it runs one deliberate test fault per case,
each from reset. The testbench samples
each rule's condition at the edges where the assertions sample, and a case passes only
if exactly the expected rules fire and the checker's violation count grows by the
number of failed rule samples. The legal reads must fire no rule and leave no claim
and no descriptor without its record open. ``QuotaHeldAtBoundary`` fires in every cycle in which the checker's counts stay
wrong, until the next reset. Its build and run took 55 CPU-seconds without coverage (``make test-invariant-checker COVERAGE=0``), the run itself well under one. Run on
copies of the checker with ``ClaimWithinQuota`` compared one claim too late and with
``BindClaimedRead`` removed, it failed three of its cases.

.. list-table:: Deliberate test faults of ``test-invariant-checker``
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Fired
   * - A third claim by partition 0, whose quota is 2
     - ``ClaimWithinQuota``, ``QuotaHeldAtBoundary``
   * - A dropped claim by a partition that has no claim
     - ``CancelUnboundClaim``, ``QuotaHeldAtBoundary``
   * - A dropped claim after its read has bound a buffer
     - ``CancelUnboundClaim``, ``QuotaHeldAtBoundary``
   * - A bind by a partition that has no claim
     - ``BindClaimedRead``, ``QuotaHeldAtBoundary``
   * - A second bind for one claim
     - ``BindClaimedRead``, ``QuotaHeldAtBoundary``
   * - A bind of a buffer that another partition holds bound
     - ``BindFreeBuffer``
   * - A bind of a buffer that has a decode verdict
     - ``BindFreeBuffer``
   * - A release of a buffer never bound
     - ``ReleaseOnce``
   * - A second release of one buffer
     - ``ReleaseOnce``
   * - A release of a buffer that has a decode verdict
     - ``ReleaseOnce``
   * - A decode verdict on a buffer never bound
     - ``VerdictOnReservedBuffer``
   * - A decode verdict that names another partition than the bind
     - ``VerdictOnReservedBuffer``
   * - A load command with another context than the verdict
     - ``LoadRequested``
   * - A load command to engine 3 for a partition masked to engines 0 and 1
     - ``LoadMasked``
   * - A second load command to an engine before its first load started
     - ``LoadEngineFree``
   * - A load start without a load command
     - ``LoadStartCommanded``
   * - A load end without a load command
     - ``LoadEndCommanded``
   * - A record of the second admitted descriptor before the first
     - ``RecordInOrder``
   * - A record two slots past the next one of its ring
     - ``RecordInOrder``

Matching at the top level
-------------------------

``make match-top`` builds the top-level testbench again with a monitor bound to the
matcher core (``dv/match_top/pgh_match_monitor.sv``), which writes every decision slot
with its requests, values, start channel and accepts. The scenarios ``throughput8``,
``random1``, ``mix1`` and ``isolation_mask`` run side by side, each must pass its own
checks, and ``model/judge_top_matching.py`` then checks every slot against the model
and judges the slots with a request against SciPy. ``dv/match_top/count_wraps.py``
counts the slots whose passing chain crosses the wrap of the channel ring.

The engines are busy most of the time, so a slot with a request usually sees one free
engine and has one possible pair. ``isolation_mask`` was added because it keeps seven
partitions backlogged through its 240,000-cycle measurement while partition 0 is
masked to engines 0 and 1, and it gives the most slots with a request of the four. Slots with two
possible pairs stay rare, because two engines rarely free within one slot. The 98%
target is therefore judged on random matrices by ``test-match``.

.. list-table:: Last ``make match-top``
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - Slots with a request at maximum size (SciPy)
     - 1,272 of 1,272 (100%): 186 in ``throughput8``, 73 in ``random1``, 124 in
       ``mix1`` and 889 in ``isolation_mask``
   * - Slots with two possible pairs
     - 27, all at maximum size (11 of them in ``isolation_mask``), and none with more
   * - Slots checked against the model, and grants of requested pairs only
     - 51,959 of 51,959, of which 50,687 had no request
   * - Passes across the wrap of the ring
     - 2 slots (one in ``mix1``, one in ``isolation_mask``), one of them over a channel
       that did not request the engine
   * - CPU time
     - 13.2 minutes for the four simulations, 8.5 of them in ``isolation_mask``

Upset campaign
--------------

The upset campaign runs in the top-level testbench while every channel streams and
every engine decodes. Scenario ``upset<seed>`` of ``model/write_top_vectors.py`` gives
eight partitions, each of which stops its hard step after eight iterations and has no
retry. Descriptor ``n`` belongs to partition ``n mod 8`` and reads channel
``(n + n / 32) mod 8``, so every round of eight descriptors reads each channel once and
a partition stays on one channel for four rounds. After the first two rounds, seven
descriptors in eight read a die of a slow class (noise spread 780), fail the hard step
and go to a soft step at offset 0 that converges in about five iterations. The rest
read a good die and pass the hard step. Soft reads therefore come from every partition
and on every channel, which the merge planes and plane 1 of the codeword buffers need,
because only soft reads write them. Every record and sector is checked against the model as it retires, so a trial
that corrupts data fails there.

The first two rounds read good dies only. A BCH decoder takes slot 1 of its sector
buffer (its second 129 words) only while slot 0 is busy, and the BCH arbiter gives
decoder 1 a sector only while decoder 0 is busy or not ready. The scattered good reads
of later rounds seldom bring three or four sectors to the decoders at once, so slot 1 of
decoder 1 is rarely written. The sixteen hard decodes at the start reach the decoders
together and fill both slots of both, while the trials on the sector buffers, which
start with the traffic, wait for a read.

A read binds the lowest free codeword buffer at the first beat of its data, so buffer
``b`` is written only while ``b`` others are held. The long hard step and the soft step
keep the engines behind the channels, so reads wait for an engine with their buffers
bound and the pool stays close to full. Every partition has a quota of 4 and a reserve
of 1, so it can hold three buffers while it senses its next page, and the reserves
leave eight buffers to be shared.

The rings hold eight descriptors, so that the testbench publishes only a few ahead of
the completions. The reads of one partition on one channel wait in one ladder queue,
and the link between two of them is read when the first is issued. A queue link is
read only when its queue holds two reads. Once the last trial has ended, the testbench
publishes no more descriptors and the run ends when the published ones have completed.
Traffic that runs out before the last trial ends is a failure.

At build time ``dv/top/list_upset_targets.py`` elaborates ``pgh_top`` with
``verilator --json-only`` and lists every ``pgh_tmr_reg`` and every RAM array, each
with its TMR or RAM source. The script takes the source numbers from the tables of
TMR and RAM sources in the interface specification, not from the RTL, and adds for
each array the outcome of an uncorrectable error and whether the array is scrubbed,
from ``model/pgh_model/upset.py``. The testbench reads that list and changes stored
bits by hierarchical name (``dv/top/tb_upset_dpi.cpp``). Only ``copy_q`` of
``pgh_tmr_copy``, ``d_i`` of ``pgh_tmr_reg`` and ``words_q`` of the two array modules
are made public, for reading through VPI, in ``dv/top/tb_upset_public.vlt``, and the
flips are written through the writers that ``dv/top/pgh_upset_*_writer*.sv`` bind into the
copy and array modules. The writer of a two-port array also reports the word that the
array reads at the next rising edge. The product itself has no injection switch. A flip
is made at a falling clock edge, so it is seen by the next rising edge. Every count is
read over APB from the safety window.

The register trials run beside the RAM trials. A register trial checks only the TMR
counters and ``SAFE_IRQ_STATUS[0]``, and a RAM trial only the RAM counters and
``SAFE_IRQ_STATUS[2:1]``, so an event that one kind of trial causes in the other's
counters is still found by the next check of those counters.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Trial
     - What must hold
   * - Flip of one copy
     - One bit of one copy of a register drawn at random from the full list, with the
       copy index taken in turn. The three copies agree after the next rising edge,
       ``TMR_COUNT`` of the register's own source reads 1 and the other 14 read 0.
       Three trials in four first wait up to 128 cycles for a cycle in which the
       register's input ``d_i`` differs from its copies, which is the cycle of a
       transition. When the register stays still, another is drawn, up to eight in all,
       because many registers change rarely. Every fourth trial is made at a random
       cycle on the register first drawn. A flip is counted as a
       transition when the voted value changes on the edge after it. At least 10% of
       the flips of a run must be, and every copy index must be flipped.
   * - Flip after reset
     - One copy of a random register is flipped in the first cycle after the
       synchronized reset ends (the cycle after the second rising edge that follows
       ``rst_ni``), with the same checks once the block is brought up.
   * - Single-bit errors
     - With ``CONTROL.scrub`` set and ``SCRUB_PERIOD`` at 15, every array gets one
       flipped bit in one random word. Each RAM source takes its arrays one at a time
       and all sources run at once, so an array that waits for rare traffic holds back
       only the arrays of its own source. Plane 1 of a codeword buffer goes before plane
       0. A write that cleans the word gets a new error at the next falling edge, so
       that the next read of the word counts. In a scrubbed RAM a word written back
       with its old value keeps it, and its source must count within 131,072 cycles,
       the pass bound of "SRAM scrub schedule". The word must then be written back
       within 64 cycles of the count, except in a code table, which is allowed 20,000
       cycles because it writes back only in a cycle without a table read. Every other
       array must count within 100,000 cycles (``+upset_window``). Codeword
       buffer ``b`` is bound only while ``b`` others are held, and its plane 1 is
       written only by soft reads. An error in a buffer is therefore held past that window until an
       engine load of the buffer that reads the plane (a soft load for plane 1),
       commanded after the error was put in, has ended, or for at most 400,000 cycles
       (``+upset_plane_window``). It is judged then, and a trial that no such load has
       read fails. An error in a BCH sector buffer is held past the window in the same
       way until a read of the array meets it, or for at most 400,000 cycles
       (``+upset_read_window``), and a trial that no read has met fails. The reads are
       seen at the read port of the array, which the array's writer reports at each
       falling edge, and a read in the cycle of a write of the word takes the old word,
       as the wrapper promises. A word that is written before any read gets its error
       again, as in every array that is not scrubbed, so the write neither ends the
       trial nor draws a new one. An error that no read has met when a trial ends is
       removed and printed as removed afterwards. Counts are read
       every 8 cycles (``+upset_poll``), and a source's count is judged and cleared 64
       cycles after its error is removed. When the last array is done, every
       ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` must read 0 and
       ``SAFE_IRQ_STATUS[2:1]`` must read 01. The data is checked by the records and
       sectors.
   * - Double-bit errors
     - One array of each RAM kind (instances that differ only by index form a kind)
       gets two flipped bits in the first segment of every word, put in again after
       every write, with ``CONTROL.scrub`` clear so that only functional reads find them. The array
       is drawn from the members whose sampled words a write changes within 20,000
       cycles, so that reads follow while the errors are held. The source must count
       within 100,000 cycles and no other source may count. ``SAFE_IRQ_STATUS[2]`` and
       ``irq_o`` must be set, ``FIRST_ERROR`` must name the source, and
       ``FIRST_ERROR_ADDRESS`` must give the bank of the array and a word within it.
       The effect must follow the rule of the RAM source table (below).

In the double-bit trials the testbench publishes the descriptors itself. While a trial
waits for its count, every partition has at most two published descriptors without a
record. After the count no descriptor is published until every published one has its
record, which must happen within 300,000 cycles. Each record with status memory error
is therefore judged by the rule of exactly one trial, and such a record outside a trial
whose rule allows it fails. When the trial has drained, no source other than the failed
one may have counted, and ``IRQ_STATUS``, ``SAFE_IRQ_STATUS`` and ``irq_o`` must be
clear once the testbench has cleared the status bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule (``model/pgh_model/upset.py``)
     - What the testbench checks and does
   * - Memory error
     - At least one record with status memory error follows, with the descriptor's
       tag and destination, zero counts and no line of the sector written. This holds
       for the hard-decision buffers too. Over the run, these records must not
       outnumber the uncorrectable errors counted in these kinds.
   * - Memory error, completion slots written at admission (source 57)
     - As above, but the record carries zero tag and destination, and the sector is
       either not written at all or written in full and equal to the model.
   * - Memory error, BCH sector buffer (sources 55 and 56)
     - As above, but the sector is either not written at all or written in full.
   * - Lost queue link
     - No record with status memory error, and every published descriptor completes.
   * - Descriptor prefetch
     - At least one partition enters its error state, its bit of ``IRQ_STATUS`` is set
       and no record has status memory error. The testbench waits until
       ``PART_STATUS`` shows no context in flight, checks that ``RING_CONSUMER`` kept
       its value, takes the descriptors from ``CPL_PRODUCER`` up to ``RING_CONSUMER``
       as dropped, clears the error (again, up to four writes, while a fetch is
       outstanding) and publishes them again behind the published ones. Every
       descriptor must then complete with exactly one record equal to the model.
   * - Code table
     - ``STATUS.table_fault`` and ``IRQ_STATUS[20]`` are set and ``table_loaded`` is
       clear, and the codeword that used the table completes with status memory
       error. The testbench waits for ``STATUS.engines_idle`` and loads the table
       again. None of these writes may be answered with ``PSLVERR``, and afterwards
       ``table_loaded`` is set and ``table_fault`` clear. Later codewords decode
       normally.

The two late cases come from the RAM source table and are chosen by source number in
the testbench, because the target list gives one outcome for every memory error.

Each trial reads the counters before its flip and expects them at zero, so an event
that no flip caused also fails. Each trial and each array must start before the last
descriptor completes. The seed of a run chooses its vectors and, through
``+verilator+seed``, the registers, copies, bits, words and arrays that the testbench
draws. The AXI memory and NAND channel models seed ``$urandom`` with fixed values at
time 0, which would start the testbench's process from the same random state on every
seed. The upset run therefore reseeds that process with ``process::self().srandom``
from the run's seed before the flip after reset, and prints the seed it used. Verilator
applies the last ``+verilator+seed`` argument while ``$value$plusargs`` returns the
first, so ``upset_run_seed`` in ``dv/top/tb_upset_dpi.cpp`` reads it from the command
line through VPI. The models keep their own stream. The plusarg ``+upset_kinds``
takes a comma-separated list of ``registers``, ``singles`` and ``doubles``, and
``arrays`` stands for the last two and ``all`` (the default) for all three. The flip after reset is made and checked in every run. With
``+upset_shards=2``, the arrays of each RAM source alternate between the two seeds, and
the first array goes to the first seed on every other source, so that the slow planes
are shared out as well.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Runs
   * - ``test-upset``
     - Part of ``make test``. Seeds 1 and 2 side by side, 256 descriptors each, with
       100 register flips, the flip after reset and the single-bit trials of half of
       the arrays (``+upset_kinds=registers,singles``, ``+upset_shards=2``), so that
       each of the 103 arrays is covered once. Failures of the known issues named in
       ``UPSET_KNOWN_ISSUES`` print a ``KNOWN ISSUE`` line and a closing count instead
       of failing the run. The list is empty. It held ``upper_buffers``, the single-bit
       trials of codeword buffers 8 to 15, until the trials on the codeword buffers were
       held open for a load of their plane.
   * - ``upset-full``
     - Seeds 3 to 10, 512 descriptors and 250 register flips each, every array and
       kind in every seed. Not part of ``make test``.
   * - ``test-upset-doubles``
     - Part of ``make test``. The double-bit trials alone on seeds 1 and 2 side by
       side, on the vectors of ``test-upset``, with the 15 kinds shared out between
       them (``+upset_shards=2``), so that each kind is tried once. Failures of the
       known issues named in ``UPSET_DOUBLE_KNOWN_ISSUES`` (none at present) print a
       ``KNOWN ISSUE`` line instead of failing.
   * - ``upset-doubles-full``
     - The double-bit trials alone on seeds 3 to 6, 512 descriptors each, every kind in
       every seed. Not part of ``make test``. Seed 2 of ``test-upset-doubles`` used
       about 180 descriptors for its eight kinds, so 320 would not last for all 15.

The last ``make test-upset`` passed with 7,681 checks and an empty known-issue list, on
the design as it lands with 643 TMR registers and 103 arrays, with each run drawing its
trials from its own seed. Its two simulations took 54 and 65 CPU-seconds side by side
(104,000 and 134,000 cycles), and the make took 80 seconds of wall time. The results are
below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Result
   * - Register flips (200, and 2 after reset)
     - every one counted once in its own source and nowhere else, 66 and 69 of 100 met
       a transition in seeds 1 and 2, and each copy was flipped 33 or 34 times
   * - Single-bit errors counted in their own source only, data unchanged
     - 103 of 103 arrays, half of them within 3,900 cycles and 90% within 34,700
   * - Arrays that depend on soft reads
     - the merge planes within 22,400 to 41,400 cycles, plane 1 of the codeword
       buffers within 25,700 to 67,000 cycles, the last being buffer 10. No trial was
       held past its 100,000-cycle window
   * - BCH sector buffers
     - decoder 0 in word 255 (seed 1) and decoder 1 in word 105 (seed 2), each met by
       one read and counted within 4,350 cycles
   * - Hard-decision banks
     - within 2,800 to 5,900 cycles
   * - Scrubbed words written back
     - every one within its limit
   * - Traffic
     - ran until the last trial ended, with 140 and 130 of 256 descriptors left
       unpublished. Every codeword buffer took 4 to 23 loads over a run, of them 1 to
       12 soft loads

The last ``make upset-full`` ran seeds 3 to 10 two at a time, each seed drawing its own
trials, on the traffic that starts with two rounds of good dies. It took 2,273
CPU-seconds and 35 minutes of wall time on a machine shared with other jobs, and it
ended with 82,872 checks passed and 0 failed. The results are below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Result
   * - Register flips (250 per seed)
     - every one counted once in its own source and nowhere else, 50% to 61% met a
       transition
   * - Single-bit errors
     - 103 of 103 arrays on every seed, half of them within 3,900 cycles and 90% within
       37,500
   * - Codeword buffers
     - every trial counted. One, on plane 1 of buffer 6 (seed 9), was held past its
       window for a soft load and counted after 122,000 cycles. Every buffer took at
       least one soft load on every seed
   * - BCH sector buffers
     - every trial was met by a read and counted within 3,932 to 4,320 cycles. Of the
       16 errors, 13 lay in slot 1, among them words 197, 251, 224, 156 and 140 of
       decoder 1 on seeds 3, 4, 5, 8 and 10
   * - Double-bit errors
     - 15 of 15 kinds on every seed

On the earlier traffic, whose first two rounds read slow dies like the rest, the same
run failed the trial on the sector buffer of decoder 1 on seeds 3, 4, 5, 8 and 10, which
counted no corrected error within 100,000 cycles. Each of those errors was put in once
and never written over, and every one lay in slot 1 of decoder 1. With the trial held
for a read on that traffic, seeds 3 and 4 counted after 225,339 and 387,801 cycles, the
second close to the bound of 400,000.

The last ``make test-upset-doubles``, on the traffic that starts with two rounds of good
dies, passed with 2,416 checks and 0 failed. Seed 1 counted its 7 kinds and seed 2 its
8, in 79 and 120 CPU-seconds side by side (2 minutes 46 seconds of wall time). Seed 2
drew the code table of engine 1, which was loaded again after its fault. The last
``make upset-doubles-full`` on the same traffic passed with 9,547 checks and 0 failed,
every seed counting 15 of 15 kinds, in 746 CPU-seconds with two seeds at a time.

An earlier ``make test-upset-doubles`` run on the traffic that the trials were written
for, before ``test-upset`` moved to soft reads with four-entry rings, passed with 2,563
checks and two known issues, since fixed (``double_finish``, a rule that the interface
specification now states, and ``double_admission``, fixed in the completion unit). It
took 9.9 CPU-minutes on a machine shared with other jobs, 4.8 for seed 1 (325,000
cycles) and 5.1 for seed 2 (334,000 cycles), not counting the build, the vectors and the
target list. Every kind counted, the final checks of both runs passed, and each trial
gave the results below. ``upset-doubles-full`` has not been run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Kind (seed, member drawn)
     - Result
   * - Descriptor prefetch (1)
     - partitions 0 and 1 entered their error state and dropped one descriptor each.
       ``RING_CONSUMER`` kept its value, the error cleared, and the dropped
       descriptors completed equal to the model after they were published again
   * - Ladder queue links (2)
     - counted after 3,264 cycles, no record with status memory error, no context lost
   * - Ladder descriptor words (1), APP memory (1, engine 2 bank 1), check summaries
       (1, engine 2), input buffer (1, engine 1 half 0 bank 1), edge queue (1, engine
       1), edge signs (2, engine 0), hard decisions (2, engine 2 half 0 bank 1), merge
       plane (2, channel 0)
     - counted, one record with status memory error, the descriptor's tag and
       destination, zero counts and no sector. The merge plane counted only after
       17,080 cycles, because the probe saw no write to a sampled word of any merge
       plane within 20,000 cycles and drew channel 0 at random
   * - BCH sector buffer (2, decoder 0)
     - counted after 204 cycles, one record with status memory error and no sector
   * - Code table (2, engine 3)
     - counted after 12 cycles, ``table_fault`` set, one record with status memory
       error, reload without ``PSLVERR``, later codewords normal
   * - Completion slots written at finish (1)
     - the record has status memory error, and its sector was written in full, equal to
       the model, which the rule of the RAM source table now allows
   * - Completion slots written at admission (2)
     - the record had status memory error but carried the descriptor's tag (0x2012)
       and destination, not zero. The completion unit now zeroes both once the sector
       lookup has found the word unreadable (``test-cpl``)
   * - Codeword buffer plane (2)
     - buffer 0, plane 0 counted 12 errors after 1,200 cycles, one record with status
       memory error and no sector

On the merged design, the traffic in which a partition moved to the next channel every
round failed seed 2. Its first trial held double errors in the ladder queue links for
100,000 cycles without a count, because no link was ever read. The two published
descriptors of a partition read different channels, so no ladder queue held two reads.
That trial used up 111 of the 160 descriptors, and the hard-decision and code table
trials then ran with one descriptor left and with none. The design was not at fault.
A partition now stays on one channel for four rounds (above).

The last ``make test-upset-doubles``, on the present traffic and the merged design,
passed with 2,427 checks, and each of the 15 kinds counted and was judged by its rule.
Seed 1 took the descriptor prefetch, APP memory, check summaries, input buffer, edge
queue, completion slots written at finish and ladder descriptor words (994 checks,
165,000 cycles, 501 CPU-seconds). Seed 2 took the queue links, BCH sector buffer, edge
signs, hard decisions (engine 0, half 0, bank 1), code table (engine 0), merge plane
(channel 5), completion slots written at admission and codeword buffer (buffer 4, plane
0) (1,433 checks, 225,000 cycles, 690 CPU-seconds). Both ran side by side on a machine
loaded with other jobs. The queue links counted after 28,400 cycles with no record with
status memory error and no context lost, the code table was loaded again without
``PSLVERR``, and every other kind gave one record with status memory error. An earlier
run of seed 2 on the first 160 of these descriptors judged the same kinds alike but
failed one check, because its last trial used up the traffic, so the vectors now hold
256.

Each trial waits until every published descriptor has its record, which took 14,000 to
27,000 cycles after the count. This drain, not the held errors, sets the length of the
run.

Soak runs
---------

CI runs the random and mixed scenarios on seeds 1 to 3 only. ``make -j2 soak COVERAGE=0``
runs ``random4`` to ``random20`` and the mixed seeds from 4 to 24 that the vector writer
accepts, one run per make goal and outside ``make test``, and you set ``SIM_SEED`` to draw
another initial state (logs in ``build/top/runs_soak_seed<SIM_SEED>``). The writer refuses
mixed seeds 6, 8, 14, 18, 20 and 22 because some ladder step ends no read on them. On the
design as it lands the 32 runs passed with 9,028 checks and none failed, at ``SIM_SEED`` 1
(795 CPU-seconds) and at ``SIM_SEED`` 3 (821 CPU-seconds). ``make upset-full
UPSET_FULL_SEEDS="11 12 13 14" COVERAGE=0`` and the same with seeds 15 and 16 passed with
63,808 checks (1,413 CPU-seconds), with every register flip counted and single and double
errors counted in every array and kind on each seed. The CI vectors of ``random1`` to
``mix3`` also passed at ``SIM_SEED`` 2 to 6. So did ``random21`` to ``random40``, the ten
mixed seeds from 25 to 40 that the writer accepts, and the new vectors run from the
testbench command line under the test names that add behaviour (``random1`` with 64
descriptors, ``random2`` and ``mix1``). Under ``random3`` the vectors of seed 5 failed one
check at cycle 30,624 (partition 1 moved ``RING_CONSUMER`` from 3 to 4 during the hold with
no fetch presented). In each of the 23 passing ``random3`` runs the settle read already
counted the fetch that waited at the release, and in this one it read 3, 16 cycles after
the release, so the data of that fetch arrived later. ``RING_CONSUMER`` counts a
descriptor once its data has arrived (interface specification, section
Descriptor ring), so the testbench takes its reference value too early. At ``SIM_SEED`` 2
the settle read also came 16 cycles after the release, but the data had arrived and the
run passed, and at ``SIM_SEED`` 3 it failed again. The 23 cases of ``make test-top`` that read the
``smoke``, ``quota``, ``dead``, ``erased``, ``reset``, ``stall``, ``ringfull``,
``chanfault``, ``fullpool`` and ``softquota`` vectors were run on those vectors written
with seeds 2 and 3, and the error, table and quiesce-gap cases on the vectors of seeds 4
to 8. All passed except three whose set-up is tuned to the vectors of seed 1.
``modemask`` (both seeds) and ``modepause`` (seed 2) found the partition already drained when they applied,
so the apply completed at once as section Shadow settings and apply of the interface
specification requires. ``fetcherror`` on seed 8 saw the fetch error before either
fetched descriptor was admitted, which section AXI4 manager allows. The design is not at
fault in any of them, and no seed was added to ``make test-top``.

Mutants
-------

The mutant table holds one-line RTL faults. Rows M01 to M48 were drawn with ``shuf`` by
``dv/mutants/draw.py`` from each unit's own files once the unit's tests passed. Half
of them change a control operator (comparison, logical operator, constant bit) and
half a datapath operator (arithmetic, bitwise, shift). Rows M49 to M57 were not drawn.
They were written by hand on the lines of the newer rules: the quota and reserve
checks of the buffer pool, the cancel of the claim of a read lost to a descriptor
error, the binding of a buffer at the first beat and its rotating channel order, and
the matcher's capped partitions, backlog test, long decodes and credit cap. Several of
them drop a condition or hold a value, which no operator of ``draw.py`` does, so their
class only says whether they hit control or data. A comment line above them marks
them in the table, and every reader of the table skips comment lines. These are
deliberate test bugs:
``dv/mutants/run.sh`` applies each to a copy of the repository and runs the unit's
test there, and a mutant counts as killed only when its test fails, which includes a
failure reported by the testbench's cycle watchdog. A mutant that does not build or
that runs into the wall-clock limit is not killed. Equivalent mutants are listed with
their reasons in ``dv/mutants/waivers.tsv``. A row leaves the table only when its line
is gone, and a row whose line moved or whose signal was renamed follows it. Rows that
left: three matcher rows whose lines the deficit rules replaced, a safety-unit row
on the bound of the first-error loop, which became an argmax tree, and three rows on the
APB front ends of the safety and scrub units, which the shared APB target replaced. The
target's own rows are drawn from its file with ``draw.py safe <count> --file
rtl/pgh_apb_target.sv`` and run with ``test-safe``. Its lines hold no datapath operator, so
all three are control rows. The channel wrap in
the matcher core lost a second subtraction that no caller reaches. Its row, which had
survived on that line because the full-size core wraps by truncation, now points at
the remaining subtraction, and the three-channel core run kills it.

Probe of the newest logic
~~~~~~~~~~~~~~~~~~~~~~~~~

The newest rules were probed with 20 deliberate test faults written by hand: the restart
of an empty admission ring that lies past its region (``rtl/pgh_ladder_admit.sv``,
admit in the table), the restart of the retire head and the check that a slot was
opened by the retiring partition (``rtl/pgh_cpl_retire.sv``, retire), with the owner
kept in the slot flags (``rtl/pgh_cpl.sv``, cpl), and the scrub step taken by a
functional read of the word at the scrub position (``rtl/pgh_ram_sweep.sv``, sweep).
Each fault changes one line and was applied to its own copy of the repository, never to
the product, and run against the unit test of its block (``make test-ladder``, ``make
test-cpl``, ``make test-common``). A fault that the unit test missed was also run
against the top-level cases aimed at its rule, with ``make test-top
TOP_TESTS="regionshrink enableoverlap"`` and ``TOP_TESTS="moderings modemask"`` for the
rings and ``make scrub-playback`` for the sweep. These faults are not rows of the mutant
table, and their line numbers are those of the RTL that was probed.

.. list-table:: Faults of the newest logic
   :header-rows: 1
   :widths: 6 14 36 44

   * - Fault
     - Line
     - Change
     - Caught by
   * - P01
     - admit 70
     - ``count == '0`` inverted
     - ``test-ladder`` ``region_apply`` (assertion ``AdmitWithinRegion``)
   * - P02
     - admit 71
     - ``>=`` to ``>`` on the tail
     - Missed by ``test-ladder`` and the four top-level cases. Caught by ``region_edge``
       (assertion ``AdmitWithinRegion``)
   * - P03
     - admit 72
     - Head kept instead of restarted
     - ``region_apply`` (assertion ``RetireInRingOrder``)
   * - P04
     - admit 81
     - Request count taken from ``ring_q``
     - Equivalent
   * - P05
     - admit 115
     - Admitted context from the tail in ``ring_q``
     - Missed by ``test-ladder`` and the four top-level cases. Caught by ``region_edge``
       (context outside the region)
   * - P06
     - admit 171
     - ``ring_d`` starts from ``ring_q``
     - ``region_apply`` (assertion ``RetireInRingOrder``)
   * - P07
     - admit 179
     - Head advanced from ``ring_q``
     - Equivalent
   * - P08
     - retire 80
     - ``>=`` to ``>`` on the head
     - Missed by ``test-cpl`` and the four top-level cases. Caught by the shrink to exactly
       the head (no record written)
   * - P09
     - retire 80
     - Head restarted at ``region_size_i - 1``
     - ``test-cpl`` random traffic (wrong record)
   * - P10
     - retire 85
     - Owner ``==`` to ``!=``
     - ``test-cpl`` random traffic (cycle watchdog, no record written)
   * - P11
     - retire 86
     - ``head_owned`` dropped
     - ``test-cpl`` region move (record for a slot of another partition)
   * - P12
     - retire 121
     - Restarted head not stored
     - ``test-cpl`` region shrink (assertion ``HeadRestartWhenIdle``)
   * - P13
     - retire 151
     - Head advanced from ``retire_q.head``
     - Equivalent
   * - P14
     - cpl 490
     - Owner stored as partition 0
     - ``test-cpl`` random traffic (partitions never drain)
   * - P15
     - sweep 87
     - ``step`` to ``scrub_step_i``
     - Missed by ``test-common`` and ``scrub-playback``. Caught by the waiting step case
   * - P16
     - sweep 88
     - ``!state_q.scrub_read`` dropped
     - Missed by ``test-common`` and ``scrub-playback``. Caught by the second step after a
       scrub read
   * - P17
     - sweep 88
     - ``!state_q.read_step`` dropped
     - Missed by ``test-common`` and ``scrub-playback``. Caught by the second step after a
       functional read
   * - P18
     - sweep 89
     - ``!capture`` dropped
     - ``test-common`` pointer read beside a write-back (assertion ``SweepStepRead``)
   * - P19
     - sweep 100
     - ``!read_step_take`` dropped
     - ``test-common`` steps taken by functional reads (pointer off)
   * - P20
     - sweep 164
     - ``read_step`` dropped from the pass
     - ``test-common`` steps taken by functional reads (no pass)

Three faults are equivalent, and each survived its unit test (P04 and P07 with the new
ladder cases too). The restart changes only the head and tail of a ring, never its
count, so the request of P04 reads the same count from either copy. A partition retires
a context only while its ring holds one (the assertion ``RetireNeedsContext``), and an
empty ring is the only one that the restart changes, so P07 advances the same head. For
P13, the register head differs from the restarted head only in the cycle after an apply,
and only in ``RetireIdle`` (the assertion ``HeadRestartWhenIdle``). The walk from there
to ``RetireWait`` takes four cycles, and the region of a partition cannot change while
it retires a slot, because the apply waits until the partition has no context in flight.

The faults that were missed point at three gaps in the tests. No apply shrank a region
to exactly the ring position or the head. The ladder testbench paused admission for one
cycle after the apply had taken the new settings, which the register file does not do,
and it posted the next descriptors only after the apply, so that no admission met the
first cycle of a new region. No scrub step came in the cycle after another step, and none
waited behind a read of another word while the read port stayed busy. The new cases are
written from the rules of the interface specification:

* The ladder testbench posts the next descriptors while admission is paused and resumes
  admission in the cycle that takes the new settings. ``region_edge`` shrinks a region to
  exactly the ring position with a descriptor waiting, and ``region_wrap`` grows a region
  after its ring wrapped to the first context.
* ``test-cpl`` runs its shrink case a second time, with the region shrunk to exactly the
  head and grown after a wrap.
* ``test-common`` gives two steps in a row beside a reread of the word that the first step
  checked, which is no longer the word at the scrub position, and a step that waits
  behind a read of another word and must be taken by the next read of the word at the
  scrub position while the read port stays busy.

Coverage
--------

Coverage is taken from the simulations of ``make test`` themselves. Every Verilator
testbench is built with ``--coverage-line`` and ``--coverage-user``, and every simulation
writes a coverage file of its own to ``build/coverage/data``, named after its top-level
test or its make target. ``make coverage-report`` merges the files with
``verilator_coverage``, and ``dv/coverage_report.py`` prints the figures of every file in
``rtl/pgh_top.f``, the total, and the count of every cover point. ``make coverage``
removes the data folder, runs every simulation of ``make test`` and then the report. CI
runs the report once after its tests. ``COVERAGE=0`` builds and runs without coverage,
but changing it does not rebuild a testbench, so remove the build folder first.

Verilator places a line point on every block of procedural statements and on every
case item, and a branch point on each arm of an ``if`` (the ``else`` arm included,
whether or not it is written) and of a ``?:`` in procedural code. Continuous
assignments carry no point, so the line figure counts the lines of procedural blocks.
A source line is covered when a block that contains it ran, and a branch when its arm
was taken, in any instance of any testbench. Packages of types and constants have no
points.

A cover point of the test plan is a ``cover property`` or a covergroup coverpoint in a
testbench whose name begins with ``cp_``. Verilator writes the two differently, as
follows.

.. list-table:: Cover points in a Verilator coverage file
   :header-rows: 1
   :widths: 20 16 24 40

   * - Source
     - Type (``t``)
     - Page (``page``)
     - Name
   * - ``cover property``, only with ``--coverage-user``
     - ``user``
     - ``v_user/<module>``
     - the label in ``o``, the instance path and label in ``h``
   * - covergroup bin, with or without the option
     - ``covergroup``
     - ``v_covergroup/<covergroup>``
     - the bin in ``bin``, and ``<covergroup>.<coverpoint>.<bin>`` in ``h``, with no
       instance path

Ignore and illegal bins carry a ``bin_type`` field and are not cover points, and a cross
bin carries a ``cross`` field. The report names a cover property by its label and a bin
as ``<coverpoint>.<bin>``, and adds up each over its instances and testbenches. The test
plan names its points as literals in this chapter, and every literal that begins with
``cp_`` is taken as one. A name can be a cover property, a coverpoint, which needs every
bin, or a single bin.

The report fails the check in the following cases.

* A simulation left an empty coverage file, a simulation of ``make test`` (the list
  ``COVERAGE_RUNS`` in ``dv/coverage.mk``) left none, or the merged file is missing or
  empty. The file of a run is created before the run starts, so a run that ends without
  writing it leaves an empty file.
* A line of the merged file cannot be read.
* An exclusion has no reason or matches no point.
* The total line or branch figure is below 90%.
* A ``cp_`` point was never hit, or the test plan names one that is not in the data.

A file below 90% is marked in the report but does not fail the check. ``make coverage``
also fails when a test fails. Every uncovered point is written to
``build/coverage/uncovered.txt``.

Exclusions
~~~~~~~~~~

Points that no simulation can reach are listed in ``dv/coverage_exclusions.tsv``, one
row per file and line span with its reason. A row can name the lines, the branches or a
single arm (``branch if`` or ``branch else``). The report prints each row with the
number of points it removed, and it prints every excluded point that a simulation
reached anyway, because the reason of that row may no longer hold.

.. list-table:: Excluded points
   :header-rows: 1
   :widths: 40 45 15

   * - Reason
     - Files
     - Points
   * - Functions called only for a localparam or parameter, so they run during
       elaboration
     - ``pgh_secded_enc``, ``pgh_secded_dec``, ``pgh_bch_syndrome``, ``pgh_top``,
       ``pgh_ram_array_1p``, ``pgh_ram_array_1r1w``
     - 67
   * - An ``if`` arm that holds only a ``return``, which Verilator 5.052 never counts.
       The block count less the ``else`` count shows that every such arm was taken
     - ``pgh_ladder_pkg``, ``pgh_match``
     - 6
   * - Lookup replies that always come in the cycle after the grant, and the WLAST
       checker arm that follows a failed ``DataAfterAddress``
     - ``pgh_cpl_retire``, ``pgh_cpl_source``, ``pgh_cpl_writer``
     - 3
   * - Default arms of TMR state registers, which no state written after reset
       selects, and the second subtraction of the engine wrap in the matcher core
     - ``pgh_bch``, ``pgh_bch_output``, ``pgh_ldpc_control``, ``pgh_match_core``
     - 5

Note that the default arms of ``pgh_bch_output`` and ``pgh_ldpc_control`` and the
reply arm of ``pgh_cpl_retire`` are counted in every top-level test, the same number of
times in each (3, 3 and 12). The top-level testbench evaluates the random initial state
before its first reset, so these counts say nothing about the design after reset. The
report lists them as reached excluded points.

Simulations and results
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Simulations that write coverage files
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Runs
   * - Unit testbenches
     - ``test-common``, ``test-ldpc``, ``test-bch``, ``test-match``, ``test-chan``,
       ``test-llr``, ``test-ladder``, ``test-regs``, ``test-scrub``, ``test-safe``,
       ``test-cpl`` and the model self-test of ``test-top``
   * - Top-level tests
     - every test of ``test-top``, ``throughput8`` and ``throughput1``, ``isolation``,
       ``scrub`` of ``scrub-playback``, and ``upset1`` and ``upset2`` of ``test-upset``
   * - No coverage
     - ``test-tmr-netlist`` (a gate netlist in Icarus) and the model tests

The upset runs count the points that their flips reach, because the flips are inputs
that the design must handle. A point that an upset reaches through the TMR vote or the
SECDED logic is therefore counted as covered, and a reached excluded point is listed by
the report as usual.

The figures below are from the last ``make coverage`` of the earlier flow, which built
every testbench a second time and ran the unit testbenches and 16 top-level tests
(``smoke``, ``random1``, ``quota``, ``dead``, ``erased``, ``reset``, ``quiesce``,
``stall``, ``ringfull``, ``nine``, ``erasedretry``, ``resetsoft``, ``stallsoft`` and
``mix1`` to ``mix3``), 35 simulations in all. It passed. Without the exclusions the same
run reached 95.8% of lines (1,467 of 1,531) and 98.6% of branches (1,021 of 1,036). The
flow above runs every one of those simulations and more on the same seeds, on the RTL
of today, and its figures have not been taken yet.

.. list-table:: Last ``make coverage``, after the exclusions
   :header-rows: 1
   :widths: 40 22 22 16

   * - Unit (files)
     - Lines
     - Branches
     - Excluded
   * - Common (``pgh_fifo``, TMR, reset, SECDED and RAM wrappers)
     - 26 of 26
     - 72 of 72
     - 46
   * - Recovery ladder (``pgh_ladder*``)
     - 227 of 227
     - 120 of 120
     - 4
   * - Channel ports (``pgh_chan*``)
     - 58 of 58
     - 44 of 44
     - 0
   * - Codeword buffers (``pgh_llr*``)
     - 90 of 90
     - 44 of 44
     - 0
   * - Matcher (``pgh_match*``)
     - 264 of 264
     - 116 of 117 (99.1%)
     - 3
   * - LDPC engines (``pgh_ldpc*``)
     - 209 of 209
     - 154 of 154
     - 2
   * - BCH decoders (``pgh_bch*``, ``pgh_gf*``)
     - 118 of 118
     - 143 of 144 (99.3%)
     - 13
   * - Completion unit (``pgh_cpl*``)
     - 102 of 102
     - 105 of 105
     - 3
   * - Registers (``pgh_regs*``)
     - 188 of 188
     - 94 of 94
     - 0
   * - Scrub unit (``pgh_scrub*``)
     - 119 of 119
     - 96 of 96
     - 0
   * - Safety unit and APB (``pgh_safe``, ``pgh_apb*``)
     - 63 of 63
     - 32 of 32
     - 0
   * - ``pgh_top``
     - none
     - none
     - 10
   * - Total
     - 1,464 of 1,464 (100.0%)
     - 1,020 of 1,022 (99.8%)
     - 81

``mix3`` passed in the coverage build on seed 1, where it had failed before the retire
stage counted a waiting record as busy. Earlier runs of the normal build also failed
``mix3`` with ``SIM_SEED=2``, where the port rule for reset failed in one cycle (cycle
975,005). That seed now passes ``mix3`` in the coverage build (272 checks, none
failed, 2.2 CPU-minutes). The normal build was not run on it.

Unreached points
~~~~~~~~~~~~~~~~

The last ``make coverage`` left two branches unreached. The first is now reached by
``test-bch``, whose testbench counts the solver results above degree eight, and the
second cannot be reached by any input, so it is excluded with its reason in
``dv/coverage_exclusions.tsv``. ``make coverage`` has not been run again since.

.. list-table:: Unreached branches of the last ``make coverage``
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Behaviour
   * - ``pgh_bch.sv`` line 218, ``else``
     - The solver ends with an error locator of degree above eight, so the sector fails
       without a Chien search. The two cases of ``test-bch`` with locator degrees 15
       and 9 take it
   * - ``pgh_match.sv`` line 247, ``if``
     - The booking of a partition saturates at ``BookingMax``. The booking sums the
       costs of at most three decodes per engine, at most 246,528 with four engines,
       below ``BookingMax`` (262,143)

The run was read for untested behaviour in the safety, scrub, register, completion and
ladder units and in the SECDED and RAM wrapper code, and two cases were added to the
unit testbenches.

The last ``.ci/run`` left one more point unreached, the matcher's rank for a partition
credited at or above its cap (``pgh_match.sv`` lines 358 to 360). These lines can be
reached and are not excluded. A round credits only the partitions that were below their
cap at the previous slot, and a deficit only falls between slots, so a partition takes
these lines only when its cap falls between two slots, that is when its weight is
lowered. The round then leaves the deficit where it is, as the engine scheduling chapter
describes. In the block a weight changes only by an apply, which waits until the
partition has no context in flight. The partition must therefore drain, apply and hold a
context again within one decision slot, and no top-level test does that. The rules run
of ``test-match``, in the last row below, reaches the lines, and ``test-match`` alone
covers every line and branch of ``pgh_match``, ``pgh_match_core`` and
``pgh_match_argmax`` after the exclusions.

.. list-table:: Cases added for unreached points
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``test-scrub``
     - ``PATROL_READS``, ``PATROL_RETRIED``, ``PATROL_UNCORRECTABLE`` and
       ``PATROL_ERRORS`` of partition 1 are cleared with writes of 0xFFFFFFFF, and every
       counter of partitions 1 and 6 is read back against the model. Before, only
       ``PATROL_CORRECTED`` and ``PATROL_PASSES`` were cleared
   * - ``test-ladder``, ``refresh_error``
     - Two bits of a context's descriptor word are flipped after its last read (step
       9) has issued, so only the address lookup of its refresh request finds the
       error. The read must complete with status memory error and no refresh request,
       with its raw sector already streamed, while a second read of the partition posts
       its own request
   * - ``test-match``, rules run
     - Partition 2 holds 3,872 cycles of credit below its cap of 23,040 when its weight
       drops from 15 to 1 in a slot that ends a round, and it gets the weight back a slot
       later. The new cap is 1,536, so the model keeps the deficit at 3,872 and caps the
       partition, and the RTL must give the same ranks. The vector generator fails when
       the run has no such round

Cover points
~~~~~~~~~~~~

The test plan names the cover points below. Each is a covergroup or a cover property
in a testbench, and its name begins with ``cp_``. A covergroup counts every bin apart,
so each bin must be reached. ``make coverage`` counts them through ``--coverage-user``
from the same builds as the line and branch figures. Bins list only values that a
test can reach, because Verilator ignores ``binsof`` and ``ignore_bins`` in crosses.
The top-level points sit in the two modules bound into ``pgh_top``
(``dv/top/pgh_top_cover.sv`` and the invariant checker) and in the top-level testbench.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 24 44 32

   * - Point
     - Meaning
     - Tests that hit it
   * - ``cp_ladder_steps``, bins ``reached``, ``finished`` (steps 0 to 9) and ``failed`` (steps 0 to 8)
     - A read command of each step left the ladder, a read finished at each step, and a read failed each step below 9 and climbed
     - ``mix1`` to ``mix3`` (every step from 0 to 9 ends some read), ``nine``, ``erasedretry``
   * - ``cp_erased_read``, bins ``hard``, ``retry``, ``soft_sense``
     - A read command for a page that the die model holds erased, at step 0, at a retry step and at the soft step
     - ``erased`` (step 0), ``erasedretry`` (every step)
   * - ``cp_completion_status``, one bin per status 0 to 6
     - A completion record with each status was written on the AXI port
     - ``random1`` (OK, uncorrectable, descriptor error, bus error), ``erased`` (erased, channel error), ``memerr`` (memory error)
   * - ``cp_buffer_take``, bins ``at_quota`` and ``below_reserve`` for partitions 0 to 7
     - A partition claimed the read that brought it to its quota, and bound a buffer while it held fewer than its reserve
     - ``isolation``, ``test-upset`` and ``scrub-playback`` use all eight partitions. The ``test-top`` tests use at most six
   * - ``cp_completion_ring_full``
     - A partition's completion ring held as many unconsumed records as its size
     - ``ringfull``
   * - ``cp_completion_ring_wrap``
     - A record was written to slot 0 of a ring after the first pass
     - ``ringfull``, ``mix1`` to ``mix3``
   * - ``cp_write_stall_slots_held``
     - ``axi_awvalid_o`` waited without ``axi_awready_i`` while a partition held every host context of its region
     - ``stallsoft``, ``stall``
   * - ``cp_apply_under_traffic``, bins ``accepted`` and ``refused``
     - An apply finished with each outcome while another partition had contexts in flight
     - ``mix1`` to ``mix3``
   * - ``cp_soft_reset``, bins ``sense_gap``, ``plane``, ``decode``, ``bch``
     - The testbench reached each reset point of a soft sense and reset the block there
     - ``resetsoft``
   * - ``cp_tmr_flip_transition``, bins for copies a, b and c
     - A flip of each copy index met a transition of its register
     - ``test-upset``
   * - ``cp_bch_result``, bins for 0 to 8 corrected bits and ``nine_or_more``
     - A BCH result equal to the model's with each corrected count, and a failure (nine or more errors)
     - ``test-bch`` (``tb_pgh_bch``), every bin, 6 to 28 times each
   * - ``cp_refresh_queue``, bins ``merged`` and ``dropped``
     - A refresh request merged into a queued block, and one dropped at a full queue, judged by a queue kept in the testbench by the rule of the specification
     - ``test-scrub``, 29 merged and 12 dropped
   * - ``cp_patrol_budget``, bins ``carry_over`` and ``refused_booking``
     - A balance above one budget a few cycles after a window edge (carried balance), and a patrol request refused for its booking as the model expects
     - ``test-scrub``, 14 and 464 times
   * - ``cp_ram_error``, bins ``single_bit`` and ``double_bit`` for narrow and wide one-port and two-port wrappers
     - A corrected and an uncorrectable error reported by each RAM wrapper shape of the RAM bench
     - ``test-common`` (``tb_pgh_ram``), 51 to 1,220 times each
   * - ``cp_match_pass_wrap_unrequested``
     - A grant passed across the wrap of the channel ring, from a channel to a lower one, over a channel that never requested its engine. An adjacent passing chain would stop at that channel
     - ``test-match``, in 18 pass steps of the 53 directed core cases, 18,225 of the 100,000 random ones and 259 of the core of three channels and two engines

The RTL holds one further cover property, ``WritePhaseWaits`` in ``pgh_ldpc_queue``.

The unit counts above are from one run of ``test-bch``, ``test-scrub``,
``test-common`` and ``test-match`` built with ``--coverage-user``. The top-level points
were not yet counted in a coverage run, so their column names the tests written to
reach them, not measured hits. ``cp_buffer_take`` can reach every partition only in the long runs,
which the coverage run must then include.

A passing chain that wraps the channel ring is decided inside ``pgh_match_core``,
whose ports show only requests and accepts. Its cover point therefore sits in
``dv/match/pgh_match_pass_cover.sv``, which the core testbenches of ``test-match`` bind
into the core and which reads the core's passes, receivers and requests. ``make
match-top`` does not bind it, and counts such slots at the top level with
``dv/match_top/count_wraps.py`` (2 in its last run). A double-bit error in each RAM
kind at the top level is reached only by the trials of ``make test-upset-doubles``,
which judge each kind by its rule, so the cover point sits in the RAM bench of
``test-common``.

Gate-level checks
-----------------

Two checks run on the netlists that ``make synth`` leaves in ``build/synth``. They run
outside CI and do not synthesize, so you must run ``make synth`` first, and they fail
when a netlist is missing. The netlist splits every port into bits, so
``syn/gate_unit.py`` places each unit's netlist behind a module with the name and the
ports of its RTL module. That module accepts the parameters that the RTL of the top
sets and ignores them, because the netlist was built with those values.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - What it runs
   * - ``make gate-reset-units``
     - the engine and the 12 units of ``pgh_top`` (``GATE_UNITS``), side by side, from
       X in Icarus Verilog
   * - ``make gate-reset-top``
     - ``pgh_top`` with the netlists of the four engines, from X in Icarus Verilog
   * - ``make gate-reset-top-tied``
     - the netlist of ``pgh_top`` with every engine output held low, from X in Icarus
       Verilog, for a machine without the memory of four engine netlists
   * - ``make gate-flops``
     - chains of SG13G2 flop cells in Verilator against plain registers, 500 cycles
       (every ``gate-top-<unit>`` runs it first)
   * - ``make gate-top-<unit>``
     - the top-level testbench on ``smoke``, with that unit's netlist in place of its
       RTL (``GATE_TOP_TEST=throughput8`` runs that scenario instead)
   * - ``make gate-top-rest``
     - the same test with every unit of ``SYNTH_UNITS_pgh_top`` as a netlist and the
       four engines in RTL
   * - ``make gate-reset``, ``make gate-top``
     - both reset runs, and ``gate-top-<unit>`` for the engine and every unit

Reset from X
~~~~~~~~~~~~

The reset check compiles the netlists with the SG13G2 cell models of the PDK
(``-gno-specify``) and the macro models of ``dv/sram``. No flop or macro word has an
initial value, so every one starts at X. ``syn/gate_reset.py`` writes the testbench.
It holds every input low except the clock and ``rst_ni``, asserts reset for 8 cycles,
and then samples every control output in the middle of each of the next 100 cycles.
Any X or Z fails. The log names each unknown output with its value in the first cycle
it was unknown and the number of cycles it stayed so.

The script lists every output of each unit and of ``pgh_top`` by name, either as
sampled or as excluded with its reason. Only data outputs are excluded, and each is
read only while a sampled output qualifies it: the payload of a handshake (a data word,
header or record beside its valid), the fields of the AXI address channels, the APB
read data and the address and data of a code table write. Everything else is sampled
whole, which includes the framing and error flags, the enables, selects and strobes,
the status flags, the counts, the register settings (``config_o``) and the memory
events (``ram_event_o``). The channel unit's ``write_o`` and ``done_o`` are sampled
whole although they carry data, because they also carry the buffer of each write and
the status of each read. An output in neither list, a listed name that is not an
output, and a unit without a module or without ports fail the generation of the
testbench, so a new port cannot pass unclassified. Only the first BCH decoder is
placed, because both come from the same RTL with the same parameters. The outputs of
each netlist are below.

.. list-table:: Outputs of the reset check
   :header-rows: 1
   :widths: 22 18 14 46

   * - Netlist
     - Sampled outputs
     - Sampled bits
     - Excluded outputs
   * - ``pgh_ldpc``
     - 15
     - 282
     - ``unload_header_o``, ``unload_data_o``, ``result_o``, ``usage_o``
   * - ``pgh_rst_sync``
     - 2
     - 2
     - none
   * - ``pgh_apb_split``
     - 3
     - 5
     - ``prdata_o``
   * - ``pgh_regs``
     - 17
     - 3,453
     - ``apb_prdata_o``, ``axi_arid_o``, ``axi_araddr_o``, ``axi_arlen_o``,
       ``axi_arsize_o``, ``axi_arburst_o``, ``descriptor_o``, ``table_address_o``,
       ``table_data_o``
   * - ``pgh_ladder``
     - 23
     - 242
     - ``patrol_take_partition_o``, ``patrol_refund_partition_o``,
       ``patrol_refund_cost_o``, ``patrol_result_o``, ``claim_partition_o``,
       ``cancel_partition_o``, ``release_buffer_o``, ``command_o``, ``ready_o``,
       ``open_o``, ``finish_o``, ``refresh_o``
   * - ``pgh_chan``
     - 12
     - 1,364
     - ``chan_req_o``, ``bind_partition_o``
   * - ``pgh_llr``
     - 13
     - 731
     - ``engine_load_job_o``, ``engine_load_llr_o``
   * - ``pgh_match``
     - 6
     - 428
     - ``load_o``
   * - ``pgh_bch_arb``
     - 6
     - 13
     - ``bch_header_o``, ``bch_data_o``
   * - ``pgh_bch``
     - 6
     - 24
     - ``sector_context_o``, ``sector_data_o``, ``result_o``
   * - ``pgh_cpl``
     - 15
     - 209
     - ``axi_awid_o``, ``axi_awaddr_o``, ``axi_awlen_o``, ``axi_awsize_o``,
       ``axi_awburst_o``, ``axi_wdata_o``, ``retire_context_o``
   * - ``pgh_scrub``
     - 8
     - 22
     - ``apb_prdata_o``, ``patrol_channel_o``, ``patrol_address_o``
   * - ``pgh_safe``
     - 3
     - 3
     - ``apb_prdata_o``
   * - ``pgh_top``
     - 12
     - 41
     - ``apb_prdata_o``, ``chan_req_o``, ``axi_wdata_o`` and the fields of the AW and AR
       channels (ID, address, length, size, burst)

Where the memory for four engine netlists is not free, ``make gate-reset-top-tied`` puts
an engine whose outputs are held low in their place. It checks the rest of the top and its own connections from X, but not the engines
or the paths through them, which ``make gate-reset-units`` covers on their own.

Top-level test on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~

``gate-top-<unit>`` builds the top-level testbench with Verilator, leaves out the
unit's RTL module and compiles its netlist with the cell models and the macro models
instead. ``gate-top-rest`` does the same for every unit of ``SYNTH_UNITS_pgh_top`` at
once and keeps the four engines in RTL. Each target prints the peak memory and the
time of its Verilator run, which ``/usr/bin/time`` records in
``build/synth/gate/top_<run>/verilate.time``, and then the result line of ``smoke``.

Verilator does not drive the delayed copies of the cell inputs that the timing checks
of the cell models declare, so the build uses a copy of the cell models in which each
delayed net is the input itself.

Verilator 5.052 also evaluates the sequential UDPs of the cell models wrongly. A flop
that must rise at a clock edge stays low when its data input falls at that same edge,
which is what happens behind any flop that held a one for a single cycle. A chain of
``sg13g2_dfrbpq_1`` cells loses such a pulse at every stage, and ``make gate-flops``
with the PDK's UDPs fails 499 of its 500 cycles. The copy of the cell models therefore
instantiates the plain flops and latches of ``syn/gate_flops.sv`` in place of the
storage UDPs, and ``make gate-flops`` must pass before a top-level build starts. Each
flop takes the ``RESET_B`` input of its cell, so that the flops on one reset net share
one Verilator trigger instead of one each behind the inverter of their cell. Icarus
Verilog runs the reset check with the PDK's UDPs unchanged, because it evaluates them
correctly (the same chain passes there).

The build defines ``PGH_GATE_LEVEL``, which removes the testbench's references into
the units and fails every test other than ``smoke`` and ``throughput<n>``. ``smoke``
then checks from the ports of ``pgh_top``, the AXI memory model and the invariant
checker, which is bound into the RTL of ``pgh_top`` and watches only the connections
between its units. The build also takes the upset writers of the RTL build, because
the upset helper of the testbench calls them, although no upset test runs. Verilator
is a two-state simulator, so this test checks function and not X.

Shared netlist modules
~~~~~~~~~~~~~~~~~~~~~~

``syn/gate_unit.py`` marks each wrapper ``no_inline_module``, so Verilator keeps each
unit's netlist in one module of its own. The four engines share one engine netlist
module, and the two BCH decoders share the netlist of the first. Note that this saves
less memory than the shared module suggests. Verilator reads and optimizes the module
once, but the Verilator run of ``gate-top-pgh_ldpc`` then grew from 4.8 GB to past
14 GB, about what a copy of the engine's 238,977 cells for each of the four instances
would take. That build needs more memory than a shared 24 GB machine can give it.

The eight channel ports do not share a module. Synthesis keeps ``pgh_chan`` as one
unit and flattens its eight ``pgh_chan_port`` instances into it, each with TMR copies
of its own, so the netlist of ``pgh_chan`` holds eight copies of the port logic
(47,163 cells in all). Its Verilator run peaked at 1.8 GB in 2.5 minutes, against
1.2 GB in 1.3 to 1.6 minutes for the three smallest units, so the channel unit with its
eight copies adds about 0.6 GB and one minute to the Verilator run.

Results
~~~~~~~

The results on the netlists of the ``make synth`` run given in the synthesis chapter are
below.

.. list-table:: Gate-level results on the current netlists
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gate-reset-top-tied``
     - passed. The 12 control outputs (41 bits) of ``pgh_top`` are known in all 100
       cycles after reset (1,200 samples). The Icarus compile peaked at 7.8 GB, and the
       target took 2.1 minutes
   * - ``make gate-reset-top``
     - not run on these netlists or with the outputs above. An earlier run, on earlier
       netlists and with 11 outputs (25 bits) of ``pgh_top`` sampled, passed with an
       Icarus compile that peaked at 16.4 GB, which does not fit beside the other runs
       of the shared machine
   * - ``make gate-reset-units``
     - passed. All 13 netlists leave reset with their 131 control outputs (6,780 bits)
       known in all 100 cycles (13,100 samples). The Icarus compile peaked at 10.0 GB,
       and the target took 3.3 minutes
   * - ``make gate-flops``
     - passed, 500 of 500 cycles

The top-level runs on the netlists are below. Every one ran ``smoke`` (6 descriptors)
without coverage on a machine shared with layout runs, so the times are wall-clock
times under load. The target time covers the Verilator run, the C++ compile with
``make -j2``, the run, and the flop check where it ran again. They used the
rest-of-top netlist from before the retirement fix of the completion unit, except the
last row, which ran ``gate-top-pgh_cpl`` again on the netlist of the design as it lands.

.. list-table:: Top-level ``smoke`` on the netlists
   :header-rows: 1
   :widths: 28 20 14 14 24

   * - Target
     - Result
     - Verilator peak
     - Verilator time (min:s)
     - Target time (min:s)
   * - ``make gate-top-pgh_rst_sync``
     - 63 passed, 0 failed
     - 1.2 GB
     - 1:23
     - 7:55
   * - ``make gate-top-pgh_bch_arb``
     - 63 passed, 0 failed
     - 1.2 GB
     - 1:16
     - 7:50
   * - ``make gate-top-pgh_apb_split``
     - 63 passed, 0 failed
     - 1.2 GB
     - 1:33
     - 6:11
   * - ``make gate-top-pgh_safe``
     - 63 passed, 0 failed
     - 1.3 GB
     - 1:31
     - 7:59
   * - ``make gate-top-pgh_scrub``
     - 63 passed, 0 failed
     - 1.7 GB
     - 2:37
     - 8:24
   * - ``make gate-top-pgh_bch``
     - 63 passed, 0 failed
     - 1.7 GB
     - 2:30
     - 11:07
   * - ``make gate-top-pgh_cpl``
     - 63 passed, 0 failed
     - 1.8 GB
     - 2:53
     - 11:37
   * - ``make gate-top-pgh_chan``
     - 63 passed, 0 failed
     - 1.8 GB
     - 2:28
     - 8:43
   * - ``make gate-top-pgh_match``
     - 63 passed, 0 failed
     - 2.8 GB
     - 3:51
     - 11:27
   * - ``make gate-top-pgh_ladder``
     - 63 passed, 0 failed
     - 3.3 GB
     - 4:36
     - 11:51
   * - ``make gate-top-pgh_llr``
     - 63 passed, 0 failed
     - 3.5 GB
     - 7:12
     - 15:25
   * - ``make gate-top-pgh_regs``
     - 63 passed, 0 failed
     - 4.0 GB
     - 6:38
     - 16:02
   * - ``make gate-top-pgh_ldpc``
     - stopped while verilating, no result line
     - 14.3 GB
     - 20:26
     - 20:26
   * - ``make gate-top-rest``
     - stopped while verilating, no result line
     - 7.2 GB
     - 27:23
     - 27:23
   * - ``make gate-top-pgh_cpl``, design as it lands
     - 63 passed, 0 failed
     - 2.0 GB
     - 3:31
     - not timed

The runs of ``pgh_rst_sync``, ``pgh_bch_arb``, ``pgh_apb_split`` and ``pgh_chan`` were
made while each flop model still took the inverted reset of its cell. Both Verilator
runs that did not finish were stopped, so their figures are those at the stop. The run
of ``gate-top-pgh_ldpc`` held 4.8 GB for about 15 CPU-minutes, then rose to 14.3 GB
within three more and was still rising when it was stopped, before the shared machine
ran out of memory. The run of ``gate-top-rest``, with the 634,675 cells of the twelve
unit netlists (the BCH decoder counted once), held 7.2 GB for 26 CPU-minutes and was
stopped at the end of the time given to these runs. Neither reached
its C++ compile, so ``smoke`` has not run with the engine netlist or with every unit of
the top at once.

The results on earlier netlists are below. Those are the netlists of the
``make synth-pgh_top`` and ``make synth-pgh_ldpc`` runs on the commit of the fixes named
in the first row.

.. list-table:: Gate-level results on earlier netlists
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gate-reset-units``, before the fixes
     - failed on earlier netlists. Of the 67 outputs (148 bits) of the units of
       ``pgh_top`` then sampled by name, three were unknown in every one of the 100 cycles:
       ``engine_load_last_o`` of ``pgh_llr`` (all four bits), ``sector_last_o`` of
       ``pgh_bch`` and ``axi_wlast_o`` of ``pgh_cpl``. Each comes straight from a FIFO
       word that is not reset, and each is now held low without valid.
       ``tmr_mismatch_o`` of ``pgh_ldpc`` was unknown in every cycle, because the stage
       registers of the APP and update pipelines load the control word beside a low
       valid and their three copies then compare X with X. Both now load a zero word on
       idle cycles
   * - ``make gate-reset-units``
     - passed. All 13 netlists (the engine and the 12 units of ``pgh_top``) leave reset
       with the 73 outputs (154 bits) then sampled by name known in all 100 cycles
       (7,300 samples), ``tmr_mismatch_o`` of the engine included. The Icarus compile peaked
       at 9.4 GB, and the run took 466 CPU-seconds
   * - ``make gate-flops``
     - passed, 500 of 500 cycles with the flops of ``syn/gate_flops.sv``. The same
       testbench, built by hand on a copy of the models that keeps the PDK's UDPs,
       fails 499 of 500 cycles in Verilator and passes in Icarus
   * - ``make gate-reset-top``
     - not run on these netlists. An earlier Icarus compile of the top with four
       engines held 10.7 GB after 12 minutes and was stopped, so that the other checks
       had memory
