Testbench models
================

NAND die model
--------------

The die model turns the codeword stored at a NAND address into the bits that a read
returns. Every cell has a threshold voltage made of the level of its stored bit, a
drift that belongs to its die and a noise term drawn from a hash of the cell's
address. A read compares each voltage with the threshold that the request's offset
index selects from the vendor table. All quantities are integers in abstract voltage
units, and every hash step is 32-bit unsigned arithmetic, so a SystemVerilog die model
gives exactly the bits of the Python model in ``model/pgh_model/die.py``.

Cell voltage
~~~~~~~~~~~~

A stored 1 is the erased state and a stored 0 is the programmed state.

.. code-block:: text

   voltage = level(stored bit) - drift + noise
   level(1) = 1000, level(0) = 3000

A hard read returns 1 for a cell whose voltage is below the threshold and 0 otherwise.
A page that was never programmed stores 1 in every cell, which is how you model an
erased page.

Noise is fixed per cell. Reading the same cell twice at the same threshold gives the
same bit, so only a different offset index or a soft sense changes the outcome.

Hash
~~~~

The hash is the 32-bit finalizer of MurmurHash3.

.. code-block:: text

   fmix32(h): h ^= h >> 16;  h *= 0x85EBCA6B;  h ^= h >> 13;  h *= 0xC2B2AE35;  h ^= h >> 16

.. list-table:: Address word
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Range
   * - [30:28]
     - channel
     - 0 to 7
   * - [27:25]
     - die
     - 0 to 7
   * - [24:13]
     - block
     - 0 to 4,095
   * - [12:3]
     - page
     - 0 to 1,023
   * - [2:0]
     - codeword index
     - 0 to 7

The page key is ``fmix32(address_word ^ seed)`` with the global seed 0x5EED0001. The
hash of codeword bit ``n`` (0 to 18,943) is ``fmix32(page_key + n * 0x9E3779B9)``,
with the sum and product taken modulo 2^32. The noise adds the four bytes of the cell
hash, which gives a bell-shaped value from 0 to 1,020, and scales it by the die's
spread:

.. code-block:: text

   noise = ((byte0 + byte1 + byte2 + byte3 - 510) * spread) >>> 8

The shift must be arithmetic (signed), because it rounds negative values down as the
Python model does. A division would round them toward zero and break bit-exactness.

Vendor threshold table
~~~~~~~~~~~~~~~~~~~~~~

The 5-bit offset index of a request is a two's complement step count of 40 units from
the nominal threshold of 2000.

.. list-table:: Read threshold by offset index
   :header-rows: 1
   :widths: 12 13 12 13 12 13 12 13

   * - Index
     - Threshold
     - Index
     - Threshold
     - Index
     - Threshold
     - Index
     - Threshold
   * - 0
     - 2000
     - 8
     - 2320
     - 16
     - 1360
     - 24
     - 1680
   * - 1
     - 2040
     - 9
     - 2360
     - 17
     - 1400
     - 25
     - 1720
   * - 2
     - 2080
     - 10
     - 2400
     - 18
     - 1440
     - 26
     - 1760
   * - 3
     - 2120
     - 11
     - 2440
     - 19
     - 1480
     - 27
     - 1800
   * - 4
     - 2160
     - 12
     - 2480
     - 20
     - 1520
     - 28
     - 1840
   * - 5
     - 2200
     - 13
     - 2520
     - 21
     - 1560
     - 29
     - 1880
   * - 6
     - 2240
     - 14
     - 2560
     - 22
     - 1600
     - 30
     - 1920
   * - 7
     - 2280
     - 15
     - 2600
     - 23
     - 1640
     - 31
     - 1960

A soft sense uses the threshold ``T`` of its offset index and returns three transfers
in this order: the center read at ``T``, the low read at ``T - 120`` and the high read
at ``T + 120``. A cell whose voltage lies between the low and high thresholds reads
differently in the two, which is what marks it as weak.

Die classes
~~~~~~~~~~~

Every die belongs to one class. Error rates below are exact for a page with equal
numbers of zeros and ones, and the erased zero count is the mean number of zero bits
that a hard read of an erased page returns at offset index 0.

.. list-table:: Die classes
   :header-rows: 1
   :widths: 12 10 10 12 14 20 22

   * - Class
     - Drift
     - Spread
     - Noise std
     - Error rate, index 0
     - Best index (threshold), error rate
     - Erased zero count
   * - good
     - 40
     - 600
     - 346
     - 6.4e-4
     - 31 (1960), 5.2e-4
     - 4.0
   * - worn
     - 480
     - 600
     - 346
     - 3.5e-2
     - 20 (1520), 5.2e-4
     - 0.0
   * - damaged
     - 240
     - 800
     - 462
     - 2.6e-2
     - 26 (1760), 1.3e-2
     - 32.7
   * - dead
     - 600
     - 1,400
     - 808
     - 1.7e-1
     - 16 (1360), 1.1e-1
     - 426.6

A worn die recovers fully when a retry offset moves the threshold down by about 480
units. A damaged die needs the soft sense, and a dead die ends as uncorrectable with
raw data. The LDPC model confirms this on 24 random codewords per class, read at index 0 on
the good die and at the best index on the others, with an iteration limit of 20 and
the reset LUTs.

.. list-table:: LDPC model outcome
   :header-rows: 1
   :widths: 20 40 40

   * - Class
     - Hard read
     - Soft sense
   * - good
     - 24 converged, 2.1 iterations
     - not run
   * - worn
     - 24 converged, 2.0 iterations (none at index 0)
     - not run
   * - damaged
     - none converged
     - 24 converged, 6.7 iterations
   * - dead
     - none converged
     - none converged

.. list-table:: Default population (every other die is good)
   :header-rows: 1
   :widths: 30 30 40

   * - Channel
     - Die
     - Class
   * - 1
     - 0
     - worn
   * - 3
     - 2
     - worn
   * - 5
     - 1
     - damaged
   * - 6
     - 3
     - damaged
   * - 7
     - 7
     - dead

A die senses a page in 25 us (1,600 cycles at 64 MHz). A soft sense is three senses.

Worked example
~~~~~~~~~~~~~~

Take channel 3, die 5 (a good die), block 0x123, page 0x2A and codeword index 6 with
the default seed. You can check your implementation against every value below.

.. list-table:: Hash steps
   :header-rows: 1
   :widths: 45 55

   * - Quantity
     - Value
   * - Address word
     - 0x3A246156
   * - Address word XOR seed
     - 0x64C96157
   * - Page key
     - 0x2E0E93CC
   * - Hash input of bit 1
     - 0xCC460D85
   * - Hash of bit 0
     - 0x4AD16718
   * - Hash of bit 1
     - 0x0E52DA59
   * - Hash of bit 2
     - 0x40E2A8A7
   * - Hash of bit 18,943
     - 0x0198CD43

.. list-table:: Cells of the example
   :header-rows: 1
   :widths: 10 26 14 16 17 17

   * - Bit
     - Byte sum
     - Noise
     - Stored bit
     - Voltage
     - Read at index 0
   * - 0
     - 24 + 103 + 209 + 74 = 410
     - -235
     - 0
     - 2725
     - 0
   * - 1
     - 89 + 218 + 82 + 14 = 403
     - -251
     - 0
     - 2709
     - 0
   * - 2
     - 167 + 168 + 226 + 64 = 625
     - 269
     - 1
     - 1229
     - 1

Bit 1 shows the rounding rule: ``(403 - 510) * 600 = -64,200``, and the arithmetic
shift by 8 gives -251, where a division would give -250.

Generating reads from the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hard_read(stored, offset_index, channel, die, block, page, codeword)`` and
``soft_sense(...)`` in ``pgh_model.die`` return the bits of a codeword in codeword bit
order, and ``error_rate(die_class, offset_index)`` gives the exact error rate of the
class table. ``die_map`` replaces the default population and ``seed`` the global
seed. The model tests in ``model/tests/test_die.py`` check the worked example and
compare measured error rates with the table.

NAND channel sequencer model
----------------------------

``dv/top/pgh_nand_channel.sv`` plays one channel's sequencer in the top-level
testbench and in the model self-test (``make test-top-models``). It accepts a request
while fewer than two of its own are open, senses the addressed codeword through the die
model and returns one transfer of 1,184 beats for a hard read or three for a soft
sense. Senses follow one another, each 1,600 cycles after the later of the request and
the previous sense, so the next page is sensed while the current one is transferred.
Every beat carries the tag of its request (``data_tag_o``, the three least significant
bits of the request). ``gap_percent[c]`` in ``pgh_die_pkg`` leaves a cycle idle with that
chance before each beat, and ``request_ready_high`` holds the request ready high and
leaves the limit of two requests to the block.

Fault modes
~~~~~~~~~~~

A fault is planted on a NAND address. The vector file names it with a ``fault`` line,
or a ``softfault`` line that also names the transfer of a soft sense, and the model
applies it once, to the first request of that address. A test can also fill
``fault_kind`` and ``fault_transfer`` itself.

.. list-table:: Channel model fault kinds
   :header-rows: 1
   :widths: 8 22 70

   * - Kind
     - Name
     - What the transfer does
   * - 1
     - ``FaultFlag``
     - ``chan_data_error_i`` on beat 501
   * - 2
     - ``FaultShort``
     - early last, the transfer ends at beat 600
   * - 3
     - ``FaultLong``
     - 1,200 beats, with the last on beat 1,200
   * - 4
     - ``FaultNoLast``
     - 1,184 beats without a last, then the next transfer
   * - 5
     - ``FaultExtraLast``
     - a second last on beat 501 of a full transfer
   * - 6
     - ``FaultStop``
     - stops after 300 beats and abandons the request at the port's timeout
   * - 7
     - ``FaultStopResume``
     - stops after 300 beats and sends the rest 1.5 times ``CHAN_TIMEOUT`` later, after
       the timeout
   * - 8
     - ``FaultSilent``
     - never answers the request and abandons it at the port's timeout
   * - 9
     - ``FaultWrongTag``
     - the transfer carries its request's tag with bit 2 inverted
   * - 10
     - ``FaultStaleTag``
     - the final transfer is sent twice, the copy under the same, by then retired, tag
   * - 11
     - ``FaultStopTimeout``
     - stops after 300 beats and sends the rest from the cycle of the port's timeout, so
       that the timeout and a dropped beat fall in one cycle

Stray beats are asked for by the test. Write a count into ``stray_beats[c]``, and the
model sends that many beats, the last with a last flag, as soon as it has no request
open, no transfer queued and no request presented. The beats carry the tag of the most
recent request, which the port does not give out again for seven requests. With
``stray_alternate[c]`` set, every second beat carries that tag with bit 2 inverted, so
each beat is a run of dropped beats of its own. The model clears ``stray_beats[c]`` when
the run starts.

The model of the port's view
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beside the sequencer, the model follows the channel rules of the interface
specification (section Channel ports) to predict what the port makes of every beat. The
prediction uses only the ports and ``chan_timeout``, which the test sets to the value
it writes into ``CHAN_TIMEOUT``. The rules coded are these:

* A beat is data when its tag is that of the oldest live read whose request was
  accepted in an earlier cycle. Any other beat is dropped. A run of dropped beats counts
  once, and it ends at the next beat taken as data or at a dropped beat with another tag.
* A data beat with a last before beat 1,184, or beat 1,184 without a last, is a framing
  fault.
* The timer is cleared in a cycle with an accepted request, a beat taken as data or no
  live read, where a presented request counts as live unless it failed. It holds while a
  beat of the oldest live read waits, and it counts in every other cycle, dropped beats
  included. A timeout is taken at the start of the first cycle whose count is at or above
  ``chan_timeout``, before the beat of that cycle.
* At a fault every request that the port waits for fails, and so does a request that is
  presented in the fault cycle, whether or not the sequencer accepts it then. Its data is
  dropped whenever it comes.
* The port may hold its ready low only for a beat of the oldest live read. Every other
  cycle with a beat and a low ready adds to ``stalled_drops[c]``.

At each fault the model appends an entry to ``channel_faults`` (channel, cause, time
and the number of reads) and one entry per failed read to ``faulted_reads``. A read is
named by its address word, its kind and its ordinal among the requests of that address,
and whether its request was still presented. The test matches the ordinal with the
descriptor's channel reads in the model, which gives the step at which the read ends.
``framings_seen[c]``, ``timeouts_seen[c]``, ``dropped_runs[c]`` and ``dropped_beats[c]``
count the faults and dropped beats of each channel, and the sum of the first three is
the value that ``CHANNEL_FAULT[c]`` must hold below its limit of 65,535.
``timeout_drops[c]`` counts the beats dropped in the cycle of a timeout.
``clear_channel_faults()`` clears all of them.
