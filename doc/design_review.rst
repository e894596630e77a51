Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults they could
show. A second review of the plan added four cases later. Each fault below was fixed in
the plan or the specification, and the last column names the test, model check or
elaboration run that covers it. A row whose test does not exist yet says so and is
also listed in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A partition at its buffer quota heads a channel's only read queue, so another
       partition's reads on that channel wait although its buffers are free.
     - high
     - One read queue per channel and partition. A channel issues round-robin among
       the heads whose partition can reserve a buffer now.
     - ``test-ladder`` case ``quota_share``, ``test-top`` test ``quota`` (two partitions
       on channel 5, one at quota 1 on a damaged die).
   * - A codeword fails every step and reaches the raw step, BCH fails on it and
       discards it, so the context never completes and retirement hangs.
     - high
     - A raw job is passed through BCH uncorrected and always streamed, and the raw
       step completes as uncorrectable once its write is done.
     - ``test-ldpc`` raw cases, ``test-bch`` raw cases, ``test-ladder`` case
       ``ladder_steps`` (climbs to step 9), ``test-top`` test ``dead`` (raw data of a
       dead die checked against the model) and test ``nine`` (LDPC codewords that carry
       exactly nine BCH errors fail every hard step and the soft step and complete with
       their raw read).
   * - An erased page or a channel error ends a read without an engine load, so its
       buffer is never freed, and a buffer offered anyway sends a stale decode event
       to a reused context.
     - high
     - The ladder gives a verdict for every finished read. Only a decode verdict makes
       the buffer ready for the matcher, any other outcome releases it. Events carry
       context and step and are checked against the context state.
     - ``test-ladder`` case ``erased_burst`` (twenty in a row at quota 2),
       ``test-llr`` release checks, release-once assertions in ``pgh_llr``,
       ``test-top`` test ``erased`` (ten erased pages and ten channel errors in a row at
       quota 2) and test ``erasedretry`` (erased pages that pass the step-0 check and
       climb to the raw step).
   * - Deficits charged only while decoding let one partition book the spare input
       half of every engine with long soft decodes, and the others fall below their
       share.
     - high
     - A grant books the decode's maximum cost before the next slot samples its ranks.
       The booking is removed and the actual cycles are charged when the decode stops.
     - ``test-match`` slot runs against the model, and ``make isolation``, which is
       part of ``make test`` and still misses the 95% target (see the README).
   * - A decode converges during its last allowed iteration but has fewer than 18
       clean layers at the limit, so a correctable codeword is reported as failed.
     - medium
     - At the limit, a decode with a nonzero clean count goes on for up to 17 layers
       until the count reaches 18 or a layer is not clean.
     - ``test-ldpc`` extension cases from the model (converging and failing in the
       extension).
   * - Every column has weight 4, so the rows of H sum to zero and the parity part
       can never be invertible.
     - high
     - The construction requires rank 2,303 for the parity part and encodes by
       elimination with the free parity bit fixed at zero.
     - ``make model-test`` (``test_code.py``: rank, weights, girth, layer spacing,
       zero syndrome of every encoded codeword).
   * - Requests A on channels 0 and 1, B on 0 and 5, C on 1. Grants bounce between
       channels 0 and 1 for all eight steps and give two matches against three.
       Passing to the adjacent channel gives far below 98% maximum matchings.
     - high
     - A grant whose engine has an ungranted requester goes straight to the nearest
       such requester, otherwise the longest-held grant goes to the nearest requester
       other than its sender. Channels that did not request an engine never hold it.
     - ``test-match`` core run (100,000 random matrices judged against SciPy,
       99.984%) and directed cases, including chains that wrap the ring over channels
       that never requested and this example. ``make match-top`` counts the slots of
       the top-level runs with a pass across the wrap.
   * - Reset asserts in the middle of a write burst. The interconnect still owes beats
       of the old burst, so the next sector lands in the wrong place.
     - high
     - The interconnect and sequencers must be reset with the block. Quiesce drains
       everything before a reset of the block alone.
     - ``test-top`` tests ``reset`` (reset after AW, in mid-W, waiting for B and with AR
       outstanding, then an access in the first cycle after reset), ``resetsoft``
       (the same between two sense transfers, in mid-transfer, in a decode and in a BCH
       pass) and ``quiesce``.
   * - A partition with a private engine is charged for engines nobody else uses, and
       its debt grows without bound.
     - medium
     - A decode granted while its partition has no credit is charged only down to
       zero, so engines that only one partition may use add no debt. The debt floor
       stays as a saturation bound and is never reached.
     - ``test-match`` asymmetric and rules slot runs, ``test_matcher.py`` case
       ``test_private_engines_leave_no_debt``, assertions ``DeficitBounds`` and
       ``FloorOnlyInDebt`` in ``pgh_match``.
   * - The SRAM scrubber and the gate-level run from X read words that were never
       written and raise false uncorrectable errors.
     - medium
     - Every RAM wrapper clears its array in a sweep after reset, before its first
       read.
     - ``test-common`` (``tb_pgh_ram`` sweep over random contents).
   * - A patrol read admitted with little budget climbs the whole ladder and overruns
       its scrub budget, and if it waited in the host ring it would block host
       completions.
     - medium
     - One patrol context per partition outside the host regions, granted a decode
       only when the budget covers its maximum cost.
     - ``test-ladder`` case ``patrol``, ``test-scrub`` (bookings, refunds and window
       rollover against the model) and ``scrub-playback`` (patrol engine cycles
       within the budget in every window under full playback).
   * - The input, hard-decision and table RAMs serve one column per cycle where the
       engine needs two, so an iteration takes 592 cycles.
     - high
     - Input halves and hard-decision buffers are banked like the APP, and the table
       holds one pair per word.
     - ``test-ldpc`` measures 304 cycles per iteration.
   * - A write-back latency of about 10 cycles stalls reads of columns shared by
       adjacent layers and costs throughput.
     - medium
     - No column sits in two layers that are adjacent in processing order. The
       construction keeps every column's layers at least 3 apart.
     - ``test_code.py`` stall count (0 at latency 10), ``test-ldpc`` measured stalls.
   * - With few contexts per partition and a 25 to 50 us sense time, one playback
       partition cannot keep the engines busy.
     - high
     - Host contexts are split into regions set by software, up to 120 for one
       partition, and a sense overlaps the previous transfer.
     - ``make throughput``: 58.6 corrected user bits per cycle for one partition and
       58.3 for eight.
   * - Synthesis merges the three identical copies of a triplicated register into one
       flip-flop, so an upset is neither corrected nor counted.
     - high
     - Each copy is its own ``pgh_tmr_copy`` instance, which keeps its hierarchy and
       carries ``keep``, so no pass sees two equal flops in one module.
     - ``make elab`` and ``make test-tmr-netlist`` require three flip-flops per bit
       after ``opt_dff -sat``, ``abc -dff`` and ``opt_merge -share_all``, and
       ``test-tmr-netlist`` flips every flop of that netlist.
   * - A patrol read waiting for scrub budget holds a codeword buffer, possibly
       forever, and quiesce never reaches idle.
     - high
     - A buffer is reserved only for the read at the head of its queue, a patrol read
       is queued only when its budget is booked, and an apply with a nonzero budget
       below the most expensive step's cost is refused.
     - ``test-scrub`` (refused apply, bookings before queueing), ``test-ladder`` case
       ``patrol``, ``scrub-playback`` (quiesce reaches idle with patrol on).
   * - The scrubber reads a context word, the ladder appends to that queue, and the
       scrubber writes the old word back, so a queued context is lost.
     - high
     - The scrubber writes back only words that needed correction and cancels the
       write-back when a functional write hit the same word since its read.
     - ``test-common`` collision cases (write in the read cycle, the next cycle and
       the write-back cycle), ``test-ladder`` cases ``scrub_race_0`` and
       ``scrub_race_1``.
   * - A grant's charge is clipped at the debt floor and the later refund of unused
       cycles turns the debt into credit.
     - high
     - Bookings are kept apart from the deficit, the rank is deficit minus bookings,
       and the floor applies only to the deficit, which is charged with actual cycles.
     - ``test_matcher.py`` case ``test_refund_after_floor_gives_no_credit``,
       ``test-match`` slot runs against the model.

Review of the channel fault rules
---------------------------------

The rules for faulty channel streams (framing faults, the response timeout and beats
that no read expects) were reviewed before their RTL was written by a reviewer who had
only the requirements, the interface specification and the proposed rules. The first
proposal failed every open read at a fault and then dropped beats until the channel had
been quiet for ``CHAN_TIMEOUT`` cycles. The rows below are the faults shown against it and
the rules that were built instead.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A hard read misses its last while the next request is still sensing. Both reads
       fail, the quiet time ends before the second request's data arrives, the next
       request is sent, and the late transfer is taken as its data. It decodes cleanly,
       so another page's sector is written with status OK. A sequencer that answers
       after twice the timeout does the same.
     - high
     - Every request carries a 3-bit tag that the sequencer returns on each beat. Only
       beats with the tag of the receiving read are data. Every other beat is dropped and
       counted, and a failed read's tag is retired, so its data is dropped whenever it
       comes. There is no quiet-time drain.
     - ``test-chan`` cases for a missing last, the late transfer of a timed-out read
       and beats with a stale tag, and the top-level test ``chanfault``.
   * - A request is presented and not yet accepted when the read ahead of it fails. The
       rules neither fail it nor count it as outstanding, so its outcome depends on when
       the sequencer takes it.
     - high
     - A presented request fails with the open reads. It stays presented until it is
       accepted, and its data is dropped by its retired tag.
     - ``test-chan`` case with the second request presented at the fault.
   * - A beat in the cycle a request is accepted, a beat in the timeout cycle, and a
       fault in the cycle a request is accepted have more than one reading.
     - medium
     - A fault takes effect before a beat of the same cycle, a request accepted in the
       fault cycle fails with it, and a beat is matched only against requests accepted
       in earlier cycles.
     - ``test-chan`` cases for a request accepted in the timeout cycle and a first beat
       in the cycle of its request.
   * - ``CHAN_TIMEOUT`` is lowered below a running count, and an equality compare never
       fires until the counter wraps.
     - medium
     - The timer compares with greater or equal, and a written value applies to running
       counts at once.
     - ``test-chan`` case with the value lowered below a running count, ``test-regs``.
   * - A sequencer that holds its request ready low, or never answers with the timer
       off, leaves reads without a verdict and every partition with a read on that
       channel stalls.
     - medium
     - The timer also counts cycles in which a request is presented and not accepted.
       With ``CHAN_TIMEOUT`` at 0 a silent sequencer still holds its reads, which the
       specification states, and ``STATUS.idle`` stays clear.
     - ``test-chan`` cases for a request never accepted and ``CHAN_TIMEOUT`` at 0.
   * - The old text still said that a missing last drops beats up to the next last and
       that no beat is accepted without a request, and status 4 did not name timeouts.
     - low
     - The section Channel ports and the status table were rewritten for the tag and
       timer rules.
     - Read of the interface specification.

Review of the isolation rules
-----------------------------

The isolation rules were reviewed after their RTL was built, by a reviewer who had not
seen the RTL. The reviewer had the isolation text of the requirements, the engine
scheduling chapter and the buffer and channel sections of the interface specification,
and worked concrete cases through them: a weight change at a round boundary, a mask that
excludes every free engine, a partition that returns from idle while partition 0 holds
every engine with soft decodes, and reset, quiesce and a cleared ``enable`` while a read
waits for its channel turn. The first six rows are the faults shown. The last four are
cases that the specification left open, each now settled in it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A channel issues the reads of its partitions round-robin whatever their weight.
       A heavy partition whose reads sit on the channels of several light partitions
       gets a light partition's share of channel time, and its buffers run dry. In the
       weight change run partition 5 (weight 8) had 54 of its 60 reads of window 17 on
       the four busiest channels and received 52.0% of its share.
     - high
     - None built. Issue by owed engine share on each channel is the candidate rule. It
       is not in the RTL, and the system model does not yet predict the top level well
       enough to choose it.
     - ``make isolation-scenarios`` (weight change run, misses). Listed in the known
       issues of the README.
   * - A partition masked to one engine loses that engine to a soft decode of
       partition 0 for about 18,000 cycles at a time and receives about 71% of its
       share.
     - high
     - None built (see the row on narrower masks under Findings of verification).
     - ``model/simulate_isolation.py narrow``. Listed in the known issues.
   * - A partition that returns from idle while partition 0, alone, holds every engine
       with soft decodes offered without credit waits for the first of them to end, up
       to about 18,000 cycles. Its first window then comes to about 85% of its share.
     - medium
     - None built. The wait is stated in the engine scheduling chapter, and the idle
       scenario of the system model returns the partition at 97.4%.
     - ``make isolation-scenarios`` (idle and return run). Listed in the known issues.
   * - A partition whose ``enable`` was cleared still has contexts in flight, but the
       apply check compared a new host context region only with enabled partitions.
       Another partition could be applied onto those context numbers and admit a
       descriptor onto a context still in use.
     - high
     - A partition counts in the region check while it is enabled or has a context in
       flight (``PART_STATUS[4]``). Setting ``enable`` applies the same check to the
       partition's active region, so a partition drained and disabled cannot come back onto
       context numbers given away meanwhile.
     - ``test-regs`` cases ``test_apply_in_flight`` and the enable cases, and
       ``waitdisable`` of ``make test-top`` (an overlapping apply refused while the
       disabled partition has contexts in flight, accepted after they retire).
       ``enableoverlap`` of ``make test-top`` refuses the overlapping enable as
       specified, accepts one of a separate region, and accepts the refused enable once
       the disabled partition has drained (747 checks passed).
   * - Whether a partition is backlogged, and how many buffers it holds against its
       reserve, cannot be seen at the ports, so the isolation target cannot be judged
       from the registers alone.
     - low
     - None built. The isolation runs judge backlog from the descriptors they publish
       and the records written, and read engine cycles from ``ENGINE_CYCLES``.
     - ``make isolation`` (breakdown table of the testbench).
   * - The round bonus of 32 engine cycles moves every share toward the light
       partitions. A partition of weight 5 among seven of weight 1 is owed only 94.6%
       of ``w / W`` by the rule itself, below the target before any scheduling loss.
     - medium
     - None built. No bonus value tried (0, 8, 16 and 32) passes every scenario of the
       system model.
     - ``model/simulate_isolation.py heavy``. Listed in the known issues.
   * - Open case. Does an apply wait for a patrol step of the partition that waits for
       its booking?
     - low
     - Yes. A patrol read counts as a context in flight from its admission until it
       retires, including every wait for a booking, so an apply can wait one budget
       window for each of its steps (interface specification, section on the patrol
       budget).
     - Read of the interface specification. No top-level case was written, because the
       patrol settings of a run that holds a step on its booking did not fit in the
       time given to these cases.
   * - Open case. A request that a sequencer accepted before a reset of the block is
       still sensing after it. The channel tag restarts at 0, so its late data could
       match a new read.
     - medium
     - The channel ports number their requests from 0 after reset, and ``STATUS.idle``
       does not cover a request that a sequencer still holds. The specification (section
       Reset and quiesce) now requires you to reset a sequencer with the block whenever
       its channel has had a fault since the sequencer was last reset.
     - Read of the interface specification. No test covers it (known issues). A case
       needs a channel model that keeps sensing a request after its timeout and a rerun
       from fresh vectors after the reset, and it was not written in the time given to
       these cases. The specification gives no outcome for a sequencer left out of the
       reset, so only the required sequence can be checked.
   * - Open case. Quiesce is set after a read is issued to its channel and before the
       channel presents its request.
     - low
     - A read issued before the quiesce still sends its request, and ``STATUS.idle``
       stays clear until its transfer and any decode of it end (section Reset and
       quiesce).
     - ``quiescegap`` of ``make test-top`` sets quiesce while one of four issued
       reads waits to be presented. It was presented after the quiesce, and idle came
       only once its transfer and decode had ended. The run passed with 529 checks.
       ``quiesce`` and ``waitquiesce`` wait for ``STATUS.idle`` under traffic.
   * - Open case. ``CPL_BASE`` or ``RING_BASE`` is rewritten while a disabled partition
       still has contexts in flight, whose records would then be written at the new
       address.
     - medium
     - ``RING_BASE``, ``RING_SIZE``, ``CPL_BASE`` and ``CPL_SIZE`` are written only
       while the partition is disabled and has no context in flight. Other writes are
       ignored.
     - ``test-regs`` case ``test_ring_in_flight``, and ``waitdisable`` of ``make
       test-top`` (both bases read back unchanged while contexts are in flight, and
       written after they retire).

Findings of verification
------------------------

Later runs found the following faults. Each row gives the failing case as it was seen,
the fix or the reason for none, and the run that shows it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``opt_dff -sat`` or ``abc -dff`` merges the three copies of a triplicated
       register into one flip-flop although every copy carries ``keep``.
     - high
     - Each copy is a kept ``pgh_tmr_copy`` module. This holds when synthesis reads
       the design with its hierarchy kept. A flat read is listed in the README.
     - ``make elab`` and ``make test-tmr-netlist`` (75 flip-flops for 25 bits after
       both passes).
   * - Partition 1 (reserve 0) holds a buffer, then the other partitions apply
       reserves that add up to 16. Fifteen buffers are free against 16 owed, so a
       partition below its reserve is refused until that buffer is released.
     - low
     - The buffer pool takes a raised reserve only when the free buffers cover every
       new reserve, and until then gives no buffer to a partition at or above its
       reserve (interface specification, section Buffer quotas and reserves).
     - ``make formal`` set ``reserve-apply`` (counterexample in 2 cycles before the
       rule, proven after it).
   * - A sector write ends with a bus error, or a slot word has an uncorrectable
       error, and the record still carries the decode's iteration and corrected
       counts, where the record layout gives zero for every status other than OK.
     - low
     - The completion unit fills the counts only for status OK.
     - ``test-cpl`` random traffic (bus errors) and the memory error cases.
   * - Partition 0 in soft decode always has a ready buffer. Partitions 1 to 7, with
       two buffers each and about 3,000 cycles from read issue to load end, rarely
       have one when a slot samples, so they lose their credit every slot and
       partition 0 collects nearly every replenish. Seen in ``make isolation``:
       partitions 3, 4 and 7 at 60%, 33% and 59% of their weighted share, partition 0
       at 189% to 263% of its own.
     - high
     - Credit is kept and granted by backlog, a ready buffer or a context in flight.
       Only partitions with a ready buffer decide when the replenish happens.
     - ``test_matcher.py`` cases ``test_round_clock`` and
       ``test_credit_dropped_when_idle``, ``test-match`` slot runs,
       ``model/simulate_isolation.py``. ``make isolation`` meets the target, and
       ``make isolation-long`` misses it, see the README.
   * - One replenish round (16,384 per unit of weight) is longer than the 100,000-cycle
       window, a light partition waits up to two rounds for its next decode, and a
       partition without credit that takes an idle engine runs into debt and is then
       starved while it pays it back.
     - high
     - Credit is handed out on a round clock at the rate the engines deliver cycles
       (256 per unit of weight). Decodes granted without credit are charged only down
       to zero, a buffer booked above 8,192 cycles waits for credit, and an engine
       running such a long decode keeps its spare input half empty.
     - ``test-match`` rules slot run against the model, ``model/simulate_isolation.py``
       and ``make isolation``. The 95% target is missed in longer runs, see the README.
   * - A finish word left uncorrectable in a reused completion slot is read by a sector
       lookup and counted as an uncorrectable error although no codeword uses it.
     - medium
     - The finish RAM is read only for retire lookups.
     - ``test-cpl`` case for stale finish words.
   * - The descriptor at the head of each partition waits in plain flops, so an upset
       there while admission is blocked hands out a wrong descriptor.
     - high
     - The head descriptor is triplicated.
     - ``test-regs`` upsets of each copy of the head descriptor.
   * - The RAM wrappers' sweep state and the FIFO pointers are neither triplicated nor
       counted, so an upset there is silent.
     - medium
     - Both are held in TMR registers whose mismatch counts toward their unit's TMR
       source.
     - ``test-common`` (``tb_pgh_ram``, ``tb_pgh_fifo``), ``test-upset`` register flips.
   * - The code table is read in every decode cycle, so idle-cycle scrubbing may never
       reach it under full playback and single-bit errors can pile up into an
       uncorrectable word.
     - medium
     - A correctable error found by an ordinary read is written back in the next free
       cycle, and a functional write to the word cancels the write-back.
     - ``test-common`` write-back cases, ``scrub-playback`` (every scrubbed RAM
       completes a pass within 131,072 cycles).
   * - A full refresh queue would make the ladder wait, so a burst of weak pages stalls
       every partition's recovery.
     - medium
     - A request for a block already queued is merged, and a request meeting a full
       queue is dropped and counted.
     - ``test-scrub`` merge, pop-and-append and full-queue cases.
   * - The top-level testbench held reset low from time zero without an edge, so from
       a random initial state the flops reached the first clock edge unreset and
       assertions fired.
     - low
     - The testbench releases reset for one time step and then asserts it, and every
       testbench runs from a random initial state on a fixed seed.
     - Every ``test-top`` run (``+verilator+rand+reset+2``).
   * - An uncorrectable word in an engine's hard-decision buffer reaches the BCH
       decoder as flipped bits. BCH corrects them or fails, and a raw codeword (step 9)
       writes them into its sector with status uncorrectable.
     - high
     - Each unloaded column carries a mark when its read was uncorrectable, the BCH
       router passes it on, and the BCH decoder then reports memory error whatever its
       own outcome, so no sector is written.
     - ``test-ldpc`` phase 4, ``test-bch`` phase 8 and the router run, ``test-top``
       test ``memerr`` (a converged and a raw codeword).
   * - A random initial state can start the synchronized reset low, so it has no
       falling edge when ``rst_ni`` falls. In simulation the flops behind it keep their
       initial values until the first clock edge, and a ready output was high in the
       first reset cycle (``make test-upset`` seed 2, ``test-top`` test
       ``smoke`` at ``SIM_SEED=2``).
     - low
     - Every ready output of ``pgh_top`` is gated with the synchronized reset, and
       assertion ``NoReadyInReset`` checks the ports in reset and in the
       synchronizer's delay.
     - Every ``test-top`` run counts ready outputs in reset and in the two edges after
       it, ``make test-upset``.
   * - After a table fault clears ``table_loaded``, ``TABLE_DATA`` reaches engines that
       are still decoding with the old table (assertion ``TableWriteWhileIdle`` in the
       upset campaign).
     - high
     - ``STATUS.engines_idle`` is added. ``TABLE_DATA`` and the commit are answered
       with ``PSLVERR`` and ignored until every engine is idle, and an engine's table
       fault clears at the first word of the reload.
     - ``test-regs`` table cases, ``test-top`` test ``tablereload``.
   * - The scrubber reads stale and never-written completion slot words, so a double
       error there could fail the record of the slot's next use.
     - medium
     - A lookup error counts only with the wrapper's read valid, and the finish word is
       read only by the record lookup, after its finish has rewritten it.
     - ``test-cpl`` cases for scrub steps under traffic, a live slot scrubbed before its
       record and stale and unused slot words.
   * - A finished record that waits for space in a full completion ring left the
       completion unit idle, so ``STATUS.idle`` was set during a quiesce and the record
       was written afterwards, or lost by a reset of the block alone (``test-top`` test
       ``mix3`` at ``SIM_SEED=3``).
     - high
     - The retire stage of a partition counts as busy while its head record is ready.
     - ``test-top`` test ``quiescefull`` (quiesce while a finished record waits at a
       full ring, ``STATUS.idle`` must stay clear), and ``mix3`` with ``SIM_SEED=3``, run
       by hand.
   * - A double error left in a check summary or edge sign word by the previous
       codeword stopped the next decode with status memory error, although the first
       iteration masks those words and never uses them.
     - medium
     - The first iteration reads no edge sign and no check summary, except the summary
       of layer 0 during the last layer.
     - ``test-ldpc`` phase 6 (double errors in every summary and sign word, then a
       clean decode).
   * - The round-robin pointer of the ladder's event arbiter (4 bits over 11 sources)
       can be upset to 11 to 15, so the search skips sources 0 to 3, which can hang the
       stage or grant a source that does not exist.
     - medium
     - The search starts from zero when the pointer lies past the last request, and an
       assertion keeps the index in range.
     - ``test-ladder``, testbench ``tb_ladder_arbiter`` (pointers 12 to 15 and 20,000
       random cycles against a round-robin reference).
   * - A patrol finish that waits for its refresh address reported its patrol result
       at once, so an unreadable descriptor word turned the finish into a memory error
       while the patrol result still said OK.
     - medium
     - The result is reported when the held finish leaves, with its final status.
     - ``test-ladder``, testbench ``tb_ladder_events``.
   * - A write of ``REFRESH_DROPPED`` or ``RAM_LATE`` in the cycle of a new drop or a
       missed interval lost that event.
     - low
     - A clearing write keeps the event of its own cycle.
     - ``test-scrub`` register cases generated by ``dv/scrub/make_cases.py``.
   * - The ladder's event stage kept the context ids and fields of its ready, open,
       finish, held-finish, refresh and pending registers in plain flops beside voted
       valid flags, and the round-robin arbiter pointers were neither triplicated nor
       counted, so an upset in a waiting finish could complete the wrong slot.
     - high
     - Every output register of the event stage and the pointer of
       ``pgh_ladder_arbiter`` are ``pgh_tmr_reg``, and each mismatch counts toward its
       unit's TMR source.
     - ``test-ladder`` (one copy of every voted register flipped against a second stage
       and a round-robin reference), ``test-upset``.
   * - A BCH decoder that finds a sector buffer error after its whole-sector check
       streams the sector and then reports memory error. The ladder finishes the slot
       without a sector, so its record could be written before the sector's write
       responses had returned (``test-cpl`` case for a memory error after the sector
       streamed, with write responses delayed up to 200 cycles).
     - medium
     - The completion unit expects a sector for every slot whose stream starts, and
       the record waits for that sector's last response as for any other sector.
     - ``test-cpl`` case "memory error after the sector streamed".
   * - A record whose sector lookup found its admission word unreadable took its tag
       and destination from the record lookup, which can read the word clean, so the
       record kept the descriptor's fields (upset campaign seed 2, RAM source 57).
     - low
     - The record carries zero tag and destination whenever the slot lost its sector
       to an admission word error.
     - ``test-cpl`` case "open slot memory error" (word repaired before the record).
   * - The ladder's waiting read commands, issue stage, lost-read report and held
       admission, the register unit's code table staging and interrupt registers, the
       channel ports' read requests and zero counts, the BCH decoders' error lists and
       correction masks, the scrub unit's budget window, refunds and refresh queue,
       and the completion unit's lookup pointer, events and record being written sat
       in plain flops, so an upset could send a read to a wrong page, buffer or
       context, write a code table word that SECDED then stored as valid, or skip a
       correction in a sector reported as corrected.
     - high
     - Each is held in a ``pgh_tmr_reg`` whose mismatch counts toward its unit's TMR
       source. The raw bits of a read in a channel port stay in single flops, because
       an upset there is one more channel error for the decode.
     - Copy upsets in ``test-ladder``, ``test-regs``, ``test-chan``, ``test-bch`` and
       ``test-scrub``, ``test-upset``.
   * - The partition shadow and active settings with their step LUTs, the control
       FIFO entries, the load, sector and WLAST last flags, the engine input poison
       flags, the scrub interrupt registers and the APB PREADY and PSLVERR flags sat
       in plain flops outside every TMR source, so an upset could change the LLR
       mapping of a step or what the next apply takes, move a context or buffer in a
       queue, shift a sector or burst boundary, or let a refused write through.
     - high
     - Each is held in a ``pgh_tmr_reg`` (FIFO entries and last flags through the
       ``Voted`` and ``VotedBits`` parameters of ``pgh_fifo``) counted in its unit's
       source. The registers still
       held once are listed with their reasons in the interface specification,
       section Safety.
     - Copy upsets in ``test-regs``, ``test-common`` and ``test-scrub``, and the
       register list of ``test-upset``.

   * - Free grants charged in full while the other backlogged partition has no
       buffer (a patrol waiting for budget, a partition in its error state) drive the
       light partition to the deficit floor at cycle 22,860, and it then gets no
       engine for about 250,000 cycles.
     - high
     - A partition at its credit cap is left out of the round, so the credit it cannot
       take shortens the round for the others instead of being lost. In 150 windows of
       the weighted scenario no deficit falls below 8.4 rounds of debt (13.2 for
       partition 0).
     - ``test_matcher.py`` case ``test_heavy_partition_returns_after_cap``,
       ``model/simulate_isolation.py weighted --windows 150``, assertions
       ``FloorOnlyInDebt`` and ``RoundWithinCap``, mutant M54.
   * - Clearing ``enable`` while a read of the partition is issued and not yet bound
       leaves its transfer waiting for a buffer for good, which blocks the channel for
       every partition.
     - high
     - Neither the claim at issue nor the bind at the first beat looks at
       ``enable`` or ``quiesce``, so every issued read binds and finishes.
     - ``test-llr`` phase 4, ``test-top`` test ``waitdisable``.
   * - A reserve of 0 with the other reserves summing to 16 is accepted, and the
       partition's issued read can never bind, so its transfer blocks the channel.
     - high
     - A read is issued only while the partition's claims plus the reserves of the
       other partitions stay below 16.
     - ``test-llr`` phase 5 and the ``tight`` block of the quota vectors.
   * - After a code table fault no engine load ends, every buffer stays held and
       issued reads wait at their first beat, so quiesce never reaches idle.
     - medium
     - A waiting transfer counts as outstanding for ``STATUS.idle``, and the interface
       specification (section Buffer binding) tells you to reload the table before
       you wait for idle. Reads are not stopped while the table is unloaded.
     - No test. Listed in the known issues of the README.
   * - A soft read has nowhere to keep its center and low transfers if it binds its
       buffer only at the high transfer (37,888 bits per channel).
     - high
     - A soft read binds at the first beat of its center transfer, which is written
       into plane 0 of the buffer as it arrives.
     - ``test-chan`` soft read with a failed center transfer, ``test-top`` test
       ``erased`` (failed center and low transfers), ``softquota``.
   * - The plan counted the reserve from the read issue and the system model from the
       bind, and the order in which waiting transfers take a freed buffer was not
       defined, so model and RTL could not agree.
     - medium
     - The quota counts issued reads and the reserve counts bound buffers. Waiting
       transfers bind one per cycle in round-robin order of channel, in the model too.
     - ``test-llr`` quota vectors against ``model/pgh_model/quota.py``, mutant M53.
   * - The round bonus of 32 keeps a partition of weight 5 among seven of weight 1 at
       94.6% of its weighted share even with perfect scheduling. The system model gives
       88.7% for it.
     - medium
     - None found. Bonus values of 0, 8 and 16 each fail some scenario. The interface
       specification (section Engine shares) says that the target is not met for such
       weight sets.
     - ``model/simulate_isolation.py heavy``. Listed in the known issues of the README.
   * - A return rule that starts a returning partition at its weight times the lowest
       normalized credit forgives its own debt, can start a weight-15 partition below
       the floor and needs a divider.
     - medium
     - No return rule is built. Leaving capped partitions out of the round closes the
       idle scenario without one (97.4% in the system model).
     - ``model/simulate_isolation.py idle``.
   * - A read that ends without binding a buffer would return its claim only with a
       buffer, so the partition stops issuing at its quota.
     - high
     - Every read that reaches a channel binds at its first beat whatever its status,
       and a read whose descriptor word is lost at issue drops its claim two cycles
       later. A missing last that swallows the next read's transfer hangs the channel,
       as it did before the short hold.
     - ``test-ladder`` case ``ram_errors`` (dropped claim). The swallowed transfer has
       no test and is listed in the known issues of the README.
   * - A partition without credit can have a higher value than one with credit,
       because the value counts half of the bookings and the rank all of them, which
       the scheduling chapter denied.
     - low
     - The chapter now says that values decide the grant and that credit matters for
       long decodes and for charging.
     - No directed case. The slot vectors of ``test-match`` follow the values as the
       chapter gives them.
   * - With the short hold the first beat of a final transfer can wait, so "arrived"
       in the rule for the next channel request was undefined.
     - medium
     - The next request is taken only after the first beat of the final transfer of
       every earlier request was accepted, in the system model too.
     - ``test-chan``, the channel request check of every ``test-top`` run.
   * - A partition masked to one engine loses that engine to partition 0's soft
       decodes of 18,280 cycles and gets 71.0% of its share in the system model.
     - medium
     - None built. Long decodes that avoid the engines of narrower masks gave 99% in
       the model but need a change to how the matcher picks buffers.
     - ``model/simulate_isolation.py narrow``. Listed in the known issues of the
       README.
   * - With partition 0 at a retry count of 7 instead of 0 the masked scenario could
       fall below the target.
     - low
     - None needed. The built rules give 96.3% in the system model.
     - ``model/simulate_isolation.py retries``.
   * - Partition 0 in soft decode, left alone after the other partitions finish in
       ``make isolation``, completes one page per about 200,000 cycles, and 3 of its 19
       descriptors miss the run's budget. The credit cap holds a partition of weight 4
       to 6,144 cycles, less than one booked soft decode, and long decodes were offered
       only with credit, so it ran one soft decode at a time on four free engines.
     - high
     - A partition whose engines no other backlogged partition may use is offered its
       long decodes without credit, as free decodes, still one per slot. Partition 0
       alone then completes a page per about 75,000 cycles.
     - ``test-match`` (the rules slot run ends with one partition alone),
       ``model/simulate_isolation.py alone`` and the completion checks of
       ``make isolation``.
   * - Clearing ``enable`` in ``random3`` came after partition 1 had fetched all six of
       its descriptors, so the case checked nothing of the rule and asked for fewer
       records than descriptors.
     - low
     - The testbench publishes the second half of the ring just before it clears
       ``enable`` and checks that exactly the admitted contexts retire while the ring
       consumer stays still.
     - ``random3`` of ``make test-top``.
   * - The upset traffic never held more than eight codeword buffers at once, so the
       single-bit errors planted in buffers 8 to 15 were never read.
     - medium
     - The upset traffic now reads a slow die on seven reads in eight, whose pages need
       the soft step, so reads wait for the engines with their buffers bound and the
       pool fills.
     - ``make test-upset`` and ``make upset-full``. A trial on a codeword buffer is
       held open until an engine load of its plane has read it, so buffers 8 to 15 are
       no longer a known issue.
   * - A partition that is disabled with no context in flight keeps an active host
       context region that overlaps the region of an enabled partition. The apply and
       enable rules allow this, but the completion unit's assertion ``RetireFinished``
       then fails and the run stops. Partition 7 applied the region of partition 0
       (contexts 0 to 7) before any partition was enabled and stayed disabled. A copy of
       the testbench that only applies partition 7 this way, with no enable cleared and
       no write stall, stops the same way at 64,355 ns, and with partition 7 on a region
       of its own the same run completes every descriptor.
     - high
     - Each slot keeps the partition that opened it beside its progress flags, and a
       partition's retirement takes the slot at the head of its ring only when that
       partition opened it. A partition whose region overlaps another's then never
       takes the other's slots, whether it is disabled or not.
     - ``enableoverlap`` of ``make test-top``. Before the fix the completion unit's
       assertion ``RetireFinished`` stopped it at 64,375 ns. With the fix it passes with
       747 checks.
   * - Under full playback for longer than two budget windows, the code tables of
       engines 0, 1 and 2 went 133,088, 136,858 and 141,732 cycles between scrub passes,
       above the bound of 131,072 cycles in the interface specification (section SRAM
       scrub schedule). ``RAM_LATE`` stayed 0, because its intervals are fixed. The table
       is read in nearly every cycle of a decode, so its scrub reads wait for the idle
       cycles between decodes.
     - low
     - A functional read of the word at the scrub position takes a waiting scrub step
       when no write-back is pending or starts before its result. Its result is decoded,
       counted and written back as a scrub read would be, and the position then moves on
       and a pass ends at the last word in the same cycle as after a scrub read.
     - ``test-common`` case "functional reads take the scrub steps", with the pointer word
       read in every step cycle and with a corrected word, which fails before the fix.
       ``make scrub-playback SCRUB_PER_CHANNEL=64`` now passes with 3,889 checks, and
       every scrubbed RAM finishes its passes within 131,072 cycles.
   * - A partition drained with its context ring at position 5 of a region of eight
       contexts and then applied a region of three. The ladder admitted its next
       descriptors into contexts 5, 6 and 7, outside the new region, and would have gone
       on into the contexts of other partitions and of the patrol reads before it wrapped.
       The ladder case ``region_apply`` failed the region check of the first admission
       and stopped on its watchdog with nine descriptors unfinished.
     - high
     - An empty ring whose position lies at or past the end of the region starts again
       at the first context of the region. The assertion ``AdmitWithinRegion`` checks
       every host admission. The completion unit keeps its own retirement position with
       the same wrap, and its head now starts again at the first context by the same
       rule. Its head can only reach the end of the region through an apply, which waits
       for the partition to drain, so the completion unit checks the position alone,
       without the empty-ring condition of the ladder. The assertion
       ``HeadRestartWhenIdle`` checks that the restart happens only while the retirement
       is idle.
     - ``test-ladder`` case ``region_apply`` (partition 0 shrinks from eight contexts to
       three and partition 2 grows from four to six while partition 1 keeps reading).
       ``test-cpl`` case "region shrunk below the head and grown" (partition 2 drains
       with its head at 10 of 15, shrinks to four contexts and then grows to 12 while
       partition 3 keeps writing records). It passes. On a copy with the head restart
       taken out again, partition 2 wrote none of its 12 records after the shrink and the
       run stopped on the assertion ``OpenFreeSlot``.
       ``regionshrink`` of ``make test-top`` (partition 0 disabled at position 6 of
       eight, shrunk to three contexts, then grown back to eight by an apply that waits
       for its contexts in flight, while partition 1 streams in the region right after
       it). It passes with 747 checks, with one restart of partition 0's ring among 96
       host admissions and retirements. On a copy with the completion unit's restart
       taken out again, partition 0 wrote none of its records after the shrink, its
       next apply stayed pending and the run failed 6 of 703 checks.
   * - A partition is disabled while the data of a descriptor fetch is still on its way.
       With no context in flight, ``PART_STATUS`` allowed ``RING_BASE`` to be written at
       once, and the late data was then stored and counted in ``RING_CONSUMER``, so the
       descriptor at that position of the moved ring would never have been fetched and
       the old ring's descriptor would have run in its place. The soak runs of the top
       level first showed such a fetch ending after the partition had settled.
     - medium
     - The ring registers are also held while a fetch issued before the disable is
       outstanding (interface specification, section Shadow settings and apply).
     - ``test-regs`` case "ring registers of a disabled partition with a fetch
       outstanding": ``RING_BASE`` written with the fetch's data held must read back
       unchanged, and must take the write once the data has been counted.
   * - ``IRQ_ENABLE`` written with ones read back 0x003FFFFF, where its fields are
       0x0030FFFF and reserved bits must read as zero.
     - low
     - The write keeps the reserved bits at zero.
     - ``auditapb`` of ``make test-top`` and ``test-regs`` (each read-write register
       written with ones).
   * - ``auditscrub`` at ``SCRUB_PERIOD`` 0. Every scrubbed RAM passed at the pace of
       period 1 (318 passes of the 32-word prefetch RAM in 20,412 cycles, where 637.9
       were due). The pacer sent a step in every cycle, but a scrub read could not start
       in the result cycle of the one before it, so every other step waited a cycle and
       merged with the next.
     - low
     - A scrub read may start in the result cycle of the one before it, at the next
       word, while no write-back is pending. A correctable result that meets the
       write-back of the word before it is not held. The scrub position stays on the word
       and a later step reads it again, with no pass pulse until then. The assertions
       ``SweepOneAtATime``, ``SweepReadAddress``, ``SweepHoldPointer``,
       ``SweepHoldNoPass``, ``SweepWritebackKept`` and ``SweepReadOrWrite`` check the rule.
     - ``test-common`` cases "one scrub read per cycle at one step per cycle" and
       "steps in a row" (errors in either or both of two words, at and across the pass
       end, writes to either word or to a third word), 142 passed. On the sweep before
       the change the 60 new cases fail and the 82 earlier ones pass. ``auditscrub`` of
       ``make test-top`` counts 638 passes of the prefetch RAM at period 0 and passes
       with 544 checks.
