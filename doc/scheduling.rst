Engine scheduling
=================

The matcher (``pgh_match``) pairs codeword buffers that are ready for decoding with
the four LDPC engines. Every 12 cycles it runs one decision slot. A slot is a single
request-grant-accept iteration followed by up to eight steps of grant passing around
the ring of eight channels, after the scheme in "A fast scheduling scheme for
hundred-percent-throughput input-buffered ATM switch", section 5.1. Each partition
carries a deficit counter and a booking counter. Their difference (the rank) decides
whether the partition has credit, and a value formed from both decides which channel
an engine grants and which buffer a channel sends. The buffer unit (``pgh_llr``)
limits how many buffers each partition holds.

The model in ``model/pgh_model/matcher.py`` and ``model/pgh_model/quota.py`` follows
this chapter exactly, and the RTL must match it bit for bit.

Decision slot
-------------

``start`` is a 3-bit counter that is 0 after reset and increments by one after every
slot. A buffer is ready from the ladder's decode verdict until a slot grants it, and a
partition has a ready buffer when any channel holds one for it. A partition is
backlogged when it has a ready buffer or its ``in_flight_i`` bit is set, which the
ladder asserts while the partition has a host context between admission and
retirement or its patrol context is busy. A slot runs these steps in order.

1. Usage reports are charged (see Deficits and bookings).
2. Every partition that is not backlogged loses its credit: ``D = min(D, 0)``.
3. The round clock advances, and at the end of a round every backlogged partition
   below its cap gains ``weight * 256 + 32``, up to the cap.
4. Requests and values are formed.
5. Every engine grants one requesting channel.
6. Surplus grants are passed for up to eight steps.
7. Every channel holding a grant accepts one and picks the buffer to send.
8. Accepted pairs are committed and sent to the buffer unit as ``load_command_t``.

Ready verdicts and usage reports that arrive before a slot samples are part of that
slot, and ``in_flight_i`` is sampled with them. Ranks used in steps 4 to 7 are those
after steps 1 to 3.

Round clock
~~~~~~~~~~~

Credit is handed out at the rate at which the engines deliver cycles, so that a
partition's credit tracks the share it is owed in real time. A partition counts in the
round when it is backlogged and was not capped at the previous slot. Its round credit
is ``weight * 256 + 32``, where 32 is the round bonus, and ``L`` sums the round
credits of the partitions that count. The round clock ``R`` is 0 after reset. At every
slot the matcher sets ``R = min(R, L) + 48`` (four engines times 12 cycles). When ``L``
is not zero and ``R >= L``, every partition that counts gains its round credit and
``R`` drops by ``L``. With the weights 4, 1, 2, 4, 8, 1, 2, 4 a round is 6,912 engine
cycles, which the engines deliver in 1,728 cycles.

A round raises ``D`` to at most the cap, ``6 * 256 * weight``, and leaves a deficit
that is already at or above the cap unchanged (after a weight was lowered). A partition
whose ``D`` is at or above its cap after a slot is capped, and it leaves the round in
the next slot. The credit that it cannot take is therefore handed to the others
instead of being lost. When capped partitions stayed in the round, the engine cycles
they could not use were taken by the others as free grants and charged in full, while
the capped partitions' credit was discarded. Every partition then drifted into debt,
by 24.5 to 30.8 rounds of its weight over 1,640,000 cycles of the weighted run, on its
way to the debt floor (section Rules tried).

The bonus gives every partition the same few cycles per round on top of its weighted
credit. A light partition's share in a window is moved by about 8% by a single hard
decode, and the bonus gives it that margin. It also moves the share that each weight
buys away from ``w / W`` (see Measurement, and the interface specification, section
Engine shares).

The clamp to ``L`` keeps a shrinking backlog from releasing a burst of rounds that
were timed for a larger one. Credit is kept by backlog rather than by a ready buffer
because a busy partition spends most of its time without one. With two buffers and
about 3,000 cycles from read issue to load end, its buffers are ready for only a few
hundred cycles of each read.

Credited and free decodes
~~~~~~~~~~~~~~~~~~~~~~~~~

A partition whose rank is above zero at the sample has credit, and every decode it is
granted in that slot is charged in full when it ends. A partition without credit may
still take an engine that no partition with a higher value requests, with three limits.

* A buffer whose booked cost is above 8,192 cycles (a long decode, for example a soft
  decode with a limit of 25 or more) is not offered until its partition has credit,
  unless no other partition backlogged at the sample has an engine of its mask in its
  own mask. Such a lone partition is offered its long decodes without credit. The ready
  verdict records whether a buffer is long when it enters the table, from the
  partition's limits at that time.
* Of the long decodes of one partition, only the oldest ready one is offered in a slot.
  Credit is tested once per slot, so without this limit a partition with a few cycles
  of credit could take four soft decodes of 18,280 cycles in one slot.
* A decode granted without credit is charged in full when another partition that was
  backlogged at the sample has that engine in its mask. Otherwise, when no other
  partition may use the engine, it is a free decode and is charged only down to zero,
  ``D = max(D - cycles, min(D, 0))``.

The third limit lets a partition use engines that no other partition may use without
paying for them later, and charges every other decode to the partition that takes it,
because it could have gone to another. Charged only down to zero, partition 0 would
take its short hard steps without paying for them. The first limit keeps the soft
decodes of a partition in trouble, which hold an engine for about 18,000 cycles each,
inside its credit.

The exception for a lone partition is needed because the cap is below the booked cost
of a soft decode. A partition of weight 4 holds at most 6,144 cycles of credit, and a
soft decode at limit 60 books 19,584, so such a partition has credit for one long
decode at a time. Without the exception such a partition runs one soft decode at a
time while the other three engines stand idle. Every long decode that a lone partition
takes without credit is a free decode by the third limit, because no other backlogged
partition may use its engines. Note that a partition that becomes backlogged while a
lone partition holds every engine with long decodes waits for the first of them to
end, up to about 18,000 cycles.

Note that the value counts half of the bookings and credit counts all of them, so a
partition without credit can have a higher value than one with credit, and win an
engine from it. The grant then counts as one without credit and is charged in full.

Long decodes and the spare input half
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matcher keeps, per engine, the loads it committed whose usage report has not yet
arrived (at most two, oldest first), each marked long or short and credited or not.
An engine whose oldest such load is long counts as not free, even when
``engine_free_i`` is high. Its spare input half stays empty until the long decode
ends, and the engine then idles for one load (about 160 cycles). Without this rule a
short decode granted into that half would wait behind the long one for up to 18,000
cycles, and its partition would lose that much of its share in the window.

Requests and values
~~~~~~~~~~~~~~~~~~~

A ready buffer is offered when it is not long, or when it is the oldest long buffer of
its partition and the partition either has credit or is alone. A partition is alone
when no other partition that is backlogged at the sample has an engine of its mask in
its own mask. The oldest long buffer of every partition is marked at the sample.
Channel ``i`` requests engine ``j`` when it holds an offered buffer whose partition
has bit ``j`` set in its engine mask and engine ``j`` is free. An engine is free when
its ``engine_free_i`` is high, no load command for it was committed in an earlier slot
whose load has not started, and its oldest outstanding load is not long. An engine
granted in one slot is therefore never free in the next slot.

The value of a partition is ``(D - floor(B / 2)) >>> s``, where ``s`` is 3 for weights
8 to 15, 2 for 4 to 7, 1 for 2 and 3, and 0 otherwise. The value of a request is the
highest value among the partitions of channel ``i``'s offered buffers that may use
engine ``j``. The shift by the leading power of two of the weight compares partitions
in rounds of credit rather than in cycles, so that a light partition with credit is
not held back behind a heavy one that holds more cycles of it. Half of each booking is
counted because a booked decode usually uses a fraction of its booked cost.

Grant
~~~~~

Every engine with at least one requester grants the requester with the highest value.
Ties go to the first tied channel found scanning upward from ``(start + 2j) mod 8``
and wrapping, so the pointers of the four engines are two channels apart and all move
with ``start``.

Grant passing
~~~~~~~~~~~~~

Passing runs for steps 1 to 8. In each step every channel that holds two or more
grants passes exactly one of them, and all passes of a step are computed from the
state at the start of that step and move together. A channel can receive several
grants in one step. A channel is ungranted when it holds no grant. Each grant
remembers the channel that sent it (none after the grant phase) and the step at which
its holder received it (0 after the grant phase).

A channel ``i`` holding several grants chooses as follows.

1. If a held grant has an ungranted requester, it takes the first such engine in the
   order ``start mod 4``, ``start + 1``, and so on, and passes it to the nearest
   ungranted requester of that engine downstream (``i + 1``, ``i + 2`` and so on,
   wrapping).
2. Otherwise it takes, among held grants whose engine has a requester other than
   ``i`` and other than the grant's sender, the one it received earliest. Ties go to
   the first in engine order from ``start mod 4``. The grant goes to the nearest such
   requester downstream.
3. Otherwise it passes nothing in this step.

Channels that did not request an engine are passed over and never hold its grant.
This departs from the paper, where a grant moves only to the adjacent input. That
rule assumes every input requests every output, and with sparse requests a chain stops
at the first channel that did not request the engine. Rule 2 moves a grant on when no
ungranted channel wants it, so that a channel further along can free one of its own
grants in a later step. The sender exclusion stops two channels from handing one
grant back and forth.

Accept and buffer choice
~~~~~~~~~~~~~~~~~~~~~~~~

Every channel holding at least one grant accepts the engine with the highest value.
Ties go to the first in engine order from ``start mod 4``. The channel then considers
its offered buffers that may use the accepted engine, picks the partition with the
highest value among them (ties go to the first partition in order from ``start``) and
sends that partition's oldest offered buffer, which is the one whose verdict arrived
first.

Commit
~~~~~~

For every accepted pair the partition's bookings grow by the decode's maximum cost, the
engine records the load, and a load command is sent. The buffer leaves the ready set.
Load commands of one slot leave in channel order.

The costs of a slot's loads are summed per partition in the commit cycle, registered,
and added to ``B`` in the next cycle, which is the sample cycle of the following slot.
The register keeps the cost of each load and the sum per partition off the path into
``B``. The rank sampled by the following slot and the ``RANK`` register count the
registered sums, so no decision and no read sees the delay.

.. list-table:: Iteration limit and booked cost of a load
   :header-rows: 1
   :widths: 25 35 40

   * - Ladder step
     - Iteration limit in the job
     - Booked cost (engine cycles)
   * - 0 to 7
     - ``hard_limit``
     - ``(limit + 1) * 320 + 64``
   * - 8
     - ``soft_limit``
     - ``(limit + 1) * 320 + 64``
   * - 9 (raw)
     - 0
     - 384

Deficits and bookings
---------------------

.. list-table:: Per-partition counters
   :header-rows: 1
   :widths: 18 22 60

   * - Counter
     - Format
     - Behaviour
   * - ``D``
     - signed, 20 bits
     - Reset to 0. A round raises it to at most ``6 * 256 * weight``. Subtractions stop
       at -82,176.
   * - ``B``
     - unsigned, 18 bits
     - Reset to 0. Grows in the cycle after a commit, shrinks in the cycle after a usage
       report. Never below zero.
   * - rank
     - signed, 21 bits
     - ``D - B``, read through the partition's ``RANK`` register. Costs committed in the
       previous cycle are counted in ``B``.

An engine sends a usage report when a decode stops. It carries the partition, the
iteration limit of the job and the engine cycles from decode start to decode end. The
sums of the reports of one cycle are registered, and in the next cycle the booked cost
is taken back out of ``B`` and the cycles are charged to ``D``, first the sum over the
decodes charged in full, ``D = max(D - cycles, -82,176)``, then the sum over free ones,
``D = max(D - cycles, min(D, 0))``. Booking the full cost at the grant matters because
a grant fills an engine's spare input half long before the decode starts, and a
partition must not collect further grants on credit it has already spent.

The floor is four times the largest booked cost, ``4 * (64 * 320 + 64)``. A partition
is granted a credited decode only while ``D > B``, and ``B`` covers every decode it has
in flight, so credited decodes alone take ``D`` below zero by at most the decodes of
one slot, which is less than the floor. Decodes granted without credit and charged in
full add debt without such a bound. A partition that takes the engines while another
partition that may use them is backlogged without a ready buffer is charged for all of
them, until the other partition reaches its cap and leaves the round. Its debt is
therefore at most the credit that the others gain up to their caps, which can pass the
floor when several heavy partitions are in flight without ready buffers (for example
patrol contexts waiting for their budget). The charges beyond the floor are then lost. The model test
``test_heavy_partition_returns_after_cap`` keeps a partition of weight 15 in flight
without a buffer for 48,000 cycles while one of weight 1 takes every engine, and the
light partition then receives 108.9% of its share in the 100,000 cycles after the heavy
one has returned. Without ``round_uncapped`` (section Rules tried) the light partition
reaches the floor after 22,860 cycles and receives nothing for 200,000 cycles after the
return.
The assertion ``FloorOnlyInDebt`` in ``pgh_match`` checks that only a partition that is
already in debt reaches the floor.

The engine-cycle counters (``ENGINE_CYCLES[p]``) are kept apart from the deficits.
Every cycle, each counter adds the number of engines whose busy output names its
partition, and it wraps at 32 bits. The cycles that one decode adds are listed in the
interface specification (section Engine shares).

Buffer quotas
-------------

Each partition ``p`` has a quota (the most reads it may have issued) and a reserve
(buffers kept free for it while it holds fewer). ``claimed[p]`` counts the reads
issued by ``p`` whose buffers are not yet released, and ``held[p]`` the buffers bound
by ``p`` and not yet released, so ``held[p] <= claimed[p]``. Partition ``p`` can issue
a read when both of the following hold.

* ``claimed[p] < quota[p]``.
* ``claimed[p]`` plus the sum of ``reserve[q]`` over every other partition ``q`` is
  less than 16.

A read binds its buffer at the first beat of its first transfer (interface
specification, section Buffer binding). Partition ``p`` can bind a buffer when all of
the following hold.

* ``held[p] < claimed[p]``.
* The number of free buffers is greater than the sum, over every other partition
  ``q``, of ``max(reserve[q] - held[q], 0)``.
* No raised reserve is waiting, or ``held[p]`` is below both its reserve and its new
  reserve.

Neither rule looks at the partition's ``enable``, which stops admission only. At most
one read is issued and one buffer bound per cycle. A read whose descriptor word is
lost at issue returns its claim without binding. A buffer is released exactly once,
either at the end of its engine load (when the engine accepts the last column) or by a
release verdict from the ladder, and the release ends both its claim and its binding.
A release of a free buffer, a second release and a release by both paths are assertion
failures. ``reserve`` is the reserve in force. A raised reserve comes into force only
when the free buffers cover what every partition lacks of its new reserve (interface
specification, section Buffer quotas and reserves). The free buffers therefore always
cover every outstanding reserve, so a partition below its reserve with a read waiting
binds at once.

Both rules are decided from registers of the buffer unit. It registers each partition's
quota and its room (16 less the other reserves) from the active settings, so these lag
the settings by one cycle. The register file flags each apply check in the cycle in which
it decides, one cycle before new settings can appear. In the cycle after every check,
accepted or refused, no partition issues a read, every partition at or above its reserve
in force is held back from binding as if a raised reserve were waiting, and no raised
reserve comes into force. A read is therefore never issued against settings that are no
longer in force.

Buffer supply
-------------

A partition can only use engine cycles for which it has a buffer ready, so its
buffers must arrive at least as fast as its share of the engines consumes them. A read
counts in the quota from its issue until the end of its engine load, and its buffer is
held for the same time less the sense, from the first beat of its transfer. A partition owed ``e`` engines whose decodes take ``C`` engine cycles each
finishes a decode every ``C / e`` cycles, so it holds ``e * H / C`` buffers on average,
where ``H`` is the hold time. A hard decode at the operating point takes
``C`` = 1,200 engine cycles (3.8 iterations of 304 cycles plus fill). The rule by which
software sizes quotas and reserves from these figures is in the interface
specification (section Buffer quotas and reserves).

.. list-table:: Buffer hold of a hard read, partitions of weight 4 and 8 (make isolation-trace)
   :header-rows: 1
   :widths: 55 20 25

   * - Part of the hold
     - Cycles
     - Unit
   * - Sense of the page
     - 1,600
     - sequencer
   * - Transfer of 1,184 beats and the verdict
     - 1,189
     - ``pgh_chan``, ``pgh_ladder``
   * - Wait for an engine with a free input half
     - 479 to 1,330
     - ``pgh_match``
   * - Engine load
     - 148
     - ``pgh_llr``
   * - Hold ``H`` used for sizing, from the issue
     - 3,600
     -

The wait runs from the verdict to the first column, 479 cycles for partition 4 and 1,216
and 1,330 for partitions 7 and 3. Partitions of weight 1 and 2 wait longer for an engine
(2,205 to 6,952 cycles in the same run), because their few buffers are often ready
while partitions with more credit are granted first. The wait is part of the hold, so
the sizing uses the hold of partitions that are served at their share.

A channel port takes a new command only when none of its requests is still sensing,
which is from the first beat of the final transfer of the read it is receiving. The
sequencer senses one page at a time, so a command taken earlier would start its sense
no sooner and would only hold a place in the quota idle for up to one more sense time.
The next sense still runs while the current page is transferred, so the channel keeps
its rate.

Keeping all four engines busy with hard decodes takes ``4 * H / C`` = 12 reads in
flight, of which about 7 hold a buffer at a time. The rest covers rounding each
reserve up, the extra read of every quota, and soft reads, which bind their buffer at
the center transfer and hold it for two more senses and three transfers.

Isolation measurement
---------------------

The isolation target is judged on engine cycles. The share of partition ``p`` in a
window is

``share[p] = E[p] / ((w[p] / W) * E)``

where ``E[p]`` is the growth of ``ENGINE_CYCLES[p]`` over the window, ``E`` is the
growth summed over every partition, ``w[p]`` is the weight of ``p`` and ``W`` sums the
weights of the partitions that are backlogged in the window. Windows are 100,000 cycles
long. The first starts 50,000 cycles after the first doorbell, and a new one starts
every 10,000 cycles after that. A run must judge at least ten windows. Ten windows that
overlap span only 190,000 cycles, about ten of partition 0's soft decodes, so ``make
isolation-long`` runs the weighted scenario for 40 windows on vector seeds 1 and 2 and
judges both runs in the same way. It is not part of ``make test``.

A partition counts as backlogged in a window when it is backlogged (as defined under
Decision slot) in every cycle of the window and keeps one weight throughout. A window
in which some partition is backlogged for only part of the time, or changes weight,
is printed but not judged. The target is met when, in every judged window, every
backlogged partition except the one forced into soft decode reaches at least 95%.

The target is judged with quotas and reserves sized by weight as the buffer supply
rule gives them. A run with other settings (for example every quota at 4 and every
reserve at 2) is printed as a figure and does not judge the target.

System model
~~~~~~~~~~~~

``model/pgh_model/schedule.py`` runs the matcher model of this chapter inside a model
of the channels, the buffer quotas, the engines and the ladder, slot by slot, and
measures the shares as above. ``model/simulate_isolation.py`` runs the scenarios of
the isolation target, each with seeds 1 to 5 and 20 windows, and prints every
partition's lowest share, partition 0 included, with the losses of the lowest window
(``--losses`` prints them for every judged window) and the lowest deficit of every
partition in rounds of its weight. A run takes 15 to 60 seconds, depending on the load
of the machine. Partition 0 reads a dead die with weight 4, one hard step at limit 8 and
a soft step at limit 60, and partitions 1 to 7 read good dies at a hard limit of 20.
The model uses these figures.

.. list-table:: System model settings
   :header-rows: 1
   :widths: 55 45

   * - Item
     - Value
   * - Sense, transfer per sense
     - 1,600 and 1,184 cycles, three senses for a soft read
   * - Reads per channel
     - a new read is issued once every earlier read of the channel has begun its final
       transfer, round-robin among partitions that can claim
   * - Claim and buffer
     - the claim from read issue to load end, the buffer from the first beat of the
       first transfer (the center transfer of a soft read) to load end, one channel
       after another from a rotating pointer
   * - Engine load
     - 148 cycles after the slot
   * - Hard decode on a good die
     - 3, 4 or 5 iterations (mean 3.84) of 304 cycles, plus 40
   * - Contexts
     - 4 for partition 0, 16 for the others
   * - Quotas and reserves
     - reserve ``max(1, ceil(4 * w / W_all * 3,600 / 1,200))``, quota one more

.. list-table:: Lowest share of a judged partition over seeds 1 to 5, rules of this chapter (python3 model/simulate_isolation.py)
   :header-rows: 1
   :widths: 40 15 45

   * - Scenario
     - Lowest share
     - Where
   * - Weights 1, 2, 4, 8, 1, 2, 4 on partitions 1 to 7
     - 98.3%
     - partition 3 (weight 4), seed 4, window 14
   * - All weights 4
     - 98.5%
     - partition 6, seed 1, window 15
   * - Partition 0 on engines 0 and 1 only
     - 98.4%
     - partition 4 (weight 8), seed 5, window 1
   * - Partition 4 idle from cycle 200,000 to 350,000
     - 97.4%
     - partition 4 (weight 8), seed 3, window 30 (first window after its return)
   * - Weights and quotas of partitions 4 and 5 swapped at cycle 200,000
     - 98.6%
     - partition 5 (weight 8 after the swap), seed 4, window 30
   * - Every quota 4 and every reserve 2 (figure only)
     - 56.0%
     - partition 4 (weight 8), seed 3, window 13

The model meets the target in every scenario, by at least 2.4 points. Partition 0 receives 59% to 100% of its
own share in a window.

Where the shares are lost
~~~~~~~~~~~~~~~~~~~~~~~~~

The loss of a judged partition in a judged window is its shortfall, the fair share
``(w[p] / W) * E`` minus the engine cycles it received. The partitions above their
share hold exactly what the others lack, so each shortfall is split among them in
proportion to their excess. The part held by partition 0 is counted as such. For
every other partition the part covered by its decodes granted without credit counts as
free grants, and the rest as credited grants, which includes grants won on value or
tie. Two further columns are not part of the split: the cycles in which the partition
had credit and was backlogged without a ready buffer (starved), and the engine cycles
left idle in those cycles. The idle column was zero in the lowest window of every run,
so it is left out of the table.

.. list-table:: Losses of the lowest window per scenario, rules of this chapter, seeds 1 to 5 (python3 model/simulate_isolation.py)
   :header-rows: 1
   :widths: 22 14 10 12 12 10 10 10

   * - Scenario
     - Window, partition
     - Share
     - Shortfall
     - Partition 0
     - Free
     - Credited
     - Starved
   * - Weighted
     - 14, 3 (seed 4)
     - 98.3%
     - 1,015
     - 0
     - 822
     - 193
     - 24
   * - Equal weights
     - 15, 6 (seed 1)
     - 98.5%
     - 770
     - 0
     - 770
     - 0
     - 312
   * - Engine mask
     - 1, 4 (seed 5)
     - 98.4%
     - 1,930
     - 0
     - 1,930
     - 0
     - 0
   * - Idle and back
     - 30, 4 (seed 3)
     - 97.4%
     - 3,150
     - 0
     - 3,150
     - 0
     - 1,548
   * - Weight change
     - 30, 5 (seed 4)
     - 98.6%
     - 1,718
     - 0
     - 1,718
     - 0
     - 0

No lowest window loses cycles to partition 0. The partitions above their share hold
what the lowest one lacks through decodes granted without credit, which the engines
give to whichever partition has a buffer ready when the partition with credit has none.
A hard decode of about 1,200 cycles is 8% of a weight-1 partition's share in a window,
so these shares move by a few points with the phase of the decodes. After its idle
spell partition 4 returns with no credit, and it reaches its share within the first
judged window.

Rules tried
~~~~~~~~~~~

Each rule below can be switched in the system model (``--rules``, names as in the first
column). The first seven are on by default, because they are built. ``none`` first
switches every rule off, and ``charge_shared=0`` switches off one rule.

.. list-table:: Rules of the system model
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - Behaviour
   * - ``short_hold``
     - The quota counts a read from its issue, the buffer is bound at the first beat of
       its first transfer, and the transfer waits while no buffer may be bound (built)
   * - ``charge_shared``
     - A decode granted without credit is charged in full when another backlogged
       partition may use the engine by its mask, and down to zero otherwise (built)
   * - ``credit_cap=n``
     - A round raises ``D`` to at most ``n * 256 * weight`` (built with 6)
   * - ``round_bonus=n``
     - Every backlogged partition gains ``weight * 256 + n`` per round, and a round
       lasts the sum of these over the backlogged partitions (built with 32)
   * - ``round_uncapped``
     - A partition that was at its cap after the previous slot neither counts in the
       round nor gains from it (built)
   * - ``one_long``
     - Only the oldest ready long decode of a partition is offered in a slot (built)
   * - ``lone_long``
     - A partition that shares no engine with another backlogged partition is offered
       its long decodes without credit (built)
   * - ``confine``
     - A partition without credit is not offered an engine that a backlogged partition
       with credit may use
   * - ``debt_rounds=n``
     - A free decode is charged down to ``-n * 256 * weight`` instead of zero
   * - ``charge_booked``
     - A long decode is charged its booked cost instead of its cycles
   * - ``supply_by_value``
     - A channel issues the read of the partition with the highest value among those
       that can claim, instead of round-robin
   * - ``return_start=n``
     - A partition that becomes backlogged again starts at ``v << s``, where ``s`` is its
       weight shift and ``v`` is taken from the values of the previous slot of the
       partitions already backlogged: 1 the lowest, 2 the highest, 3 halfway between
       them, 4 their mean. With 5 it starts at its weight times their summed estimate
       ``D - B / 2`` divided by their summed weight
   * - ``return_debt``
     - With ``return_start``, a returning partition keeps its own debt when it is lower
   * - ``return_trim=n``
     - When a partition becomes backlogged again, every other backlogged partition keeps
       at most ``n`` rounds of credit
   * - ``charge_owed``
     - With ``charge_shared``, a decode is charged in full only when the other partition
       has credit and is below its cap
   * - ``round_early``
     - A round also ends when no backlogged partition below its cap has credit
   * - ``shared_floor=n``
     - A decode charged in full under ``charge_shared`` is charged down to
       ``-n * 256 * weight`` at most
   * - ``charge_ready``
     - With ``charge_shared``, a decode is charged in full only when another partition
       offered a buffer for that engine in the same slot

.. list-table:: Lowest share over seeds 1 to 5, rules switched on from none (python3 model/simulate_isolation.py --rules none,...)
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Rules
     - Weighted
     - Equal
     - Mask
     - Idle
     - Weight change
   * - ``none`` (rules before this change)
     - 92.5%
     - 95.5%
     - 92.6%
     - 75.0%
     - 90.6%
   * - ``charge_shared``
     - 84.4%
     - 95.4%
     - 78.2%
     - 22.6%
     - 70.0%
   * - ``confine``
     - 90.2%
     - 91.7%
     - 81.8%
     - 80.4%
     - 88.4%
   * - ``debt_rounds=4``
     - 86.0%
     - 95.4%
     - 90.6%
     - 75.1%
     - 88.9%
   * - ``charge_booked``
     - 92.8%
     - 95.9%
     - 92.8%
     - 80.3%
     - 89.9%
   * - ``supply_by_value``
     - 90.6%
     - 94.9%
     - 92.6%
     - 80.3%
     - 90.3%
   * - ``short_hold``
     - 88.3%
     - 94.5%
     - 90.4%
     - 87.9%
     - 90.3%
   * - ``short_hold,charge_shared``
     - 90.5%
     - 91.4%
     - 88.4%
     - 84.4%
     - 90.5%
   * - ``short_hold,charge_shared,credit_cap=8``
     - 90.6%
     - 95.7%
     - 91.9%
     - 82.1%
     - 80.1%
   * - ``short_hold,charge_shared,credit_cap=8,round_bonus=32,charge_booked``
     - 97.5%
     - 96.7%
     - 97.5%
     - 80.1%
     - 88.9%
   * - ``short_hold,charge_shared,credit_cap=8,round_bonus=32``
     - 96.7%
     - 94.8%
     - 94.7%
     - 86.3%
     - 93.1%
   * - ``short_hold,charge_shared,credit_cap=8,round_bonus=64`` (seeds 1 to 3 in the
       last two scenarios)
     - 91.1%
     - 92.8%
     - 94.8%
     - 90.6%
     - 94.7%
   * - ``short_hold,charge_shared,credit_cap=4,round_bonus=32`` (seeds 1 to 3 in the
       last two scenarios)
     - 99.7%
     - 94.9%
     - 98.7%
     - 78.1%
     - 95.9%
   * - ``short_hold,charge_shared,credit_cap=6,round_bonus=32`` (set S)
     - 97.5%
     - 97.8%
     - 95.9%
     - 92.4%
     - 95.9%
   * - S and ``return_start=1``
     - 97.5%
     - 97.8%
     - 95.9%
     - 92.2%
     - 87.1%
   * - S and ``return_start=2``
     - 97.5%
     - 97.8%
     - 95.9%
     - 94.6%
     - 95.9%
   * - S and ``return_start=3``
     - not run
     - not run
     - not run
     - 93.3%
     - 95.9%
   * - S and ``return_start=4``
     - not run
     - not run
     - not run
     - 93.9%
     - 95.5%
   * - S and ``return_start=5``
     - not run
     - not run
     - not run
     - 95.5%
     - 93.8%
   * - S and ``return_trim=1``
     - not run
     - not run
     - not run
     - 90.9%
     - 90.9%
   * - S and ``charge_owed``
     - 95.3%
     - 97.0%
     - 95.0%
     - 90.5%
     - 90.5%
   * - S and ``round_early``
     - 84.5%
     - 87.3%
     - 83.3%
     - 73.2%
     - 83.5%
   * - S and ``shared_floor=8``
     - 97.2%
     - 97.8%
     - 96.9%
     - 95.5%
     - 93.8%
   * - S and ``round_uncapped``
     - 98.2%
     - 93.5%
     - 96.7%
     - 98.2%
     - 98.2%
   * - S and ``round_uncapped,one_long``
     - 98.5%
     - 98.0%
     - 98.2%
     - 94.4%
     - 94.4%
   * - S, channel model of the built short hold
     - 94.1%
     - 98.8%
     - 96.8%
     - 90.4%
     - 94.1%
   * - S and ``round_uncapped,one_long`` (built), channel model of the built short hold
     - 98.3%
     - 98.5%
     - 98.4%
     - 97.4%
     - 98.6%

Rows above the last two were measured with the earlier channel model, in which two
reads were outstanding on a channel at any time, a soft read bound its buffer at its
final transfer and waiting transfers bound in channel order. The last two rows follow
the channel ports and the buffer unit as built (section System model).

Charging the free grants alone sends the light partitions into debt, which they pay
back while starved. Confining them idles engines, and the light partitions then lose
the margin that the free grants gave them against their own decode grain. The short
hold removes the starved cycles, after which partition 0's excess is the largest loss.
The cap discards credit that a partition could not spend, and the bonus moves every
share toward the light partitions, which gives them the margin for their decode grain.

None of the return rules reaches 95.5% in both the idle and the weight change
scenarios. Starting a returning partition at the lowest value puts it behind every
other partition, and at the highest value ahead of them, because partition 0 usually
holds the highest value. ``return_start=5`` comes closest but needs a divider. Set S
also has a fault that its 20 windows do not show. The credit that partition 0 loses
at its cap is taken by the others as decodes charged in full, so every other partition
drifts into debt. In 150 windows of the weighted scenario (seed 1, 1,640,000 cycles),
every partition of set S reaches 24.5 to 30.8 rounds of its weight in debt. At that
rate partition 4 reaches the floor (40 rounds at weight 8) after about 2,700,000
cycles (42 ms), and after that the floor and not the weights sets the shares. The same drift is what partition 4 meets when it returns after its idle
spell, since it returns at zero while the others are in debt. With ``round_uncapped``
the credit of a capped partition goes to the others through shorter rounds. In the
same run the built rules keep every deficit above 8.4 rounds of debt (13.2 for
partition 0 after a soft decode), and the lowest share over the 150 windows is 98.0%
(``python3 model/simulate_isolation.py weighted --seeds 1 --windows 150``, with
``--rules none,short_hold,charge_shared,credit_cap=6,round_bonus=32`` for set S).
That closes the idle case without a return rule. With it alone, partition
0 took two soft decodes on a few cycles of credit in one slot and 129.6% of its share
in a window of the equal-weight run (seed 5), where partition 2 fell to 93.5%, and
``one_long`` prevents that.

Choice
~~~~~~

The matcher is built with ``charge_shared``, ``credit_cap=6``, ``round_bonus=32``,
``round_uncapped``, ``one_long`` and ``lone_long``, and the buffer unit and the channel
ports with ``short_hold``. These are the defaults of the model, which keeps the other rules so
that the figures above can be repeated. No return rule is built: a partition that
becomes backlogged again starts with the credit it has, which is zero or a debt. The
set reaches 97.4% or more in all five scenarios over seeds 1 to 5.

``lone_long`` changes none of these figures, because in the five scenarios every
partition stays backlogged and shares its engines with the others. When partitions 1
to 7 stop at cycle 200,000 of the weighted scenario, partition 0 alone keeps 2.22
engines busy on average from cycle 300,000 to 540,000 with the rule and 0.96 without
it (seeds 1 and 2, ``python3 model/simulate_isolation.py alone --seeds 2``, with
``--rules lone_long=0`` for the second figure). Its four contexts limit it to about two
engines.

The model shows the following limits of the built set, which the five scenarios do
not judge.

.. list-table:: Lowest share over seeds 1 to 3 in further cases, built rules (python3 model/simulate_isolation.py heavy narrow retries --seeds 3)
   :header-rows: 1
   :widths: 60 15 25

   * - Case
     - Lowest share
     - Where
   * - Weights 1, 5, 1, 1, 1, 1, 1, 1, partition 0 in soft decode (heavy)
     - 88.7%
     - partition 1 (weight 5), seed 2, window 4
   * - Weighted scenario with partition 7 on engine 3 only (narrow)
     - 71.0%
     - partition 7, seed 2, window 18
   * - Weighted scenario with seven retries before partition 0's soft step (retries)
     - 96.3%
     - partition 4 (weight 8), seed 1, window 0

The bonus alone holds a partition of weight 5 among seven of weight 1 to 94.6% of
``w / W``, because it is owed 39.4% and not 41.7% of the engines. A partition of that
weight also books more engine cycles than its cap of credit, so it rarely has credit. A
partition on one engine loses that engine for 18,280 cycles to each soft decode of
partition 0 that lands on it.

A buffer bound at the first beat always frees, which the short hold relies on. While a
transfer waits for a buffer its channel is blocked, but every bound buffer belongs to a
read that is transferring, waiting for its verdict, ready or loading. None of these
waits for another buffer. A soft read binds at its center transfer, and its low and
high transfers follow on the same channel without another bind. A ready buffer is
granted in bounded time, because engines free and a partition with a ready buffer is
backlogged, so it gains credit every round until it reaches its cap. Every bound buffer is therefore released
in bounded time. The waiting read is one of its partition's claims, so by the claim
bound the partition holds fewer than 16 minus the other reserves. Once the other
partitions' buffers above their reserves have drained, the free buffers exceed what
they still lack, and the waiting transfer may bind. Waiting transfers are picked in
round-robin order of channel, so while it may bind, at most seven picks of other channels
come before its own. Neither
``enable`` nor quiesce stops a bind. The argument needs loads to end, so after a code
table fault the transfers wait until the table is reloaded. The model runs the case in
which every buffer is held while a transfer wants one
(``test_short_hold_keeps_quotas_and_pool`` in ``model/tests/test_schedule.py``), and the
buffer unit tests run it in ``pgh_llr``, ``pgh_chan`` and ``pgh_ladder``.

At the top level, ``make isolation`` runs the weighted scenario with quotas and
reserves by the supply rule (quotas 3, 2, 2, 3, 5, 2, 2, 3, reserves 2, 1, 1, 2, 4, 1,
1, 2) and judges all of its 10 windows. On the built rules it gives 98.3% (partition
4, window 2), against 97.4% or more in the system model (section Top-level breakdown).
What the scenarios leave out is the retirement of contexts in descriptor order (section
Top-level runs in the model). Every descriptor that the testbench publishes completes.
After the last descriptor of the other partitions has retired, partition 0 completes
its remaining 13 pages in 119,500 cycles, with the rule for a lone partition (section
Credited and free decodes). ``make throughput`` gives 58.4 corrected
user bits per cycle overall for eight partitions and 58.6 for one.

Top-level breakdown
~~~~~~~~~~~~~~~~~~~

Every isolation run prints, below each window line of its report, where the engine
cycles of that window went. The testbench takes the breakdown every cycle and only
reads. It uses the top-level nets and three sets of RTL registers: the context states
of the ladder (``entry_q``), the ready table of the matcher (``table_q``) and the slot
state of each channel port (``control_q``). The sense windows of a read come from the
sequencer model. You can extract the table with
``grep -E '^(#|part|chan|pool) ' build/top/runs/isolation.log``, and its first lines name
the columns.

.. list-table:: Breakdown records, one per window
   :header-rows: 1
   :widths: 15 85

   * - Record
     - Contents
   * - ``part``
     - Per partition: engine cycles received and the fair share, cycles with a ready
       buffer in the matcher table, cycles backlogged and with credit (rank above zero),
       the credited cycles split by where the oldest unfinished read stood, the mean and
       largest claims and bound buffers with the quota and reserve in force, and the
       reads taken by the channel ports
   * - ``chan``
     - Per channel: reads taken from each partition, and the percentage of cycles with a
       request outstanding in the sequencer, with a sense running, with a beat taken and
       with a first beat waiting for a buffer
   * - ``pool``
     - Mean busy engines, and the mean and lowest number of free buffers

The split places a credited cycle without a ready buffer in one of these states: no
unfinished read in any context, queued while the partition cannot claim, queued while
its channel holds another partition's read, queued behind its own read, issued and
waiting behind the channel's earlier read, sensing, transferring, waiting to bind and
waiting for the verdict. A credited cycle with a ready buffer counts as ready but not
granted. A read is unfinished until the matcher grants it, and the oldest is the one
queued first for its current step.

``make isolation`` meets the target, with a lowest share of 98.3% (partition 4, window
2). Partition 4 receives 98.3% to 102.1% over the ten windows. The eight sequencer
models draw their beat gaps from the simulator's single random stream, so any change
that alters the order of the draws also changes the traffic, and each run is one
sample.

.. list-table:: Window 2 of make isolation (engines 99.6% busy, 2.8 buffers free on average)
   :header-rows: 1
   :widths: 12 10 10 14 14 12 14 14

   * - Partition
     - Weight
     - Share
     - Cycles over fair share
     - Ready buffer
     - Credit
     - Claims (quota)
     - Held (reserve)
   * - 0
     - 4
     - 79.5%
     - -12,576
     - 100.0%
     - 277
     - 2.90 (3)
     - 2.71 (2)
   * - 1
     - 1
     - 122.4%
     - 3,434
     - 89.7%
     - 1,772
     - 1.91 (2)
     - 1.38 (1)
   * - 2
     - 2
     - 107.9%
     - 2,409
     - 62.3%
     - 4,861
     - 1.91 (2)
     - 1.09 (1)
   * - 3
     - 4
     - 102.4%
     - 1,447
     - 70.9%
     - 3,012
     - 2.78 (3)
     - 1.70 (2)
   * - 4
     - 8
     - 98.3%
     - -2,143
     - 40.7%
     - 19,122
     - 4.04 (5)
     - 2.13 (4)
   * - 5
     - 1
     - 118.0%
     - 2,761
     - 93.8%
     - 3,261
     - 1.98 (2)
     - 1.38 (1)
   * - 6
     - 2
     - 107.8%
     - 2,382
     - 71.8%
     - 6,088
     - 1.97 (2)
     - 1.18 (1)
   * - 7
     - 4
     - 103.7%
     - 2,281
     - 65.5%
     - 6,291
     - 2.72 (3)
     - 1.63 (2)

In window 2 partition 4 lacked 2,143 engine cycles and partition 0 lacked 12,576. The
engines were busy in 99.6% of the cycles, so these cycles went to the six other
partitions, which received 1,447 to 3,434 cycles each above their share (about 210 to
500 of them in place of partition 4). Partition 4 had a ready buffer in only 40.7% of
the cycles, against 89.7% and 93.8% for the partitions of weight 1, whose claims stayed
close to their quota of 2. Whenever partition 4 had no buffer ready, a free engine went
to whoever had one. Every channel had a request outstanding in 96.0% to 99.6% of the
cycles and a first beat waiting for a buffer in 12.8% to 22.2%, and partition 4 was
given 14 to 16 of the 42 to 45 reads of each channel (119 in all, against about 121 for
its share). Its claims averaged 4.04 of its quota of 5 and its bound buffers 2.13 of its
reserve of 4, so a read spent about 1,600 cycles from its issue to its binding, about
one sense. Partition 4 had credit in 19,122 cycles. In 11,494 of them it had no ready
buffer, and in the other 7,628 its ready buffer was not granted. Without a ready buffer,
its oldest unfinished read was transferring in 5,508 cycles, blocked by its quota in
2,866, sensing in 2,502, queued while its channel held another partition's read in 329
and not yet admitted in 242. The rank of a busy partition is at or below zero in most
cycles, so the split describes only a small part of the window.

.. list-table:: Window 17 of the weight change run, isolation_weight (engines 96.4% busy, 7.25 buffers free on average)
   :header-rows: 1
   :widths: 12 10 10 14 14 12 14 14

   * - Partition
     - Weight
     - Share
     - Cycles over fair share
     - Ready buffer
     - Credit
     - Claims (quota)
     - Held (reserve)
   * - 0
     - 4
     - 101.0%
     - 618
     - 100.0%
     - 381
     - 2.81 (3)
     - 2.61 (2)
   * - 1
     - 1
     - 209.4%
     - 16,218
     - 38.7%
     - 0
     - 1.57 (2)
     - 1.05 (1)
   * - 2
     - 2
     - 145.4%
     - 13,476
     - 18.9%
     - 0
     - 1.52 (2)
     - 0.78 (1)
   * - 3
     - 4
     - 82.7%
     - -10,292
     - 10.5%
     - 39,257
     - 1.59 (3)
     - 0.77 (2)
   * - 4
     - 1
     - 170.8%
     - 10,504
     - 30.0%
     - 0
     - 1.22 (2)
     - 0.71 (1)
   * - 5
     - 8
     - 58.4%
     - -49,383
     - 12.1%
     - 65,861
     - 2.14 (5)
     - 1.05 (4)
   * - 6
     - 2
     - 149.9%
     - 14,809
     - 18.3%
     - 0
     - 1.56 (2)
     - 0.82 (1)
   * - 7
     - 4
     - 106.8%
     - 4,046
     - 11.4%
     - 25,657
     - 1.98 (3)
     - 0.95 (2)

In the weight change run partition 5 reached 58.4% in window 17, after it had taken
weight 8 from partition 4. It lacked 49,383 engine cycles, and with partition 3 short
by 10,292 as well, partitions 1, 2, 4 and 6 received 10,504 to 16,218 cycles each above
their share, partition 7 4,046 and partition 0 618. Partition 5 had credit in 65,861
cycles and no ready buffer in 58,524 of them. Its oldest unfinished read was then
queued while its channel held another partition's read in 31,322 cycles, sensing in
13,121, transferring in 9,691 and blocked by its quota in 4,290. Neither its quota nor
the pool held it back, because its claims averaged 2.14 of 5 and 7.25 buffers were
free on average. The channels did. In this window 59 of the 69 reads of partition 5
went to channels 0, 2, 4 and 6, which it shared with partitions 7, 3, 4 and 1 (62, 32,
27 and 17 reads, those of partition 4 on channels 2 and 6 alone). The ladder issues the
reads of a channel from its partitions in round-robin order, whatever their weight. The
even channels had a request outstanding in 96.7% to 100% of the cycles and the odd
ones, which served mainly partitions 2 and 6 (35 and 36 reads), in 67.5% to 76.5%. Its share needs
about 118 reads. The placement comes from the vectors, which deal descriptors to the
channels in turn across the partitions that still have some. In the weight change run
the partitions run out at different points, and while six or two partitions are left
each keeps to four channels of one parity, and while four are left to two. The vectors
of ``make isolation`` do not do this within its judged windows, where partition 4
reads 12 to 17 times on every channel. The system model gives the contexts of each
partition to the channels in turn, so it spreads every partition over all of them.

Top-level runs in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scenarios above spread the reads of every context over the channels in turn, draw
iteration counts at random and free a context as soon as its last decode ends. You can
instead drive the model (``model/isolation_vectors.py``) from the vector file of a
top-level run, which it reads as the testbench does::

    make isolation-model

This runs ``python3 model/simulate_isolation.py --vectors`` on the vectors of
``isolation`` and ``isolation_weight`` and takes a few seconds per run once the reads are
decoded. The first run decodes every descriptor with the model's ladder and decoder on its
stored page (about 2 and 4 CPU-minutes) and keeps the reads in a ``.reads.json`` file beside
the vectors. The engine cycles of the decodes must add up to the vector file's engine line
of every partition. The model then follows the rules below.

.. list-table:: Vector-driven system model
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - Settings
     - Weight, mask, quota, reserve, limits and number of host contexts from the
       partition lines
   * - Descriptors
     - In ring order, each on its own channel. The testbench publishes up to 16 past the
       last record it has read, 4 cycles after the record, and the block admits a
       descriptor 17 cycles after it is published. This delay was not measured on this
       design
   * - Reads and decodes
     - Every channel read of every descriptor in ladder order, each decode taking the
       engine cycles of its usage report (interface specification, section Engine
       shares), 68 for a raw job
   * - Read issue
     - Per channel round-robin among partitions whose oldest queued read may claim,
       taken once every open request has delivered the first beat of its final transfer
   * - Sequencer
     - One sense of 1,600 cycles at a time from the cycle after the issue, three for a
       soft read, and transfers of 1,184 beats without gaps in request order, the first
       beat two cycles after it is presented
   * - Buffers
     - Claimed at the issue, bound at the first beat of the first transfer (the center
       transfer of a soft read), one channel after another from a rotating pointer. A
       raised reserve waits as the buffer unit does
   * - Verdict
     - 6 cycles after the last beat
   * - Slot inputs
     - A slot sees the verdicts, usage reports and load ends of earlier cycles only,
       because the matcher samples registered inputs
   * - Load
     - The command leaves at the sample of the next slot, one per cycle in channel order.
       The engine takes the first column 4 cycles after the command and one column per
       cycle after that, and the last of the 148 columns releases the buffer
   * - Decode start
     - The cycle after the last column, or after the usage report of the decode before it
   * - Retirement
     - In descriptor order, 593 cycles after the last decode (``--retire-cycles``)
   * - Weight change
     - From cycle 150,000 after the first doorbell, partition 4 applies the settings of
       partition 5 once its contexts have drained, and then partition 5 those of
       partition 4

The model writes the breakdown of the top-level tables, line for line, to
``build/top/isolation/model_<test>.txt``. When ``top_<test>.txt`` is in the same folder, or
the run log in ``build/top/runs``, it prints the judged shares of both side by side and
fails unless the lowest shares are within one point and every judged share within two.

No document gives the time from the last decode to retirement, the time from the last
beat to the verdict or the time that the buffer unit takes to send the first column. The
first covers the BCH decode, the sector and record writes and the testbench's poll. The
model takes all three as fixed times (``TRACED_RETIRE_CYCLES``, ``VERDICT_DELAY`` and
``FIRST_COLUMN_DELAY``), and the testbench's publish and fetch times as well. The
retirement time of 593 cycles is not the median of the trace of this design, which is
606 cycles (section Event traces). The system scenarios of
``model/pgh_model/schedule.py`` retire after 1,200 cycles (``SCENARIO_RETIRE_CYCLES``),
so that their figures in this chapter compare with the rules tried on them.

Event traces
^^^^^^^^^^^^

The two runs can also be compared event by event::

    make isolation-trace

This runs the ``isolation`` test with ``+trace=build/top/isolation/top_isolation.trace``,
the model with ``--trace``, which writes ``model_isolation.trace`` beside its table, and
``model/compare_traces.py`` on both. Each trace line holds the cycle from the first
doorbell, the event and its fields. The testbench names a read by its context and the
model by its descriptor index, and the comparison maps both to the descriptor through its
NAND address.

.. list-table:: Trace events
   :header-rows: 1
   :widths: 15 85

   * - Event
     - Fields
   * - ``queued``
     - Channel, partition, context, step, when a read enters the queue of its channel
   * - ``issue``
     - Channel, partition, context, step, die, block, page and codeword index of a read
       that the channel takes, then the partitions with a queued read on that channel and
       the partitions that may claim (bit masks). The testbench samples the masks in the
       cycle of the take, after the ladder has chosen, so the comparison rebuilds both
       from the other events
   * - ``present``, ``request``
     - Channel, partition, context and step of a command when the ladder first presents
       it, and channel and read kind of a request that the sequencer accepts (testbench
       only)
   * - ``bind``, ``verdict``
     - Partition and buffer at the first beat, and the buffer, channel, partition,
       context, step and verdict of a finished read
   * - ``slot``, ``ranks``
     - At the sample of every slot, the free engines that the slot may request (bit mask,
       after the pending loads and long decodes) and the ``engine_free_i`` inputs, and the
       ranks of partitions 0 to 7 as one hex word of 21 bits per partition, partition 0
       lowest
   * - ``load``, ``fill``, ``filled``, ``start``, ``usage``
     - Engine, buffer, partition, context, step and limit of a load command at its
       handshake, the engine at its first and last column and at the decode start, and
       engine, partition and cycles of a usage report
   * - ``posted``, ``retired``
     - Partition and count, when the testbench publishes descriptors and reads records

The sequences of reads differ from the first issues on, because the block admits the
descriptors one by one as they are fetched, about one every 3 cycles, while the model
admits all of them at cycle 0. The comparison therefore measures the rules that the model
takes as given, and the time that each descriptor spends in each phase. It cuts both traces
where the model's ends, after the last judged window, and counts the reads issued from
cycle 50,000 to 20,000 cycles before that end.

.. list-table:: Timing rules, top level against the model (make isolation-trace)
   :header-rows: 1
   :widths: 60 20 20

   * - Rule
     - Top level
     - Model
   * - Channel issues that take the first partition after the previous one among those
       with a queued read that may claim
     - 587 of 588
     - 592 of 593
   * - Retirement after the last decode, median (10% to 90%)
     - 606 (550 to 806)
     - 593 (593 to 593)
   * - Next load command of an engine after its usage report, median
     - 19
     - 19
   * - Next decode start of an engine after its usage report, median
     - 1
     - 1

The comparison also splits the time of every read from its verdict to its decode start.
The first step ends at the first slot that samples after the verdict with a free engine
in the partition's mask, and the second at the slot that grants the read, one period
before its load command. The third and fourth steps end at the first and last column
that the engine takes, and the fifth at the decode start, which waits for the decode
already in the engine.

.. list-table:: Mean cycles per read of partition 4 from verdict to decode start, top level against the model (make isolation-trace)
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Top level
     - Model
   * - Verdict to the first slot with a free engine
     - 200
     - 209
   * - To the granting slot
     - 263
     - 407
   * - To the first column
     - 16
     - 16
   * - To the last column
     - 147
     - 147
   * - To the decode start
     - 862
     - 877

Partition 4 waits 263 cycles at the top level and 407 in the model from the first slot
with a free engine to its grant. In this step partitions 1, 2, 3 and 5 to 7 differ by
28 to 659 cycles, and partition 0, whose 10 reads in the span wait about 27,000 cycles
for their grant, by 190. The ranks sampled by the slots differ more. Partition 4 has
credit in 17.7% of the slots at the top level and in 9.3% in the model, with mean ranks
of -7,406 and -8,129 engine cycles. The largest difference is that of partition 1, with
credit in 2.3% and 11.8% of the slots.

.. list-table:: Mean cycles per descriptor of partition 4 by phase, top level against the model (make isolation-trace)
   :header-rows: 1
   :widths: 40 30 30

   * - Phase
     - Top level
     - Model
   * - Reads issued
     - 198
     - 204
   * - Queued, from entry to issue
     - 3,447
     - 3,554
   * - Issue to verdict
     - 2,795
     - 2,794
   * - Verdict to load command
     - 468
     - 629
   * - Load command to usage report
     - 2,038
     - 2,055
   * - Usage report to retirement
     - 4,609
     - 4,310

Most of the time from the last decode to retirement is the wait for older descriptors,
because records retire in descriptor order.

Breakdown
^^^^^^^^^

The breakdown tables of ``make isolation`` and ``make isolation-model`` compare as
follows. The top-level run gives 98.3% (partition 4, window 2).

.. list-table:: Mean breakdown of partition 4 per window of isolation (cycles unless said), top level against the model (make isolation-model)
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - Top level
     - Model
   * - Share
     - 100.1%
     - 100.4%
   * - Cycles with a ready buffer
     - 40,981
     - 53,965
   * - Backlogged with credit
     - 16,174
     - 9,180
   * - Starved (credit, no ready buffer)
     - 10,422
     - 6,352
   * - Of these, no descriptor admitted
     - 194
     - 0
   * - Queued, blocked by quota
     - 2,165
     - 232
   * - Queued behind another partition's read
     - 265
     - 151
   * - Issued, behind the channel's earlier read
     - 11
     - 10
   * - Sensing
     - 2,231
     - 2,278
   * - Transferring
     - 5,519
     - 3,682
   * - Waiting for the verdict
     - 30
     - 0
   * - Ready but not granted
     - 5,752
     - 2,648
   * - Reads claimed, buffers held (mean)
     - 4.1, 2.2
     - 4.3, 2.4
   * - Reads issued
     - 120.0
     - 119.8

The breakdown counts only cycles in which the partition has credit, so a supply that
runs short shows in every queue state at once. In the model partition 4 claims and holds
about as many buffers and issues as many reads as at the top level, but it has a ready
buffer in 53,965 cycles per window against 40,981, and credit in 9,180 against 16,174,
of which it is starved in 6,352 against 10,422. At the top level more of the starved
cycles fall on reads blocked by the quota (2,165 against 232) and on transfers (5,519
against 3,682). The partitions of weight 1 and 2 held credit with a ready buffer that
was not granted for 9,721 to 12,804 cycles per window in the model, against 1,917 to
4,223 at the top level.

.. list-table:: Judged shares of both runs, top level against the model (make isolation-model)
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Top level
     - Model
   * - ``isolation``, lowest share
     - 98.3% (partition 4, window 2)
     - 97.9% (partition 4, window 7)
   * - ``isolation``, largest window difference
     -
     - 8.3 points (partition 5, window 1)
   * - ``isolation``, mean window difference
     -
     - 2.26 points
   * - ``isolation``, judged shares within two points
     -
     - 39 of 70
   * - ``isolation_weight``, lowest share
     - 58.4% (partition 5, window 17)
     - 71.7% (partition 5, window 26)
   * - ``isolation_weight``, windows judged
     - 13 of 30
     - 11 of 30
   * - ``isolation_weight``, largest window difference
     -
     - 38.5 points (partition 1, window 23)

In ``isolation`` the largest difference of a window is 6.2, 8.3, 3.1, 3.6, 6.9, 6.8, 2.8,
4.5, 6.4 and 7.8 points in windows 0 to 9, and the mean difference is 1.2 to 3.0 points
per window.

In ``isolation_weight`` both runs judge window 0 and windows 17 to 25, after the weights
have changed. The top level also judges windows 14 to 16, and the model window 26. In
windows 17 to 25 the model gives partition 5, now at weight 8, 74.2% to 85.4% of its
share against 58.4% to 68.4% at the top level, and partition 3 81.7% to 91.9% against
82.7% to 102.9%. The shares of these windows differ by 11.5 points on average, so the
model does not predict the weight change run. The top-level run of ``isolation_weight``
(``make isolation-scenarios``) took 222 CPU-seconds.

In ``isolation`` the lowest share of the model is within one point of the top level (0.4
points below), but single shares differ by up to 8.3 points, against two, so ``make
isolation-model`` fails. The model is also not stable against its retirement time. Over
550 to 675 cycles in steps of 25 its lowest share of ``isolation`` is 97.2%, 94.5%,
85.8%, 90.2%, 99.0% and 86.1% (``python3 model/simulate_isolation.py --vectors
build/top/vectors/isolation.txt --tables build/top/isolation --retire-cycles
550,575,600,625,650,675``). Times of 585, 590, 593 and 596 cycles all give 97.9%, and 599
cycles gives 85.8%. At the top level the retirement times of the 149 descriptors that
no older one held back run from 546 to 39,884 cycles, 59 of them from 546 to 574 and 48
from 600 to 649, which the fixed time of the model does not follow. The load command,
the columns and the decode start agree to the cycle in the traces, and the retirement
time does not.


Measured matching quality
-------------------------

The matching target is a maximum-size matching in at least 98% of slots, judged
against SciPy's ``maximum_bipartite_matching`` on random request matrices whose 32
bits are each set with probability 1/2 and whose values are random. Half of the
matrices draw values from the full rank range and half from -2 to 2, so that the tie
rules are exercised. The model gives the following figures.

.. list-table:: Model matching quality
   :header-rows: 1
   :widths: 40 20 20 20

   * - Request density
     - 1/4
     - 1/2
     - 3/4
   * - Rules of this chapter
     - 99.897%
     - 99.992%
     - 100.000%
   * - Adjacent passing only, as in the paper
     - 66.852%
     - 71.709%
     - 88.089%

Each figure is over 100,000 matrices (``judge_matching.py --figures 100000``). The
vector file of the matcher unit test, with 56 directed and 100,000 random cases,
reaches 99.990% (10 misses). As a check of the model, a single iteration with random
grant and accept and no passing matches 0.683 of the ports at N = 4 and 0.656 at
N = 8, against 1 - (1 - 1/N)^N = 0.684 and 0.656.

Test vectors
------------

``model/write_match_vectors.py`` writes four files into ``build/match`` (``--out``
changes the folder). ``--count`` sets the number of random decision cases (CI uses
100,000, which takes about 10 seconds).

``match_core_cases.txt`` holds one decision per line: ``start``, the request matrix as
8 hex digits (bit ``4i + j`` is channel ``i`` requesting engine ``j``), 32 signed
decimal values (index ``4i + j``, present even where there is no request and to be
ignored there) and the 8 accepted engines that the model expects, -1 for none. The
directed cases come first. They cover the review's grant ping-pong, a chain that wraps
from channel 7 to channel 1 over a channel that never requested, a chain that needs
rule 2, full and empty matrices with every value tied, and extreme values.

``model/judge_matching.py`` reads the case file and a results file from the RTL (one
line of 8 accepted engines per case). It fails any matching that grants an engine
twice or grants an unrequested pair, reports mismatches against the model, prints the
maximum-size fraction of the RTL's own results with the first 20 misses as matrices,
and ends with ``N passed, M failed``. It exits nonzero when a check fails or the
fraction is below 0.98. ``--model`` judges the model's column instead.

``match_slot_cases.txt``, ``match_slot_asymmetric_cases.txt`` and
``match_slot_rules_cases.txt`` drive the whole matcher slot by slot. Lines are read in this order.

.. list-table:: Slot file lines
   :header-rows: 1
   :widths: 45 55

   * - Line
     - Meaning
   * - ``config <p> <mask hex> <weight> <hard_limit> <soft_limit>``
     - Settings of partition ``p``, 8 lines before the first slot. A line between
       slots takes effect when the next slot samples
   * - ``slot <k> <engine_free hex> <in_flight hex>``
     - Start of slot ``k`` and the ``engine_free_i`` and ``in_flight_i`` values it
       samples
   * - ``ready <buffer> <channel> <partition> <context> <step>``
     - A decode verdict, delivered in file order before the slot samples
   * - ``usage <engine> <partition> <limit> <cycles>``
     - A usage report, applied before the slot samples
   * - ``expect <channel> <engine> <buffer> <partition> <context> <step> <limit>``
     - A load command committed in this slot, in channel order
   * - ``rank <8 signed values>``
     - Rank of every partition after the commit
   * - ``end``
     - End of the slot

An engine granted in slot ``k`` stays low in ``engine_free`` for the 160 cycles of its
load and while both input halves are full. The mixed run (8,000 slots) has bursty
partitions with different masks and weights, partition 0 in soft decode through its
middle half, and idle stretches in which every engine frees up and every partition
that holds no buffer drops out of the backlog. It must see replenishes, lost credit,
and credit kept or granted without a ready buffer. The asymmetric run (20,000 slots)
keeps partition 0 (weight 15, engine 0 only) and partition 1 (weight 1, all engines)
backlogged, so partition 1 runs on engines 1 to 3 as free decodes and partition 0's
deficit reaches its cap.

The rules run (16,000 slots) first keeps partition 2 (weight 15) in flight without a
ready buffer until its deficit reaches its cap, while partition 3 (weight 1) takes every
engine without credit and is charged in full. At slot 12,000 a weight change gives
partition 2 weight 2 and partition 3 weight 8, and then partition 0 sends soft decodes
at limit 60, partition 5 sends decodes at limit 28, and partitions 4 to 7 switch between
idle and backlogged. From slot 14,000 only partition 0 sends decodes, most of them soft,
and the others drop out of the backlog as their loads end. It must see replenishes, lost
credit, a capped deficit, the weight change, an engine held behind a long decode, long
decodes held back for credit and behind an older long decode of their partition, grants
without credit charged in full, and long decodes granted without credit to a partition
that is alone. No
run reaches the debt floor, and the assertion ``FloorOnlyInDebt`` checks every charge
instead.
