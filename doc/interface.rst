Interface specification
=======================

Pronghorn-LDPC is the read side of a flash controller. It fetches read descriptors
from rings in system memory, reads codewords from eight NAND channels, decodes them
with four LDPC engines and two BCH decoders, and writes corrected 2 KiB sectors and
completion records back to memory. This chapter describes everything you can see at
its ports and registers. The decoding rules are given in the chapter "LDPC code and
decoder", and the matcher rules in the chapter "Engine scheduling".

The block runs on one clock (``clk_i``, 64 MHz) and has one active-low asynchronous
reset (``rst_ni``), which is synchronized inside the block before it releases any
logic.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk_i``
     - in
     - 1
     - Core clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - Register byte address
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - Register data
   * - ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - 4, 3
     - Byte strobes (must be all ones for a write), protection (ignored)
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - Transfer done, error response
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``
     - mixed
     - see below
     - AXI4 manager write channels
   * - ``axi_ar*``, ``axi_r*``
     - mixed
     - see below
     - AXI4 manager read channels
   * - ``chan_req_valid_o``, ``chan_req_ready_i``
     - out, in
     - 8
     - Channel request handshake, one bit per channel
   * - ``chan_req_o``
     - out
     - 8 x 37
     - Channel request (``nand_request_t``)
   * - ``chan_data_valid_i``, ``chan_data_ready_o``
     - in, out
     - 8
     - Channel data handshake
   * - ``chan_data_i``
     - in
     - 8 x 16
     - Channel data beat
   * - ``chan_data_last_i``, ``chan_data_error_i``
     - in
     - 8
     - Last beat of a transfer, sequencer error flag
   * - ``chan_data_tag_i``
     - in
     - 8 x 3
     - Tag of the request that the beat belongs to
   * - ``irq_o``
     - out
     - 1
     - Level interrupt (section Interrupts)

The AXI4 ports carry the usual signal names with an ``axi_`` prefix: address 32 bits,
data 128 bits, ID 4 bits, ``AxLEN`` 8 bits, ``AxSIZE``, ``AxBURST``, ``WSTRB``,
``WLAST``, ``BRESP``, ``RRESP`` and ``RLAST``. ``AxCACHE``, ``AxPROT``, ``AxLOCK``,
``AxQOS`` and user signals are not present and should be tied to zero at the
interconnect.

Operation
---------

You bring the block up as follows.

1. Release reset and wait until ``STATUS.init_done`` is set. The block clears every
   long-lived RAM after reset and accepts no work before that.
2. Load the code table: write ``TABLE_INDEX`` with 0, then the 304 table words to
   ``TABLE_DATA`` in order, then write 1 to ``TABLE_CONTROL.commit``. The block sets
   ``STATUS.table_loaded``.
3. For every partition you use, program the descriptor ring, the completion ring and
   the shadow settings, write 1 to ``PART_CONTROL.apply``, wait until
   ``PART_STATUS.apply_pending`` is clear and check that ``PART_STATUS.apply_refused``
   is clear. Then write 1 to ``PART_CONTROL.enable``.
4. Write descriptors into the ring and advance ``RING_PRODUCER``. Each descriptor
   yields exactly one completion record in the partition's completion ring, in
   descriptor order. Consume records and advance ``CPL_CONSUMER``.

Code table reload
~~~~~~~~~~~~~~~~~

An uncorrectable error in an engine's code table sets ``STATUS.table_fault`` and
``IRQ_STATUS[20]`` and clears ``table_loaded``. The engines finish the codewords they
already hold, and descriptors that wait for an engine stay parked. To reload the
table, poll ``STATUS`` until ``engines_idle`` is set, then write ``TABLE_INDEX`` with
0, the 304 table words and ``TABLE_CONTROL.commit`` as in step 2. The commit sets
``table_loaded``, clears ``table_fault`` and lets the parked descriptors go on.

``engines_idle`` is set while no engine holds a codeword, either decoding or loaded
and waiting to decode. ``TABLE_DATA`` and a ``TABLE_CONTROL`` write with ``commit``
set are refused with ``PSLVERR`` while it is clear, because a decode reads the table
words throughout and a word written under it would corrupt the decode. Codewords decoded with the faulty table complete
with status memory error, and every later one decodes normally.

Descriptor ring
~~~~~~~~~~~~~~~

A partition's descriptor ring holds 2\ :sup:`RING_SIZE` descriptors of 32 bytes at
``RING_BASE``. Ring indices are free-running 16-bit counters. The descriptor with
index ``i`` is at ``RING_BASE + 32 * (i mod 2^RING_SIZE)``. You write
``RING_PRODUCER`` to publish descriptors up to, but not including, that index, and
you must keep ``RING_PRODUCER - RING_CONSUMER`` at or below the ring size. The block
fetches each descriptor with one AXI read burst of two beats and keeps up to four
fetched descriptors per partition. ``RING_CONSUMER`` counts descriptors fetched, so a
ring entry can be rewritten once ``RING_CONSUMER`` has passed it.

.. list-table:: Descriptor (little-endian dwords)
   :header-rows: 1
   :widths: 12 16 72

   * - Dword
     - Bits
     - Field
   * - 0
     - 31:0
     - Destination address of the sector, 16-byte aligned
   * - 1
     - 15:0
     - Tag, returned in the completion record
   * - 1
     - 19:16
     - Channel, 0 to 7
   * - 1
     - 23:20
     - Codeword index within the page, 0 to 7
   * - 1
     - 26:24
     - Die
   * - 2
     - 11:0
     - Block
   * - 2
     - 25:16
     - Page
   * - 3 to 7
     - all
     - Reserved, ignored

A descriptor whose channel or codeword index is 8 or more, or whose destination
address is not 16-byte aligned, is malformed. It is not read and completes in order
with status descriptor error.

Sector
~~~~~~

A successful read writes 2,064 bytes to the destination address: the 2,048 data bytes
followed by the 16 metadata bytes of the codeword. The sector is written with 128-bit
INCR bursts of at most 16 beats that never cross a 256-byte boundary, so no burst
crosses a 4 KiB boundary, with every strobe set. An erased page writes 0xFF to all 2,064
bytes. An uncorrectable codeword (ladder step 9) writes the raw hard-read bytes,
whatever their errors. These bytes are the hard decisions of the LLRs that the step-9
LUT gives, so they equal the bits as read only while that LUT meets the sign limit given
below the partition register table (section Registers). A descriptor error, channel
error or memory error writes no sector, except for the late memory errors that the table
of RAM sources lists (section Safety). After a record with status memory error you must
treat the destination as undefined, whether or not the sector was written.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds 2\ :sup:`CPL_SIZE` records of 16 bytes at ``CPL_BASE``.
The block writes record ``i`` at ``CPL_BASE + 16 * (i mod 2^CPL_SIZE)`` and then
advances ``CPL_PRODUCER``. It writes a record only after every write response of
its sector has returned, so a record you see always describes data that is in
memory. When ``CPL_PRODUCER - CPL_CONSUMER`` equals the ring size the ring is full
and retirement for that partition stops until you advance ``CPL_CONSUMER``. Other
partitions are not affected.

.. list-table:: Completion record (little-endian dwords)
   :header-rows: 1
   :widths: 12 16 72

   * - Dword
     - Bits
     - Field
   * - 0
     - 15:0
     - Tag of the descriptor
   * - 0
     - 19:16
     - Status (table below)
   * - 0
     - 23:20
     - Ladder step that finished the read, 0 to 9, and 0 for a descriptor error
   * - 0
     - 29:24
     - Iterations of the final decode, 0 when there was none, held at 63
   * - 0
     - 30
     - Refresh flag, the read crossed a refresh threshold
   * - 0
     - 31
     - Phase, 1 on the first pass over the ring and inverted on every wrap
   * - 1
     - 14:0
     - Bits corrected by the LDPC decoder in the information part
   * - 1
     - 19:16
     - Bits corrected by the BCH decoder, 0 to 8
   * - 2
     - 31:0
     - Destination address of the descriptor
   * - 3
     - 31:0
     - Zero

Iterations and corrected counts are those of the decode that succeeded. They are zero
for every status other than OK.

.. list-table:: Completion status
   :header-rows: 1
   :widths: 10 24 66

   * - Value
     - Name
     - Meaning
   * - 0
     - OK
     - Sector corrected and written (step 0 to 8)
   * - 1
     - Erased
     - The page is erased, 0xFF written
   * - 2
     - Uncorrectable
     - Every step failed, the raw hard read was written (step 9)
   * - 3
     - Descriptor error
     - Malformed descriptor, nothing read or written
   * - 4
     - Channel error
     - Sequencer error flag, or a framing fault or timeout on the channel while the read
       was outstanding or presented, no sector written
   * - 5
     - Bus error
     - A write response of the sector carried an error
   * - 6
     - Memory error
     - Uncorrectable ECC error in a RAM that held the codeword

Recovery ladder
~~~~~~~~~~~~~~~

Every codeword climbs the ladder until a step succeeds. A step succeeds when the
LDPC decoder stopped on a codeword and the BCH decoder found at most eight errors.

.. list-table::
   :header-rows: 1
   :widths: 12 40 24 24

   * - Step
     - Read
     - Iteration limit
     - Next on failure
   * - 0
     - Hard read at the base offset
     - Hard limit
     - 1, or 8, or 9
   * - 1 to 7
     - Hard read at retry offset ``step - 1``
     - Hard limit
     - Next retry, or 8, or 9
   * - 8
     - Soft sense around the soft offset
     - Soft limit
     - 9
   * - 9
     - Hard read at the base offset
     - None, raw data
     - Not applicable

Steps 1 to ``retry_count`` are used, and step 8 only when ``soft_enable`` is set.
A channel error or memory error completes the read at once with that status. Before
any decode, a step-0 read whose number of zero bits is at or below
``erased_threshold`` completes as erased. Only the step-0 read is checked for an
erased page. A step-0 read that carries the sequencer error flag completes with
channel error and is not checked for an erased page. An erased page whose step-0 read
has more zero bits than ``erased_threshold`` climbs the ladder like a programmed page,
and when every decode fails it completes as uncorrectable at step 9 with its raw read,
which is mostly 0xFF.

A read posts a refresh request, and sets the refresh flag of its record, only when its
sector leaves the BCH decoder without a memory error, after a successful decode and BCH
check or at the raw step. It then posts one when ``refresh_step`` is not zero and the
step is at or above it, when ``refresh_corrected`` is not zero and the LDPC corrected
count is at or above it, or when the read is uncorrectable. A bus error, or a memory
error in a completion slot word (RAM sources 57 and 58), changes the status of the
record but keeps the flag and the request, unless a source-58 error lies in the flag
itself (section Safety). The exception is the descriptor word error
described in section Safety, which drops the request and clears the flag. The section
"Patrol reads and refresh requests" describes the queue that holds these requests.

Channel ports
-------------

Each channel port connects to one ONFI channel sequencer. The block sends a request
and the sequencer returns the page data of one codeword.

.. list-table:: Channel request (``nand_request_t``, most significant field first)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - die
     - 3
     - Die on the channel
   * - block
     - 12
     - Block
   * - page
     - 10
     - Page
   * - codeword
     - 3
     - Codeword index within the page
   * - kind
     - 1
     - 0 hard read, 1 soft sense
   * - offset
     - 5
     - Threshold-offset index, interpreted by the sequencer's vendor table
   * - tag
     - 3
     - Request number on the channel, returned on every beat of the request's data

A hard request returns one transfer of 1,184 beats. A soft request returns three
transfers in the order center, low and high, each of 1,184 beats. Every transfer
ends with ``chan_data_last_i`` on its last beat. Beat ``k`` carries codeword bits
``16k`` to ``16k + 15``, with bit ``j`` of the beat holding codeword bit ``16k + j``.
Transfers return in request order. The block keeps at most two live requests per
channel, a live request being one whose read has no verdict yet, and it sends a request
only after the first beat of the final transfer of every earlier live request has been
accepted. The sequencer can therefore sense the next page while the current one is
transferred, and never holds two live requests that both wait for a sense.

Each port numbers its requests 0 to 7 in the order it presents them and starts again at
0, and it places the number in the ``tag`` field. The sequencer must return the tag of
the request on ``chan_data_tag_i`` with every beat of its data. A tag comes back after
eight requests, so the sequencer must finish or abandon a request before it accepts the
eighth request after it. Present the first beat of a request at the earliest in the
cycle after the sequencer accepts the request.

A transfer ends at its last flag or at beat 1,184, whichever comes first. A beat with
``chan_data_error_i`` fails its read with status channel error and leaves the framing
intact, so the next transfer is received normally. A soft sense whose center or low
transfer carries the flag still receives all three transfers before it completes. A
failed read is never decoded, and its verdict releases its buffer.

Channel faults
~~~~~~~~~~~~~~

The port protects itself against a sequencer that breaks the framing, stops, or sends
data that no live read expects. A beat is taken as data only when its tag is that of
the oldest live read whose request was accepted in an earlier cycle, and only when no
timeout is taken in the same cycle. The port accepts every other beat at once and drops
it, whether it is a stray beat, a late beat of a failed read or a beat with a wrong tag.
A dropped beat fails no read and is not checked for framing or for the error flag.
``chan_data_ready_o`` is low only while a beat of the oldest live read waits for its
buffer, and the port decides this in the cycle from ``chan_data_valid_i`` and
``chan_data_tag_i``.

.. list-table:: Channel faults
   :header-rows: 1
   :widths: 20 80

   * - Fault
     - Condition
   * - Framing
     - A beat taken as data carries a last flag before beat 1,184 of its transfer (early or
       extra last), or beat 1,184 has no last flag (missing last)
   * - Timeout
     - The response timer of the channel is at or above ``CHAN_TIMEOUT``
   * - Dropped beats
     - A run of dropped beats. The run ends at the next beat taken as data or at a dropped
       beat whose tag differs from that of the run.

Each channel has its own response timer. It is cleared in every cycle in which a request
is accepted, a beat is taken as data or the channel has no live read. In every other
cycle it counts, except in a cycle in which a beat of the oldest live read waits for its
buffer, when it holds. Cycles in which a request is presented and not yet accepted and
cycles with dropped beats therefore count. A read stops counting for the timer at the
last beat of its final transfer, even while its verdict is still pending. The timeout is
taken in the first cycle in which the count is at or above ``CHAN_TIMEOUT``, before any
beat of that cycle. A request accepted in cycle ``t`` that never sees a beat times out
in cycle ``t + CHAN_TIMEOUT + 1`` when no beat of an earlier read is taken after ``t``.
Otherwise the count starts again after the last such beat, so a read accepted while the
transfer before it streams times out that much later. A request presented from cycle
``p`` that is never accepted times out in cycle ``p + CHAN_TIMEOUT``. A ``CHAN_TIMEOUT``
of 0 disables the timer. A sequencer that never answers then holds its reads for ever,
and ``STATUS.idle`` stays clear.

A framing fault or a timeout fails every read of the channel that has a request
outstanding or presented. Each completes with status channel error at its current ladder
step and is not retried, however many transfers a soft sense has received, and a
merge-plane memory error of the same read gives way to the channel error. The tags of the
failed reads are retired, so their beats are dropped whenever they come. A request that
is presented at the fault stays presented until the sequencer accepts it, and its data is
dropped too. The port waits for no quiet time. It takes its next command as soon as the
failed request has been accepted and every failed read has its verdict, so the next read
is sent at once and its data is received normally behind any late data of the failed
ones.

Every framing fault, timeout and run of dropped beats counts once in
``CHANNEL_FAULT[c]`` of its channel and sets ``SAFE_IRQ_STATUS.channel_fault``
(section Safety). A timeout and a dropped beat in the same cycle add two. The sequencer
error flag never counts there. A presented request counts as an outstanding channel
transfer for ``STATUS.idle``.

Buffer binding
~~~~~~~~~~~~~~

A read takes its codeword buffer only when its data starts. It counts in its
partition's quota from the cycle the ladder issues it (section Buffer quotas and
reserves), and its channel port binds a buffer for it when the sequencer presents the
first beat of its first transfer. A hard read binds at the first beat of its only
transfer. A soft read binds at the first beat of its center transfer, because the
center transfer is written into plane 0 of the buffer as it arrives. Its low transfer
goes into the port's merge plane and its high transfer is merged into plane 1, so a
soft read holds its buffer through all three transfers and the two senses between
them.

While no buffer may be bound for the read's partition, the port holds
``chan_data_ready_o`` low and the first beat waits. The later requests of the channel
wait behind it. The first beat is accepted two cycles after it is presented at the
earliest. When transfers wait on several channels, the buffers are bound
one per cycle, in round-robin order of channel among the channels whose partition may
bind, so a transfer that may bind is passed over by at most seven binds.

A read binds before any of its beats is checked, so a read that fails on the channel
holds its buffer until its failure verdict releases it. A read whose descriptor word
cannot be read at issue never reaches a channel, and its place in the quota is
returned two cycles after the issue. Every other read binds at its first beat, whatever
its status turns out to be. A read that a channel fault ends before its first beat binds
a buffer for its verdict alone, and the verdict releases that buffer and with it the
read's place in the quota. This bind waits like a first beat while no buffer may be
bound. Neither ``PART_CONTROL.enable`` nor
``CONTROL.quiesce`` stops a bind, so every issued read binds and finishes.
A waiting transfer counts as an outstanding channel transfer for ``STATUS.idle``, and
it ends only when a buffer is released at the end of an engine load or by a verdict.
After a code table fault no load ends, so reload the table before you wait for
``STATUS.idle``, and reset the channel sequencers with the block if you reset it
without a reload.

Codeword layout
~~~~~~~~~~~~~~~

A codeword has 18,944 bits in 148 columns of 128 bits. Codeword bit ``i`` is in column
``i / 128``. Bits 0 to 16,383 are the 2,048 data bytes (byte ``b`` bit ``k`` is bit
``8b + k``), bits 16,384 to 16,511 the 16 metadata bytes in the same order, bits
16,512 to 16,631 the BCH parity, bits 16,632 to 16,639 a zero pad, and columns 130 to
147 the LDPC parity. An erased page reads as all ones.

AXI4 manager
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Transfer
     - Rule
   * - Descriptor fetch
     - ``ARID`` is the partition, ``ARLEN`` 1, ``ARSIZE`` 4, INCR. Fetches of one
       partition are in ring order. Read data may interleave across IDs.
   * - Sector write
     - ``AWID`` 0, ``AWSIZE`` 4, INCR, at most 16 beats, never across a 256-byte
       boundary, all strobes set.
   * - Completion record
     - ``AWID`` 0, one beat, all strobes set, issued only after every ``B`` response
       of its sector.

Because every write uses one ID, write responses return in order. A non-OKAY
response on a sector write completes the descriptor with status bus error. A
non-OKAY response on a descriptor fetch or a completion record write puts the
partition into its error state. The block then sets ``PART_STATUS.error`` and the
partition's bit of ``IRQ_STATUS[15:8]``, and it stops fetching descriptors and
admitting host and patrol reads for that partition. Other partitions go on.

After a failed descriptor fetch, ``RING_CONSUMER`` stays at the failed descriptor, and
the data of the failed fetch and of every later fetch of the partition that was still
outstanding is dropped. Retirement goes on. Contexts admitted before the error are
read, decoded, written and retired in order as usual, so records of the partition can
still be written in its error state. Descriptors that were fetched before the
failed one but not yet admitted wait in the prefetch queue. After the clear they are
admitted first, and fetching starts again at ``RING_CONSUMER``.

A failed completion record write also stops retirement for the partition and does not
advance ``CPL_PRODUCER``. When you clear the error (``PART_CONTROL`` bit 2), the block
writes the same record again at the same index and then goes on retiring in ring
order.

The clear also takes effect while the partition is enabled or has contexts in flight,
so writing 0x5 to an enabled partition clears the error and keeps it enabled. The clear
is ignored while a descriptor fetch of the partition is still outstanding. The block
picks no fetch of the partition in the error state, so the outstanding ones end within
the bus latency. A fetch picked up to the cycle of the error response may still be
presented on the AR channel afterwards, because an address once valid cannot be
withdrawn, and its data is dropped. Read ``PART_STATUS.error`` to check that the clear
took effect.

Registers
---------

Registers are 32 bits wide at word-aligned addresses. An access to an unmapped
address or a write with ``apb_pstrb_i`` not all ones completes with ``PSLVERR`` and
has no effect. A write to a read-only register is ignored without ``PSLVERR``, except
at ``FIRST_ERROR`` (section Safety). Reserved bits read as zero. The register space has
three windows: the global and partition registers from 0x000 to 0x7FF, the patrol
scrub registers from 0x800 to 0xBFF and the safety registers from 0xC00 to 0xFFF. The
global registers are at 0x000 and partition ``p`` has its registers at
``0x100 + 0x80 * p``. The C header ``sw/pgh_regs.h`` gives every offset and field.

In the Access column of the register tables, RC means that any write clears the
register and that a read changes nothing.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50474831
   * - 0x004
     - ``CONTROL``
     - RW
     - [0] quiesce, [1] SRAM scrub enable
   * - 0x008
     - ``STATUS``
     - RO
     - [0] idle, [1] table_loaded, [2] table_fault, [3] init_done, [4] engines_idle
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - [7:0] record written for partition p, [15:8] error of partition p,
       [20] table fault, [21] apply finished
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``TABLE_INDEX``
     - RW
     - [8:0] word index of the next ``TABLE_DATA`` write
   * - 0x018
     - ``TABLE_DATA``
     - WO
     - [30:0] table word, written to every engine, then ``TABLE_INDEX`` increments.
       ``PSLVERR`` while ``engines_idle`` is clear
   * - 0x01C
     - ``TABLE_CONTROL``
     - WO
     - [0] commit, sets ``table_loaded``; [1] unload, clears it. A write with
       ``commit`` set gets ``PSLVERR`` while ``engines_idle`` is clear
   * - 0x020
     - ``CHAN_TIMEOUT``
     - RW
     - [23:0] response timeout of every channel port in cycles, 0 disables the timer.
       Reset value 0x010000 (1.024 ms)
   * - 0x040 + 4p
     - ``ENGINE_CYCLES[p]``
     - RO
     - Engine cycles spent on partition p, 32 bits, wrapping (section Engine shares)

.. list-table:: Partition registers (offset from ``0x100 + 0x80 * p``)
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``RING_BASE``
     - RW
     - Descriptor ring base, 32-byte aligned, bits [4:0] read as zero
   * - 0x04
     - ``RING_SIZE``
     - RW
     - [3:0] log2 of the number of entries, 0 to 12
   * - 0x08
     - ``RING_PRODUCER``
     - RW
     - [15:0] index after the last published descriptor
   * - 0x0C
     - ``RING_CONSUMER``
     - RO
     - [15:0] index of the next descriptor to fetch
   * - 0x10
     - ``CPL_BASE``
     - RW
     - Completion ring base, 16-byte aligned, bits [3:0] read as zero
   * - 0x14
     - ``CPL_SIZE``
     - RW
     - [3:0] log2 of the number of records, 0 to 12
   * - 0x18
     - ``CPL_CONSUMER``
     - RW
     - [15:0] index after the last record you have consumed
   * - 0x1C
     - ``CPL_PRODUCER``
     - RO
     - [15:0] index after the last record written
   * - 0x20
     - ``PART_CONTROL``
     - RW
     - [0] enable; [1] apply, write 1 to request; [2] clear error, write 1
   * - 0x24
     - ``PART_STATUS``
     - RO
     - [0] enabled, [1] apply_pending, [2] apply_refused, [3] error,
       [4] contexts in flight
   * - 0x28
     - ``REGION``
     - RW, shadow
     - [6:0] first host context, [14:8] number of host contexts (0 to 120)
   * - 0x2C
     - ``SCHEDULE``
     - RW, shadow
     - [3:0] engine mask, [11:8] weight (1 to 15), [20:16] buffer quota,
       [28:24] buffer reserve
   * - 0x30
     - ``LIMITS``
     - RW, shadow
     - [5:0] hard iteration limit, [13:8] soft iteration limit,
       [30:16] erased threshold (zero bits)
   * - 0x34
     - ``OFFSETS``
     - RW, shadow
     - [4:0] base offset, [12:8] soft offset, [16] soft enable, [26:24] retry count
   * - 0x38
     - ``RETRY_A``
     - RW, shadow
     - Retry offsets 0 to 3 in [4:0], [12:8], [20:16], [28:24]
   * - 0x3C
     - ``RETRY_B``
     - RW, shadow
     - Retry offsets 4 to 6 in [4:0], [12:8], [20:16]
   * - 0x40
     - ``REFRESH``
     - RW, shadow
     - [3:0] step threshold, [30:16] LDPC corrected threshold (0 disables either)
   * - 0x44 + 4k
     - ``LUT[k]``, k = 0 to 4
     - RW, shadow
     - Step ``2k`` in [15:0], step ``2k + 1`` in [31:16]
   * - 0x58
     - ``PATROL_BLOCKS``
     - RW, shadow
     - [11:0] first block, [27:16] last block of the patrol region
   * - 0x5C
     - ``PATROL_TARGET``
     - RW, shadow
     - [7:0] channel mask, [15:8] die mask, [31] patrol enable
   * - 0x60
     - ``PATROL_BUDGET``
     - RW, shadow
     - [19:0] engine cycles per budget window of 65,536 cycles (0 disables patrol
       reads, at most 8,192)
   * - 0x64
     - ``RANK``
     - RO
     - [31:0] scheduling rank of the partition (deficit minus bookings), 21-bit two's
       complement extended to 32 bits
   * - 0x68
     - ``PATROL_PAGES``
     - RW, shadow
     - [9:0] first page, [25:16] last page of the patrol region

The LUT of one step has four 4-bit two's complement LLR entries. Entry ``n`` is at
bits ``[4n+3:4n]`` of the step's 16 bits, where ``n = 2 * strong + center``. ``center``
is the bit of the center read, and ``strong`` is 1 where the low and high reads of the
bit agree. A hard read counts as a center read with ``strong`` at 0, so hard steps use
entries 0 and 1. After reset every hard step holds +4, -4, +7, -7 and the soft step
holds +2, -2, +7, -7. All other shadow fields reset to zero.

The sector of the raw step holds the hard decisions of the LLRs that the step-9 LUT
gives (section Sector), so keep its entry 0 (``LUT[4]`` bits 19:16) at 0 or above and
its entry 1 (bits 23:20) below 0.

Shadow settings and apply
~~~~~~~~~~~~~~~~~~~~~~~~~

Writes to shadow registers change only the shadow copy. Writing 1 to
``PART_CONTROL.apply`` sets ``apply_pending``, pauses the partition's admission and
waits until it has no context in flight. The block then checks the new settings
against the active settings of every other partition and either copies all shadow
registers to the active settings in one cycle or refuses. Either way
``apply_pending`` clears, ``apply_refused`` shows the outcome, ``IRQ_STATUS[21]`` is
set and admission resumes. The apply is refused when any of the following holds.

* The reserves of all partitions would add up to more than 16, or the reserve
  exceeds the quota.
* The host context region extends past context 119 or overlaps the region of another
  partition that is enabled or still has contexts in flight when the settings are
  checked. A disabled partition counts until its last context has retired, because
  those contexts keep their context numbers until then.
* The engine mask, the weight or the hard iteration limit is zero, or the soft
  iteration limit is zero while the soft step is enabled.
* The patrol budget is not zero and is smaller than the booked cost of the most
  expensive enabled step, ``(limit + 1) * 320 + 64`` engine cycles, or larger than
  8,192.

A partition takes the contexts of its host context region in turn, from the first to the
last and then from the first again, and its records are written in the same order. The
position in the region is kept across an apply, so admission goes on at the context after
the last one admitted. That position wrapped to the first context when the last context
of the old region was admitted, so a region grown after such an admission goes on at its
first context. When you shrink the region so that it no longer reaches that
position, admission starts again at the first context of the region. The completion
records follow the same rule, and no context is skipped, because the apply has waited
until the partition had no context in flight.

``PART_CONTROL.enable`` can be set only while the table is loaded, the partition
has had at least one apply accepted since reset, and its active host context region
does not overlap the active region of another partition that is enabled or still has
contexts in flight. Otherwise the write is ignored and ``apply_refused`` is set. The
region is checked again at the enable because another partition may have applied an
overlapping region while this one was disabled and drained. Regions overlap by the
same rule as in the apply check, and a region of zero contexts overlaps none. When
your enable write falls in the same cycle as the apply check of another partition,
the enable is decided first and the check counts the partition as enabled. The two
can thus never both succeed with overlapping regions.

Clearing ``enable`` stops admission. Contexts already admitted finish normally.
``RING_BASE``, ``RING_SIZE``, ``CPL_BASE`` and ``CPL_SIZE`` can be written only while
the partition is disabled and ``PART_STATUS`` shows no context in flight, because the
contexts of a disabled partition still write their records through the completion
ring. They are also held while a descriptor fetch issued before the clear of ``enable``
is outstanding, so that its data is never counted against a ring that has moved. Writes
at other times are ignored, so read the register back to see that your write has taken
effect. Descriptors fetched before the clear stay in the prefetch queue, are counted in
``RING_CONSUMER`` and are admitted after the next enable.

Engine shares
~~~~~~~~~~~~~

The weight in ``SCHEDULE`` sets the share of the engine cycles that a partition is owed
while it is backlogged, that is while it has a decode ready or a context in flight.
The engines hand out credit in rounds, and in every round a backlogged partition
gains ``w * 256 + 32`` engine cycles, where ``w`` is its weight. A partition ``p``
is therefore owed

``share[p] = (w[p] * 256 + 32) / sum of (w[q] * 256 + 32)``

of the engine cycles, where the sum runs over the backlogged partitions. The 32 cycles
per round move every share slightly toward the light partitions. With the weights 4, 1,
2, 4, 8, 1, 2, 4 a partition of weight 1 is owed 4.2% of the engines instead of 3.8%,
and one of weight 8 is owed 30.1% instead of 30.8%. Note that one heavy partition among
many light ones loses most, for example a partition of weight 5 among seven of weight 1
is owed 39.4% instead of 41.7%. That is 94.6% of its weighted share, below the
isolation target of 95%, which is judged against the weights alone (engine scheduling
chapter, section Isolation measurement). The target is therefore not met for such
weight sets.

A partition that cannot use its credit, because it has no decode ready, keeps at most
six rounds of it (``6 * 256 * w`` engine cycles). While it holds that much, it is left
out of the rounds, and the others share its engine cycles. A partition that goes idle
loses its credit but keeps any debt, and when it becomes backlogged again it starts
from there, with no credit of its own saved from before. A decode that a partition
takes without credit is charged to it in full when another backlogged partition may
use that engine by its mask, so you pay for engine cycles that others could have had,
and not for engines that only your partition may use. Of the long decodes of a
partition (a booked cost above 8,192 engine cycles, for example a soft decode at a
limit of 25 or more), at most one is granted in a decision slot, and only while the
partition has credit or no other backlogged partition may use any engine of its mask.

The ``RANK`` register gives the partition's credit less the cost of the decodes it has
been granted and not finished. The engine scheduling chapter gives the rules in full.

``ENGINE_CYCLES[p]`` grows by one for every engine in every cycle in which that engine
is busy with a decode of partition ``p``. An engine is busy from the cycle after it
starts a decode up to and including the cycle in which it sends the result and the
usage report, so the count of one decode equals the cycles in its usage report. The
load of a codeword into the engine's input half comes before the start and the unload
of the hard decisions to BCH comes after the report, and both overlap other decodes,
so neither is counted. A decode that processes ``L`` layers (the extension layers past
the iteration limit included), reads ``T`` table words in them and stalls for ``S``
cycles counts the following cycles, in this order.

.. list-table:: Engine cycles of one decode
   :header-rows: 1
   :widths: 24 16 60

   * - Cycles
     - Count
     - What the engine does
   * - Fetch
     - 2
     - Reads the first table words. No word is issued yet.
   * - Layers
     - ``T + S``
     - Issues one table word per cycle. A stall holds the word for one more cycle.
   * - Result of the last layer
     - 25
     - Waits for the check result of the final layer, which arrives 25 cycles after
       the read of that layer's last word. The words of the next layer that are read
       meanwhile are dropped.
   * - Drain
     - 3
     - Flushes the pipeline.
   * - Report
     - 1
     - Sends the result and the usage report.

A decode therefore counts ``T + S + 31`` cycles. ``T`` is the sum of the word counts
of the ``L`` layers in table order, starting again at layer 0 after every iteration
(17 words, or 16 in layers 8 and 17). With the committed table the read stream never
stalls, so ``S`` is 0. One iteration counts 335 cycles, and a decode that fails at
limit 20 counts 6,111.

The 25 cycles hold for the committed table. In general the check result of a layer of
``n`` words arrives ``n + 8`` cycles after the read of its last word, but not sooner
than ``n`` cycles after the result of the layer before, because the write-back of one
layer starts only after that of the previous layer has finished. A layer of 16 words
after one of 17 therefore waits one cycle, and its result, like that of every other
layer, arrives 25 cycles after its last read. Its write-back moves by the same cycle,
which matters for the stall rule of the code chapter (section Pipeline stalls).

A raw job (ladder step 9) counts 68 cycles: 65 cycles that copy the hard decisions of
the information columns, one pair of columns per cycle, 2 cycles of drain and the
report. A decode that an uncorrectable memory error stops ends early and counts the
cycles of its usage report. A read of ``ENGINE_CYCLES[p]`` while a decode of ``p``
runs includes the cycles that decode has spent so far.

Buffer quotas and reserves
~~~~~~~~~~~~~~~~~~~~~~~~~~

A partition can only use the engine cycles for which it has a codeword buffer ready,
so you size its quota and reserve from its weight. Every enabled partition ``p`` is
owed ``e = min(n, 4 * w / W)`` engines, where ``w`` is its weight, ``W`` the sum of
the weights of all enabled partitions and ``n`` the number of engines in its mask. To
feed that share it needs ``b = e * H / C`` buffers, where ``H`` is the buffer hold
time and ``C`` the engine cycles of one decode of the partition's pages. Both are
given in the engine scheduling chapter (section Buffer supply). Use ``C`` of pages at
the operating point unless you know that the partition's pages decode slower. Then
set the reserve to ``ceil(b)``, at least 1, and the quota to the reserve plus one. The
extra read lets the partition sense a page while its buffers wait for an engine.

The reserves must add up to 16 or less. If they do not, the weights ask for more than
16 buffers can supply, and the partitions with the smallest ``C`` will fall short of
their share. Reapply the settings of every partition when you change a weight, and
lower the reserves that shrink before you raise the others, because every apply is
checked against the reserves already active.

The quota counts reads and the reserve counts buffers. A read counts in the quota of
its partition from its issue until its buffer is released, whether or not it has bound
the buffer yet. A buffer counts against the reserves from its binding (section Buffer
binding) until its release. A partition ``p`` issues a read only while its issued reads
number less than its quota and less than ``16`` minus the reserves of all other
partitions, because a read that could never bind would block its channel. A partition
with reserve 0 beside other reserves that add up to 16 therefore issues no read, and
when the reserves add up to 16 every partition issues at most its reserve, so keep them
below 16 to leave room for the extra read of each quota.
Clearing ``PART_CONTROL.enable`` stops admission only, so the contexts already admitted
still issue their reads. The exact rules are in the engine scheduling chapter (section
Buffer quotas).

A partition can hold more buffers than its reserve, up to its quota, so the buffer
pool takes a new reserve in two ways. A lowered reserve takes effect at once. A raised
reserve takes effect only when the free buffers cover what every partition still lacks
of its new reserve. Until then the partition keeps its previous reserve, and no
partition that holds at least its reserve is given another buffer, so the buffers held
above the reserves drain as their loads end. A partition below its reserve is served as
before. The apply itself completes at once and ``PART_STATUS`` does not show the wait.

.. list-table:: Quotas and reserves of the isolation runs
   :header-rows: 1
   :widths: 28 9 9 9 9 9 9 9 9

   * - Partition
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Weight
     - 4
     - 1
     - 2
     - 4
     - 8
     - 1
     - 2
     - 4
   * - Buffers ``b``
     - 1.85
     - 0.46
     - 0.92
     - 1.85
     - 3.69
     - 0.46
     - 0.92
     - 1.85
   * - Reserve
     - 2
     - 1
     - 1
     - 2
     - 4
     - 1
     - 1
     - 2
   * - Quota
     - 3
     - 2
     - 2
     - 3
     - 5
     - 2
     - 2
     - 3

Interrupts
~~~~~~~~~~

The block has three pairs of interrupt registers. ``irq_o`` is high while any status
bit is set whose enable bit is set as well, in any of the three pairs.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Status
     - Enable
     - Events
   * - ``IRQ_STATUS``
     - ``IRQ_ENABLE``
     - Records, partition errors, table fault, apply finished
   * - ``SCRUB_IRQ_STATUS``
     - ``SCRUB_IRQ_ENABLE``
     - Refresh request queued or dropped, RAM scrub late
   * - ``SAFE_IRQ_STATUS``
     - ``SAFE_IRQ_ENABLE``
     - TMR mismatch, ECC corrected, ECC uncorrectable, channel fault

Status bits are set by their event and cleared by writing 1. An event in the same
cycle as the clearing write leaves the bit set. Enable bits only mask ``irq_o``, so a
status bit is set whether or not it is enabled. All enable bits are clear after
reset.

Safety
~~~~~~

Control state is held in triplicated registers that are voted and rewritten every
cycle, so a single upset is corrected at the next clock edge and gives one cycle of
mismatch. This covers the state machines of every unit, the sweep and scrub state of
every RAM wrapper, the FIFO pointers, the round-robin pointers of the ladder and
register arbiters and the head descriptor that waits for admission in each partition.
It covers the settings of every partition as well, both the shadow settings that you
write and the active settings that an apply takes, soft-step LUTs included. It also
covers the registers that carry a context, a buffer or an address between stages: the
ladder's event outputs, read commands, admission requests and held admission and the
entries of its read and BCH result queues, the channel ports' read requests, zero counts, tags, response timers, fault state and
outstanding counts, the ``CHAN_TIMEOUT`` setting, the framing
flags of the codeword loads and of the corrected sectors and AXI write beats, the
engines' decode results and the memory error flag of their input reads, the BCH
decoders' error lists and correction masks, the code table words on their way to the
engines, the scrub unit's budget window, refunds and refresh queue, the completion
unit's lookup pointer, completion events, fill queue, burst and response queues and
the record being written, the interrupt status and enable registers of the register
unit and the scrub unit, the ``PREADY`` and ``PSLVERR`` flags of every register
window and the window selects of the APB split. Both stages of the reset synchronizer
are triplicated as well and counted as TMR source 15, because its output drives the
asynchronous reset of every unit. In each BCH
decoder the even beat of the input, which waits for the odd beat to be written with it
into the sector buffer, is triplicated too, because the syndromes have already taken it
and an upset there would reach the sector unseen by the decode.

The matcher's bookings are triplicated together with the two sums that enter them a
cycle late, the booked cost of the loads committed in a slot and the cost of the usage
reports of a cycle. These sums are rewritten every cycle, but an upset in one would be
added into a booking, which is never recomputed, so a booking left too high would lower
the partition's rank for good.

The registers in the table below are held once, each for the reason given.

.. list-table:: Registers held once
   :header-rows: 1
   :widths: 36 64

   * - Registers
     - Reason
   * - Raw bits of a read on their way through a channel port
     - An upset is one more channel error, which the decode corrects.
   * - Step LUT held for one load, plane bits of the load queue and the codeword buffer
       write stage
     - An upset changes the LLRs of one codeword, which the decode and the BCH code see
       as channel errors. A codeword that fails goes to the next ladder step.
   * - Hard decisions and their memory error mark on the way to the BCH decoder, up to
       the beat that the syndromes and the sector buffer take together
     - An upset is one more bit error for the BCH decoder. A lost mark leaves the errors
       of an unreadable word to the BCH decoder as well.
   * - Messages, APP values, signs, check summaries, layer parity and the shift amounts
       of the shifters in the engine pipeline
     - An upset acts on one decode like channel noise. A parity bit upset to clean can end
       a decode on a word that is not a codeword, which the BCH decode of the sector then
       corrects or fails.
   * - BCH syndromes, error locator state, Chien search terms and root flags
     - An upset gives one sector a wrong locator. A locator is used only when the Chien
       search finds as many roots as its degree, so the sector nearly always fails, and
       otherwise it is miscorrected as by an error pattern beyond eight bits.
   * - Sector and record data in the output queues and the write staging of a RAM sweep
     - These carry data after its last check. The sweep writes a word that SECDED
       corrects when it is next read, and an upset in the output queues corrupts one
       sector, as an upset on the AXI bus would.
   * - Corrected counts of the engines with their column counts and the channel signs
       they compare with, patrol counters, scrub pass and drop counts, engine cycle
       counters and the safety counters
     - An upset changes a count but no data. A corrected count can also set or clear the
       refresh flag of one read.
   * - Scrub pass and late flags
     - An upset can hide or add the miss of one RAM in one interval, or change a late
       flag until you clear it. The scrub itself and the data are not affected.
   * - RAM events at the inputs of the safety and scrub units
     - Each is rewritten every cycle. An upset adds or hides one event of one RAM, which
       changes one count or pass and can set a safety status bit, fill the first error
       registers with a wrong entry, or hide or add the miss of one RAM in one interval.
       The data is not affected.
   * - Matcher sums of the engine cycles of usage reports, rank and value snapshots and
       the ready enable after reset
     - Each is rewritten every cycle or every slot. An upset changes the decisions of one
       slot or charges one report wrongly, which changes the engine shares until the
       partition's credit returns to zero when it goes idle. It never changes data.
   * - Read data of the register windows
     - The data is held from its capture to the cycle in which the bus samples it, one
       cycle per read.
   * - Read register of the flop arrays
     - It holds a stored word with its check bits, so SECDED corrects an upset on the
       way out and counts it for that RAM.
   * - Write hold, read row and forward flag of the SRAM macro tiling
     - Each is captured in one cycle and used in the next, as the macros' own input
       latches are. An upset in that cycle can drop or misplace one write or return one
       wrong word.

Every RAM carries SECDED. A corrected error is counted and the data is used. With
``CONTROL.scrub`` set, the long-lived RAMs (the descriptor prefetch RAM, the ladder's
descriptor and link RAMs, the code table of each engine and the two completion slot
RAMs) are read, corrected and written back at the pace described in "SRAM scrub
schedule", and a corrected error found by an ordinary read of these RAMs is written
back as well.

The safety unit counts these events by source and raises the safety interrupts. A TMR
source is one unit instance, and a mismatch anywhere in it counts once per cycle. A RAM
source is one memory. Where a memory is split into banks, an event of each bank counts,
so two banks that fail in the same cycle add two. Scrub reads count too, including
errors in words that hold no live data. An uncorrectable error also sets the first
error registers, which keep the source, bank and word address of the first
uncorrectable error until you write ``FIRST_ERROR``. When several memories fail in the
same cycle, the lowest bank of the lowest source is kept.

The unit also counts the channel faults of each channel port (section Channel faults).
Every fault adds one to ``CHANNEL_FAULT[c]`` and sets bit 3 of ``SAFE_IRQ_STATUS``. It
does not touch the first error registers.

.. list-table:: Safety registers (window at 0xC00)
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Fields
   * - 0xC00
     - ``SAFE_IRQ_STATUS``
     - W1C
     - [0] TMR mismatch, [1] ECC corrected, [2] ECC uncorrectable, [3] channel fault
   * - 0xC04
     - ``SAFE_IRQ_ENABLE``
     - RW
     - Same bits as ``SAFE_IRQ_STATUS``
   * - 0xC08
     - ``FIRST_ERROR``
     - RO
     - [7:0] RAM source of the first uncorrectable error, [31] valid. Any write clears
       valid.
   * - 0xC0C
     - ``FIRST_ERROR_ADDRESS``
     - RO
     - [15:0] word address in the bank, [23:16] bank
   * - 0xC10
     - ``SOURCES``
     - RO
     - [7:0] TMR sources (16), [15:8] RAM sources (59)
   * - 0xC20 + 4c
     - ``CHANNEL_FAULT[c]``
     - RC
     - [15:0] channel faults of channel c (0 to 7), saturating
   * - 0xC40 + 4s
     - ``TMR_COUNT[s]``
     - RC
     - [15:0] mismatch cycles of TMR source s, saturating
   * - 0xD00 + 4r
     - ``ECC_CORRECTED[r]``
     - RC
     - [15:0] corrected errors of RAM source r, saturating
   * - 0xE00 + 4r
     - ``ECC_UNCORRECTABLE[r]``
     - RC
     - [15:0] uncorrectable errors of RAM source r, saturating

Counter offsets beyond the last source are unmapped. The counters themselves are plain
flops, so an upset in a counter changes a count but no data.

.. list-table:: TMR sources
   :header-rows: 1
   :widths: 10 30 60

   * - s
     - Unit
     - Instance in ``pgh_top``
   * - 0
     - Registers and prefetch
     - ``u_regs``
   * - 1
     - Ladder
     - ``u_ladder``
   * - 2
     - Channel ports
     - ``u_chan``
   * - 3
     - Codeword buffers
     - ``u_llr``
   * - 4
     - Matcher
     - ``u_match``
   * - 5 + e
     - LDPC engine e (0 to 3)
     - ``g_engine[e].u_ldpc``
   * - 9
     - BCH router
     - ``u_bch_arb``
   * - 10 + d
     - BCH decoder d (0 and 1)
     - ``g_bch[d].u_bch``
   * - 12
     - Completion
     - ``u_cpl``
   * - 13
     - Patrol scrub
     - ``u_scrub`` (reads zero until the unit is present)
   * - 14
     - Safety unit and APB window selects
     - ``u_safe``, ``u_apb_split``
   * - 15
     - Reset synchronizer
     - ``u_rst_sync``

.. list-table:: RAM sources and the effect of an uncorrectable error
   :header-rows: 1
   :widths: 8 26 30 36

   * - r
     - Memory (banks)
     - Wrapper instances below ``pgh_top``
     - Uncorrectable error
   * - 0
     - Descriptor prefetch
     - ``u_regs.u_fetch.u_ram``
     - The partition enters its error state, as described below. Other partitions go
       on.
   * - 1
     - Ladder descriptor words
     - ``u_ladder.u_descriptor_ram``
     - The context that reads the word completes with status memory error. A
       codeword that posts a refresh request reads its word once more for the refresh
       address, after its sector has streamed. An error found by that read drops the
       refresh request, and the sector is written all the same.
   * - 2
     - Ladder queue links
     - ``u_ladder.u_queues.u_link_ram``
     - The read behind the lost link is found again and queued, so no context is
       lost.
   * - 3 + c
     - Merge plane of channel c
     - ``u_chan.g_port[c].u_port.u_merge``
     - The read completes with status memory error, and no data of it reaches a
       codeword buffer.
   * - 11 + b
     - Codeword buffer b (bank = plane 0, 1)
     - ``u_llr.g_buffer[b].g_plane[p].u_ram``
     - The load is marked in error and the decode completes with status memory
       error.
   * - 27 + 7e
     - Engine e input buffer (bank = 2 * half + bank)
     - ``g_engine[e].u_ldpc.u_input.gen_half[h].gen_bank[k].u_ram``
     - The decode stops and the codeword completes with status memory error.
   * - 28 + 7e
     - Engine e code table
     - ``g_engine[e].u_ldpc.u_issue.u_table``
     - The running decode completes with status memory error.
       ``STATUS.table_fault`` is set and ``table_loaded`` cleared. Codewords already
       in an engine still decode, and no further codeword is loaded until you load
       the table again (section Code table reload).
   * - 29 + 7e
     - Engine e APP memory (bank = slot)
     - ``g_engine[e].u_ldpc.u_app.gen_bank[k].u_ram``
     - The decode stops and the codeword completes with status memory error.
   * - 30 + 7e
     - Engine e check summaries
     - ``g_engine[e].u_ldpc.u_check.u_summary``
     - As for the APP memory.
   * - 31 + 7e
     - Engine e edge signs
     - ``g_engine[e].u_ldpc.u_check.u_sign``
     - As for the APP memory.
   * - 32 + 7e
     - Engine e edge queue
     - ``g_engine[e].u_ldpc.u_queue.u_ram``
     - As for the APP memory.
   * - 33 + 7e
     - Engine e hard decisions (bank = 2 * half + bank)
     - ``g_engine[e].u_ldpc.u_hard.gen_half[h].gen_bank[k].u_ram``
     - The codeword completes with status memory error and no sector is written,
       whatever the decode and the BCH decoder found, and for a raw codeword
       (ladder step 9) too. The codeword is not read again.
   * - 55 + d
     - BCH decoder d sector buffer
     - ``g_bch[d].u_bch.u_buffer``
     - The whole sector is read and checked before it streams, so the codeword
       completes with status memory error and no sector is written. An error that
       reaches a word after the check is found when that word streams. The sector is
       then written in full, and the codeword completes with status memory error all
       the same.
   * - 57
     - Completion slot words written at admission
     - ``u_cpl.u_open_ram``
     - The sector is dropped and the codeword completes with status memory error.
       The record carries zero in its tag and destination fields, because the error
       can lie in either. An error that reaches the word after the sector lookup is
       found by the record lookup only, and the sector is then already written.
   * - 58
     - Completion slot words written at finish
     - ``u_cpl.u_finish_ram``
     - The record is written with status memory error. Of the lookups, only the
       record lookup reads the word, so the stale word of a reused slot never reaches
       a record, and the sector has already been written. The record takes its step
       and refresh flag from the word as read, so the error can change them. Scrub
       reads count its errors all the same (see "SRAM scrub schedule").

Fetched descriptors wait in the descriptor prefetch RAM. An uncorrectable error in a
descriptor read from it puts the partition into its error state in the same way as a
failed fetch. The failed descriptor and the descriptors fetched after it are dropped
without a completion record, and ``RING_CONSUMER`` keeps its value, because you may
already have rewritten the ring entries it has passed. Once ``PART_STATUS`` shows no
context in flight, every descriptor below ``RING_CONSUMER`` that has no completion
record was dropped. Publish these descriptors again after you clear the error.
Contexts admitted before the error are retired as after a failed fetch, and other
partitions go on.

A mismatch of a TMR source changes no output, because the vote hides it.

Patrol reads and refresh requests
---------------------------------

Each partition can read its own part of the flash in the background to find blocks
that need a refresh before they become unreadable. You set the patrol region, the
budget and the enable in the partition's shadow registers and apply them like any
other setting. The block then walks every codeword of the region through the
partition's patrol context (context 120 + p), with the same ladder, retries and soft
step as a host read. A patrol read writes no sector and no completion record.

The walk takes the codeword index fastest (0 to 7), then the channels of the channel
mask in ascending order, then the dies of the die mask, then the pages from the
first to the last, and the blocks last. The walk counts a pass in ``PATROL_PASSES``
when it admits the last codeword of the region, and then starts again at the first. A
region is empty, and no patrol read is made, when either mask is zero or a first block
or page lies above the last. If you apply a new region while the walk is outside it,
the walk restarts at the first codeword of the new region.

Budget
~~~~~~

Every patrol step costs the booked cost of its decode, ``(limit + 1) * 320 + 64``
engine cycles, where the limit is the hard or soft iteration limit of the step and 0
for the raw step. A patrol step is admitted to its read queue only after this cost
has been taken from the partition's balance. While the balance is below the cost the
step waits outside every queue and holds no buffer. When the decode stops, the cycles
the engine did not use are returned to the balance. A step that ends before its
decode (erased page, channel error or memory error) returns all of its cost.

The balance is set to one budget when patrol is turned on. At the end of every
budget window of 65,536 cycles it becomes the budget plus the unused balance, and the
carried part is capped at one budget. A partition's patrol engine cycles over its
first ``n`` windows therefore never exceed ``n`` budgets, and in any one window they
never exceed two budgets plus the cost of one step booked earlier. The windows run
from reset and are common to all partitions.

Patrol decodes are charged to the partition's deficit like host decodes, so patrol
reads come out of the partition's own weighted share of the engines. A patrol read
counts as a context in flight of its partition from its admission until it is retired,
including every cycle in which one of its steps waits for its booking, so an apply of
the partition waits for the whole patrol read. Bookings go on while the partition is
disabled or its apply is pending. Because the budget covers the cost of every step, a
waiting step is booked at the latest at the start of the next budget window. An apply
can thus wait up to one budget window for each step of the patrol read, plus the time
of its reads and decodes.

.. list-table:: Patrol result counters
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Counts
   * - ``PATROL_READS``
     - Finished patrol codewords
   * - ``PATROL_CORRECTED``
     - LDPC corrected bits of finished patrol codewords
   * - ``PATROL_RETRIED``
     - Patrol codewords that finished above step 0
   * - ``PATROL_UNCORRECTABLE``
     - Patrol codewords that finished uncorrectable
   * - ``PATROL_ERRORS``
     - Patrol codewords that finished with a channel or memory error
   * - ``PATROL_PASSES``
     - Passes over the region

Refresh requests
~~~~~~~~~~~~~~~~

Host and patrol reads post their refresh requests (see "Recovery ladder") to one queue
of 16 entries. An entry names the partition, channel, die and block, with three reason
bits: step, corrected and uncorrectable. A request for a block that the same partition
has already queued is merged into that entry by setting its reason bits, so the queue
holds each block at most once per partition. You read the oldest entry in
``REFRESH_HEAD0`` and ``REFRESH_HEAD1`` and remove it by writing ``REFRESH_POP``. A
request that finds the queue full and no entry to merge into is dropped and counted in
``REFRESH_DROPPED``, and ``SCRUB_IRQ_STATUS[1]`` is set. The ladder never waits for the
queue.

SRAM scrub schedule
~~~~~~~~~~~~~~~~~~~

While ``CONTROL.scrub`` is set, the block sends one scrub step to every long-lived
RAM each ``SCRUB_PERIOD + 1`` cycles. On a step a RAM reads, corrects and writes back
its next word in its next idle cycle. A correctable error found by a functional read
is written back in the next free cycle of the RAM. Each RAM wrapper instance reports
the end of each pass over its words, and ``RAM_PASSES[r]`` counts them. Here ``r``
is the position of the instance in the top-level event vector, which lists the
instances of each unit in the order of the safety unit's RAM sources. With
``SCRUB_LIMIT`` not zero, every scrubbed instance must report a pass within each
interval of ``SCRUB_LIMIT`` cycles, and the instances that miss one are set in
``RAM_LATE`` and raise ``SCRUB_IRQ_STATUS[2]``.

.. list-table:: Scrubbed RAMs
   :header-rows: 1
   :widths: 30 20 50

   * - Memory
     - Words
     - Instance r
   * - Descriptor prefetch
     - 32
     - 0
   * - Ladder descriptor words
     - 128
     - 1
   * - Ladder queue links
     - 128
     - 2
   * - Code table of engine e
     - 304
     - 47 + 14e
   * - Completion slot words written at admission
     - 128
     - 101
   * - Completion slot words written at finish
     - 128
     - 102

A scrubbed RAM finishes a pass after one check of each word, and each check needs a
scrub step. The check is a scrub read in an idle cycle of the RAM's read port, or a
functional read of the word at the scrub position while the step waits. Such a read
takes the step only when no write-back is pending or starts in its cycle, and its
errors are counted once. A scrub read can start in the result cycle of the one before
it, so an idle RAM checks one word a cycle at ``SCRUB_PERIOD`` 0. A correctable error
found by such a read while the write-back of the word before it is pending is not
kept. The scrub position then stays on the word, a later step reads it again, and
both reads count the error. With ``SCRUB_PERIOD`` at 15 or less, every scrubbed RAM must finish a pass within 131,072 cycles (2.05 ms) under
full playback, and ``SCRUB_LIMIT`` should be set to that bound. This is also the
longest time from an upset to its correction. A code table word that a decode reads
is found sooner, because every iteration reads every word of the table (304 cycles).
The table has a single port, so its corrected word is written back in the next cycle
in which the engine reads no table word, and every read corrects it until then.

The channel merge planes, the codeword buffers, the engines' input, message and
hard-decision memories and the BCH buffers are exempt, because every codeword
rewrites them before it reads them.

The scrubber reads every word of the completion slot RAMs, so it also reads the stale
words of free slots and the words of the patrol contexts, which are written only by the
clearing sweep. Such a read counts its errors like any other scrub read, but it never
changes the status of a record, because a sector or record lookup takes only the result
of its own read. A single error in such a word is corrected and written back once. A
double error is left in place. It is counted in ``ECC_UNCORRECTABLE`` of source 57 or
58 in every pass, and it sets the first error registers if they are clear, until the
next open or finish of the slot rewrites the word. The words of the patrol contexts are
never rewritten, so a double error there is counted in every pass until reset.

Scrub registers
~~~~~~~~~~~~~~~

.. list-table:: Scrub registers (0x800 to 0xBFF)
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x800
     - ``SCRUB_IRQ_STATUS``
     - W1C
     - [0] refresh request queued, [1] refresh request dropped, [2] RAM scrub late
   * - 0x804
     - ``SCRUB_IRQ_ENABLE``
     - RW
     - Same bits as ``SCRUB_IRQ_STATUS``
   * - 0x808
     - ``SCRUB_PERIOD``
     - RW
     - [15:0] cycles between scrub steps, minus one
   * - 0x80C
     - ``SCRUB_LIMIT``
     - RW
     - Interval in cycles in which every RAM must finish a pass (0 disables the check)
   * - 0x810
     - ``REFRESH_COUNT``
     - RO
     - [4:0] requests queued (0 to 16)
   * - 0x814
     - ``REFRESH_HEAD0``
     - RO
     - Oldest request: [2:0] partition, [6:4] channel, [10:8] die, [16] reason step,
       [17] reason corrected, [18] reason uncorrectable, [31] valid
   * - 0x818
     - ``REFRESH_HEAD1``
     - RO
     - Oldest request: [11:0] block
   * - 0x81C
     - ``REFRESH_POP``
     - WO
     - Any write removes the oldest request
   * - 0x820
     - ``REFRESH_DROPPED``
     - RC
     - [15:0] requests dropped at a full queue, saturating
   * - 0x824
     - ``RAM_SOURCES``
     - RO
     - [7:0] number of RAM wrapper instances that report scrub passes (103)
   * - 0x830 + 4k
     - ``RAM_LATE[k]``, k = 0 to 3
     - W1C
     - Bit n: RAM ``32k + n`` missed a pass in a ``SCRUB_LIMIT`` interval
   * - 0x840 + 0x20p
     - ``PATROL_READS[p]``
     - RC
     - 32 bits, wrapping
   * - 0x844 + 0x20p
     - ``PATROL_CORRECTED[p]``
     - RC
     - 32 bits, wrapping
   * - 0x848 + 0x20p
     - ``PATROL_RETRIED[p]``
     - RC
     - 32 bits, wrapping
   * - 0x84C + 0x20p
     - ``PATROL_UNCORRECTABLE[p]``
     - RC
     - 32 bits, wrapping
   * - 0x850 + 0x20p
     - ``PATROL_ERRORS[p]``
     - RC
     - 32 bits, wrapping
   * - 0x854 + 0x20p
     - ``PATROL_POSITION[p]``
     - RO
     - Codeword that the walk admits next: [2:0] codeword, [5:3] channel, [8:6] die,
       [18:9] page, [30:19] block. A codeword whose step waits for its booking has
       already been admitted.
   * - 0x858 + 0x20p
     - ``PATROL_BALANCE[p]``
     - RO
     - [21:0] engine cycles left to book in this window
   * - 0x85C + 0x20p
     - ``PATROL_PASSES[p]``
     - RC
     - [15:0] passes over the region, wrapping
   * - 0xA00 + 4r
     - ``RAM_PASSES[r]``
     - RO
     - [15:0] scrub passes of RAM wrapper instance r, wrapping

Concurrent requests
-------------------

The cases below are the ones where two requests can meet on one address or resource.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two descriptors with overlapping destinations
     - Sector writes are not ordered, even within a partition, so the memory
       contents are undefined. Only completion records are ordered.
   * - ``RING_PRODUCER`` written while a fetch is in flight
     - The fetch engine compares indices before each fetch. The new descriptors are
       fetched after the current one. None is lost or fetched twice.
   * - ``CPL_CONSUMER`` written while a record is pending for a full ring
     - The new index is used from the next cycle, and the record is then written.
   * - Shadow register written while an apply is pending
     - The copy takes the shadow contents present in its cycle, so the outcome
       depends on timing. Do not write shadow registers of a partition while its
       apply is pending.
   * - ``TABLE_DATA`` written while ``table_loaded`` is set
     - Ignored. Unload the table first, which is accepted only while
       ``STATUS.idle`` is set.
   * - ``TABLE_DATA`` or ``TABLE_CONTROL`` with ``commit`` set, written while
       ``STATUS.engines_idle`` is clear
     - Ignored and answered with ``PSLVERR``, whether the table is loaded or not.
       ``TABLE_INDEX`` does not advance.
   * - Register read in the cycle a counter or status changes
     - The read returns the value before the change.
   * - Status event in the cycle of a clearing write
     - The bit stays set.
   * - ``REFRESH_POP`` while a request arrives in the same cycle
     - The oldest request is removed first. A request for the removed block is
       queued again as a new request, and any other request is merged or appended.
   * - Apply while another partition's apply is pending
     - Applies are checked and copied one at a time, in partition order, so each
       check sees the settings of every earlier apply.
   * - Doorbell of a disabled or failed partition
     - The index is recorded. Nothing is fetched until the partition is enabled and
       not in its error state.
   * - Request accepted by the sequencer in the cycle of a framing fault or timeout
     - The read is outstanding at the fault and completes with channel error.
   * - Beat presented in the cycle in which the sequencer accepts its request
     - The beat is matched against requests accepted in earlier cycles only, so it is
       dropped. The read then misses its first beat and fails with a framing fault.
   * - Beat presented in the cycle of a timeout
     - The timeout takes effect first, so the beat is dropped and counts as a run of
       dropped beats.
   * - ``CHAN_TIMEOUT`` written while a timer counts
     - Every port compares the running count with the new value from the next cycle, so a
       count already at or above it times out at once.
   * - Record write error of a partition in the cycle of the write that clears its
       error
     - The partition stays in its error state and its retirement stays stopped, so
       you clear the error again.

Reset and quiesce
-----------------

Reset clears all control state, every ring index, the active and shadow settings
and ``table_loaded``. No port accepts a transfer while the logic behind it is in
reset, and during the RAM clearing sweep after reset the block issues no channel
request and no AXI transfer. While ``rst_ni`` is low and until the second rising
clock edge after ``rst_ni`` rises, when the synchronized reset is released, the
following outputs are low:

* every valid and ready output of the AXI and channel ports (``axi_awvalid_o``,
  ``axi_wvalid_o``, ``axi_bready_o``, ``axi_arvalid_o``, ``axi_rready_o``,
  ``chan_req_valid_o`` and ``chan_data_ready_o``),
* ``apb_pready_o``,
* ``irq_o``.

An APB transfer that starts in that time waits with ``apb_pready_o`` low and completes
normally once the logic has left reset.

An asynchronous reset cannot finish an AXI burst or a channel transfer. You must
therefore reset the AXI interconnect and the channel sequencers together with the
block. To reset the block alone, set ``CONTROL.quiesce`` first. Quiesce stops
admission, descriptor fetches and new channel requests. A read that the ladder issued
before the quiesce still sends its channel request, and ``STATUS.idle`` stays clear
until its transfer and any decode of it have finished. Transfers already started
finish, decodes and sector writes finish, and ``STATUS.idle`` is set once no AXI
transaction, channel transfer, decode or write is outstanding. Contexts that were
waiting for a read stay parked and are lost by the reset, so re-post their
descriptors afterwards. A finished record that waits for space in a full completion
ring counts as an outstanding write, so ``STATUS.idle`` stays clear until you consume
records and the record is written.

Each channel port numbers its requests from 0 again after reset. When the reset ends,
no sequencer may still hold a request accepted before it, because the late data of
that request could be taken as data of a new read with the same tag. ``STATUS.idle``
does not cover this, because a framing fault or timeout retires the reads it fails
while the sequencer may still sense or transfer them. If a channel has had a fault
since its sequencer was last reset (``CHANNEL_FAULT[c]`` and
``SAFE_IRQ_STATUS.channel_fault`` show it), you must reset that sequencer together
with the block, even after a quiesce.

Clearing ``CONTROL.quiesce`` resumes admission, descriptor fetches and channel
requests where they stopped. Contexts that were parked waiting for a read are issued
then, so without a reset no descriptor is lost.
