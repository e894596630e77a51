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
   gains ``weight * 256`` (saturating).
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
partition's credit tracks the share it is owed in real time. The round clock ``R``
is 0 after reset. At every slot the matcher forms ``L = 256 * W``, where ``W`` sums the
weights of the backlogged partitions, and sets ``R = min(R, L) + 48`` (four engines
times 12 cycles). When ``W`` is not zero and ``R >= L``, every backlogged partition
gains ``weight * 256`` and ``R`` drops by ``L``. With the weights 4, 1, 2, 4, 8, 1,
2, 4 a round is 6,656 engine cycles, which the engines deliver in 1,664 cycles.

The clamp to ``L`` keeps a shrinking backlog from releasing a burst of rounds that
were timed for a larger one. Credit is kept by backlog rather than by a ready buffer
because a busy partition spends most of its time without one. With two buffers and
about 3,000 cycles from read issue to load end, its buffers are ready for only a few
hundred cycles of each read.

Earlier versions replenished when no partition with a ready buffer had a positive
rank. That made the round length depend on bookings and on which partitions happened
to wait, so a light partition could wait two rounds of about 7,000 cycles for its
next decode. At the earlier quantum of 16,384 one round was also longer than the
measurement window.

Credited and uncredited decodes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A partition whose rank is above zero at the sample has credit, and every decode it is
granted in that slot is charged in full when it ends. A partition without credit may
still take an engine that no partition with credit requests, because its values are
lower, but two limits apply.

* A buffer whose booked cost is above 8,192 cycles (a long decode, for example a soft
  decode with a limit of 25 or more) is not offered until its partition has credit.
  The ready verdict records this when it enters the table, from the partition's limits
  at that time.
* A decode granted without credit is charged only down to zero,
  ``D = max(D - cycles, min(D, 0))``. It neither adds debt nor removes debt that was
  already there.

The second limit lets a partition use engines that would otherwise idle, such as
engines in its mask that no other partition may use, without paying for them later.
When such decodes ran the partition into debt, it was starved while it paid the debt
back after the others returned. The first limit keeps the soft decodes of a partition
in trouble, which hold an engine for about 18,000 cycles each, inside its credit.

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

A ready buffer is offered when its partition has credit or the buffer is not long.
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
     - Reset to 0. Additions saturate at 524,287. Subtractions stop at -82,176, which
       the rules never reach.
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
is taken back out of ``B`` and the cycles are charged to ``D``, first the sum over
credited decodes,
``D = max(D - cycles, -82,176)``, then the sum over uncredited ones,
``D = max(D - cycles, min(D, 0))``. Booking the full cost at the grant matters because
a grant fills an engine's spare input half long before the decode starts, and a
partition must not collect further grants on credit it has already spent.

The floor is four times the largest booked cost, ``4 * (64 * 320 + 64)``. A partition
is granted a credited decode only while ``D > B``, and ``B`` covers every decode it has
in flight, so at most the decodes of one slot (four, each at most 20,544 cycles) can
take ``D`` below zero before it has credit again. The floor is therefore a guard, and
the assertion ``FloorNeverReached`` in ``pgh_match`` checks that no charge reaches it.

The engine-cycle counters (``ENGINE_CYCLES[p]``) are kept apart from the deficits.
Every cycle, each counter adds the number of engines whose busy output names its
partition, and it wraps at 32 bits.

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

.. list-table:: Buffer hold of a hard read, partitions of weight 4 and 8 (make isolation)
   :header-rows: 1
   :widths: 55 20 25

   * - Part of the hold
     - Cycles
     - Unit
   * - Sense of the page
     - 1,600
     - sequencer
   * - Transfer of 1,184 beats and the verdict
     - 1,190
     - ``pgh_chan``, ``pgh_ladder``
   * - Wait for an engine with a free input half
     - 620 to 710
     - ``pgh_match``
   * - Engine load
     - 148
     - ``pgh_llr``
   * - Hold ``H`` used for sizing, from the issue
     - 3,600
     -

Partitions of weight 1 and 2 wait longer for an engine (a mean hold of 3,900 to 7,500
cycles in the same run), because their few buffers are often ready while partitions
with more credit are granted first. The wait is part of the hold, so the sizing uses
the hold of partitions that are served at their share.

A channel port takes a new command only when none of its requests is still sensing,
which is from the first beat of the final transfer of the read it is receiving. The
sequencer senses one page at a time, so a command taken earlier would start its sense
no sooner and would only hold a place in the quota idle for up to one more sense time.
The next sense still runs while the current page is transferred, so the channel keeps
its rate. The figures of the table were measured before the buffer was bound at the
first beat, when it was held from the issue.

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
(``--losses`` prints them for every judged window). A run takes 5 to 40 seconds,
depending on the load of the machine. Partition 0 reads a dead die with weight 4, one
hard step at limit 8 and a soft step at limit 60, and partitions 1 to 7 read good dies
at a hard limit of 20. The model uses these figures.

.. list-table:: System model settings
   :header-rows: 1
   :widths: 55 45

   * - Item
     - Value
   * - Sense, transfer per sense
     - 1,600 and 1,184 cycles, three senses for a soft read
   * - Reads outstanding per channel
     - 2, issued round-robin among partitions that can reserve
   * - Buffer held
     - from read issue to load end (about 3,000 cycles)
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
     - 92.5%
     - partition 5 (weight 1), seed 5, window 15
   * - All weights 4
     - 95.5%
     - partition 7, seed 4, window 13
   * - Partition 0 on engines 0 and 1 only
     - 92.6%
     - partitions 1, 5 and 6 in four of the five seeds
   * - Partition 4 idle from cycle 200,000 to 350,000
     - 75.0%
     - partition 4 (weight 8), seed 2, window 30 (first window after its return)
   * - Weights and quotas of partitions 4 and 5 swapped at cycle 200,000
     - 90.6%
     - partition 4 (weight 1 after the swap), seed 4, window 36
   * - Every quota 4 and every reserve 2 (figure only)
     - 56.2%
     - partition 4 (weight 8), seed 1, window 7

The model therefore misses the target in every scenario but the equal-weight one.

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
     - 15, 5 (seed 5)
     - 92.5%
     - 1,147
     - 644
     - 504
     - 0
     - 24
   * - Equal weights
     - 13, 7 (seed 4)
     - 95.5%
     - 2,254
     - 2,253
     - 1
     - 0
     - 1,392
   * - Engine mask
     - 17, 6 (seed 1)
     - 92.6%
     - 2,271
     - 1,587
     - 683
     - 0
     - 11,604
   * - Idle and back
     - 30, 4 (seed 2)
     - 75.0%
     - 30,570
     - 0
     - 3,235
     - 27,335
     - 3,060
   * - Weight change
     - 36, 4 (seed 4)
     - 90.6%
     - 1,446
     - 1,446
     - 0
     - 0
     - 852

Partition 0 takes up to 117% of its own share in a window of the weighted and masked
runs.
Its hard step is short, so it is granted without credit and charged only down to zero,
and each of its soft decodes holds an engine for 18,280 cycles, so its share in one
window moves by about 12% with the phase of its decodes. Partitions of weight 2 have
credit and no ready buffer for 12,000 to 20,000 cycles of every window, and the engines
then go to partitions without credit. After the idle spell, partition 4 loses to the
credit that the others kept while it was away. The partitions of weight 1 lose most in
relative terms because their share in a window is about 15,000 engine cycles, so a
single hard decode of about 1,200 cycles moves it by 8%.

Rules tried
~~~~~~~~~~~

Each rule below can be switched on in the system model (``--rules``, names as in the
first column). None is built, and the matcher and buffer unit follow the rules of this
chapter.

.. list-table:: Rules of the system model beyond those built
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - Behaviour
   * - ``charge_shared``
     - A decode granted without credit is charged in full when another backlogged
       partition may use the engine by its mask, and down to zero otherwise
   * - ``confine``
     - A partition without credit is not offered an engine that a backlogged partition
       with credit may use
   * - ``debt_rounds=n``
     - A decode granted without credit is charged down to ``-n * 256 * weight``
   * - ``charge_booked``
     - A long decode is charged its booked cost instead of its cycles
   * - ``supply_by_value``
     - A channel issues the read of the partition with the highest value among those
       that can reserve, instead of round-robin
   * - ``short_hold``
     - The quota counts a read from its issue, but the buffer is taken at the first
       beat of the page's final transfer, and the transfer waits while no buffer may
       be taken
   * - ``credit_cap=n``
     - A round raises ``D`` to at most ``n * 256 * weight``
   * - ``round_bonus=n``
     - Every backlogged partition gains ``weight * 256 + n`` per round, and a round
       lasts the sum of these over the backlogged partitions

.. list-table:: Lowest share over seeds 1 to 5 (python3 model/simulate_isolation.py --rules ...)
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Rules
     - Weighted
     - Equal
     - Mask
     - Idle
     - Weight change
   * - none (this chapter)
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
   * - ``short_hold,charge_shared,credit_cap=6,round_bonus=32``
     - 97.5%
     - 97.8%
     - 95.9%
     - 92.4%
     - 95.9%

Charging the free grants alone sends the light partitions into debt, which they pay
back while starved. Confining them idles engines, and the light partitions then lose
the margin that the free grants gave them against their own decode grain. The short
hold removes the starved cycles (24 or fewer per window), after which partition 0's
excess is the largest loss. Without the short hold the best set below falls to 82.4%
in the weighted run and 44.5% after the idle spell.

The best set found is ``short_hold,charge_shared,credit_cap=6,round_bonus=32``. It
reaches 95.9% or more in four scenarios and 92.4% after the idle spell, in window 32,
where partitions 3, 6 and 7 lose about 4,000 cycles each to decodes granted without
credit while partition 4 returns. The bonus moves every share toward the light
partitions (a weight-1 partition is owed 4.2% of the engines instead of 3.8%, a
weight-8 one 30.1% instead of 30.8%), which gives them the margin for their decode
grain. The cap discards credit that a partition could not spend, and partition 0,
whose soft reads hold a buffer for three senses, is the partition that loses most of
it. In the weighted run partition 0 then gets 68% to 101% of its share in a window
instead of 89% to 117%, which the target allows because its own share is not judged. A cap of 4 rounds holds it lower
still and fails after the idle spell.

Choice
~~~~~~

No set of rules reaches 95.5% in all five scenarios, so none is chosen for the
matcher, and the isolation target stays missed. The rules of this chapter remain
those built. The model keeps every rule of the table so that the figures above can be
repeated. Of the best set, the short hold changes the buffer unit and the channel
ports, and the other three change the matcher only.

A buffer bound at the first beat always frees, which the short hold relies on. While a
transfer waits for a buffer its channel is blocked, but every bound buffer belongs to a
read that is transferring, waiting for its verdict, ready or loading. None of these
waits for another buffer. A soft read binds at its center transfer, and its low and
high transfers follow on the same channel without another bind. A ready buffer is
granted in bounded time, because engines free and a partition with a ready buffer is
backlogged, so it gains credit every round. Every bound buffer is therefore released
in bounded time. The waiting read is one of its partition's claims, so by the claim
bound the partition holds fewer than 16 minus the other reserves. Once the other
partitions' buffers above their reserves have drained, the free buffers exceed what
they still lack, and the waiting transfer may bind. Waiting transfers bind in
round-robin order of channel, so it binds within eight binds of that point. Neither
``enable`` nor quiesce stops a bind. The argument needs loads to end, so after a code
table fault the transfers wait until the table is reloaded. The model runs the case in
which every buffer is held while a transfer wants one
(``test_short_hold_keeps_quotas_and_pool`` in ``model/tests/test_schedule.py``), and the
buffer unit tests run it in ``pgh_llr``, ``pgh_chan`` and ``pgh_ladder``.

At the top level, ``make isolation`` runs the weighted scenario with quotas and
reserves by the supply rule (quotas 3, 2, 2, 3, 5, 2, 2, 3, reserves 2, 1, 1, 2, 4, 1,
1, 2) and judges all of its 10 windows. It gives a lowest share of 93.8% (partition 2,
window 9), while the weight-1 partitions take 103% to 135% of theirs and partition 0
takes 101.8% to 113.8% of its own. ``make throughput`` gives 57.7 bits per cycle
overall for eight partitions and 58.6 for one.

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
backlogged, so partition 1 runs on engines 1 to 3 without credit and partition 0's
deficit saturates.

The rules run (16,000 slots) first keeps partition 2 (weight 15) in flight without a
ready buffer until its deficit saturates, while partition 3 (weight 1) takes every
engine without credit. In its last quarter a weight change gives partition 2 weight 2
and partition 3 weight 8, partition 0 sends soft decodes at limit 60, partition 5
sends decodes at limit 28, and partitions 4 to 7 switch between idle and backlogged.
It must see replenishes, lost credit, a saturated deficit, the weight change, an
engine held behind a long decode, long decodes held back for credit and grants
without credit. The debt floor cannot be reached by these rules, so no run sees it,
and the assertion ``FloorNeverReached`` checks every charge instead.
