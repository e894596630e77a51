LDPC code and decoder
=====================

The inner code is a quasi-cyclic LDPC code of 18,944 bits that carries 16,640
information bits (rate 0.878). Its parity-check matrix is built from an 18 x 148 base
matrix of circulant permutation matrices of size Z = 128. Every column of the base
matrix holds exactly 4 circulants, 592 in all. Layers 8 and 17 (in processing order)
hold 32 circulants and the other 16 layers hold 33.

A circulant at layer ``r`` and column ``c`` with shift ``s`` connects check ``i`` of
layer ``r`` (0 <= ``i`` < 128) to codeword bit ``128c + ((i + s) mod 128)``. Codeword
bit ``i`` is in column ``i / 128``, lane ``i mod 128``. Columns 0 to 129 are the
information part and columns 130 to 147 the LDPC parity. The layout of data, metadata,
BCH parity and pad inside the information part is given in the interface chapter,
section "Codeword layout".

The construction meets these rules, and the model tests check each of them on the
committed table:

* no two circulants of one column sit in layers closer than 3 apart in processing
  order, counting layer 17 and layer 0 as neighbours,
* the lifted graph has no 4-cycles (girth at least 6),
* the parity part (columns 130 to 147) has GF(2) rank 2,303,
* every table word pairs one even column with one odd column.

Because the three-layer spacing is stricter than plain non-adjacency, no column is
shared by layers two apart, so the read stream of the engine never stalls on a
pending write-back (see "Pipeline stalls").

Code table
----------

The code is delivered as a table of 304 words, one pair of circulants per processing
cycle. Layers follow one another in table order, and the word with ``layer_end`` set
closes a layer. A layer of 33 circulants takes 17 words and leaves the odd or even slot
of its last word empty. A layer of 32 takes 16 words and has no empty slot. A layer must
have at least nine words, because the engine reads the next layer's check summaries in
eight parts during the first eight words of a layer.

.. list-table:: Table word (``table_word_t``, 31 bits)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - [30]
     - ``layer_end``
     - Last word of a layer
   * - [29:22]
     - ``column_even``
     - Even column of the pair, 8'hFF when the slot is empty
   * - [21:15]
     - ``shift_even``
     - Its shift, 0 when the slot is empty
   * - [14:7]
     - ``column_odd``
     - Odd column of the pair, 8'hFF when the slot is empty
   * - [6:0]
     - ``shift_odd``
     - Its shift, 0 when the slot is empty

The bank of a column is its bit 0 and its address within the bank is the column
shifted right by one (0 to 73). The first word of the table is ``001700c6``: column 0
with shift 46 and column 1 with shift 70.

The image is ``dv/tests/cases/pgh_code_table.hex``, a ``$readmemh`` file with one word
of 8 hex digits per line after a comment line. You load it through the table
registers in word order after every reset, as the interface chapter describes under
"Registers". The file is generated, so you must change ``model/construct_code.py`` and
rerun it instead of editing the words.

Encoding
--------

The code is systematic. The 16,640 information bits go into columns 0 to 129 as they
are, and the 2,304 parity bits are found by Gaussian elimination on the parity part of
the parity-check matrix. Every column of the base matrix has even weight, so the checks
sum to zero and the parity part has rank 2,303. One parity bit is therefore free, and
it is fixed at 0.

The free bit is found by eliminating the parity part column by column in increasing
bit order. The first column that depends on the columns before it is the free one. For
the committed table this is codeword bit 18,943 (column 147, lane 127), so that bit is
0 in every codeword. Note that the BCH encoder and the pad bits must be applied before
LDPC encoding, because the LDPC parity covers all 16,640 information bits.

Decoding
--------

The engine runs a layered offset min-sum decoder in fixed point. The model and the RTL
must agree bit for bit on every rule in this section.

.. list-table:: Number formats
   :header-rows: 1
   :widths: 30 20 50

   * - Value
     - Width
     - Range
   * - Channel LLR ``L``
     - 4 bits
     - -8 to +7, as loaded from the LUT
   * - Message ``Q`` and ``R``
     - 6 bits
     - saturated to -31 to +31
   * - APP
     - 8 bits
     - saturated to -127 to +127

A positive value favours bit 0, and the hard decision of a value ``x`` is ``x < 0``.
At the start of every codeword all check messages ``R`` are 0. The first time a
codeword visits a column (its first layer in processing order), the engine reads the
sign-extended channel LLR in place of the APP.

Layers are processed in table order. For every edge ``e`` of the layer, joining check
``i`` to bit ``v``, the update is:

.. code-block:: text

   Q[e]   = sat6(APP[v] - R_old[e])        APP as read at the start of the layer
   m1     = smallest |Q| of the check
   m2     = second smallest |Q|            equal to m1 when two edges share the minimum
   idx    = an edge whose |Q| is m1
   S      = XOR of the signs (Q < 0) of the check
   mag[e] = (e == idx) ? m2 : m1
   R[e]   = (S xor (Q[e] < 0)) ? -max(mag[e] - 1, 0) : +max(mag[e] - 1, 0)
   APP[v] = sat8(Q[e] + R[e])

The offset is 1. The engine keeps ``m1``, ``m2``, ``idx`` and the sign of every ``Q``
of each check, and rebuilds ``R_old`` from them in the next iteration.

Early stop
----------

A layer is clean when, after its update, every check of the layer has even parity over
the hard decisions of its updated APP values, and no APP of the layer changed sign.
The sign before the update is the sign of the value read, which is the channel LLR on
a first visit. A counter of consecutive clean layers is cleared at the start of each
codeword and by every layer that is not clean.

After each layer the engine applies these rules, in order:

1. When the count reaches 18, the decode has converged.
2. When the number of layers processed has reached 18 times the iteration limit and
   the count is 0, the decode has failed.
3. Otherwise the engine goes on to the next layer.

A decode whose count is not zero at the limit therefore continues for at most 17 more
layers, and it ends converged if every one of them is clean and failed at the first
one that is not. This extension keeps a codeword that converged in its last allowed
iteration.

The iteration count reported is the number of layers processed divided by 18, rounded
up. An error-free codeword reports 1, and one that converges in the extension reports
one more than its limit. The 6-bit iteration field of the completion record holds at
most 63, so a decode at limit 63 that converges in the extension reports 63.

Results
-------

.. list-table:: Decode results
   :header-rows: 1
   :widths: 20 25 25 30

   * - Status
     - Iterations
     - Corrected bits
     - Unloaded to BCH
   * - ``DecodeConverged``
     - as above
     - as below
     - hard decisions of the APP values
   * - ``DecodeFailed``
     - as above
     - 0
     - nothing
   * - ``DecodeRaw``
     - 0
     - 0
     - hard decisions of the channel LLRs

The corrected count of a converged decode is the number of information bits (columns
0 to 129) whose output hard decision differs from the hard decision of its channel
LLR. Every column has been visited by the time a decode converges, so every APP value
is defined.

A raw job (``decode_job_t.raw`` set, ladder step 9) is not decoded. The engine ignores
its iteration limit and unloads the hard decisions of the channel LLRs of columns 0 to
129. These LLRs come from the step-9 LUT, so the unloaded bits equal the bits as read
only while that LUT meets the sign limit of the interface specification (section
Registers).

Pipeline stalls
---------------

The engine reads one table word per cycle, so an iteration takes 304 cycles plus
stalls. Word ``k`` of a layer is written back ``WritebackLatency + k`` cycles after the
read of the layer's last word (``WritebackLatency`` is 10 in ``pgh_pkg``), and its
columns can be read again from the next cycle. A layer whose write-back has to wait
for that of the previous layer (interface specification, section Engine shares) writes
every word back that many cycles later. A read of a column whose write is still
pending holds the read stream until the write is done.

With the committed table the model counts 0 stall cycles per iteration. Inside each
layer, columns that the layer after next reads again are placed first, and the count
stays at 0 up to a ``WritebackLatency`` of 24.

Cost booking
------------

A decode with iteration limit ``n`` is booked at ``max_cost(n) = (n + 1) * 320 + 64``
engine cycles (the ``pgh_pkg`` function), and a raw job is booked at limit 0. An
engine must never spend more cycles than that on one decode. The cycles it actually
spent are reported on its usage port and refunded against the booking.

Measured performance
--------------------

The model was run on random codewords with hard reads (LLR +4 and -4) at iteration
limit 20.

.. list-table:: Hard-read decoding at limit 20
   :header-rows: 1
   :widths: 25 25 25 25

   * - Bit error rate
     - Codewords
     - Mean iterations
     - Frame error rate
   * - 0.001
     - 400
     - 2.57
     - 0
   * - 0.0025
     - 400
     - 3.84
     - 0
   * - 0.005
     - 300
     - 6.11
     - 0
   * - 0.008
     - 300
     - 10.91
     - 0.020
   * - 0.009
     - 300
     - 15.18
     - 0.280
   * - 0.010
     - 300
     - 18.64
     - 0.697

The soft reads of the vector set model the threshold voltage as +1 for bit 0 and -1
for bit 1 with Gaussian noise, and a read is strong when its voltage is more than 0.6
away from zero. At a noise of 0.45 the raw bit error rate is 0.0132, and all 300
codewords decode in 6.81 iterations on average. At 0.55 (raw bit error rate 0.0346)
every codeword fails.

No converged decode in these runs ended on a wrong codeword. The throughput run uses
the largest bit error rate on a 0.00025 grid at which the mean stays at 4 or fewer,
which ``dv/tests/cases/operating_point.txt`` records.

Model and vectors
-----------------

The reference model is the Python package in ``model/pgh_model``. Run every command
from the repository root.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - Result
   * - ``python3 model/construct_code.py``
     - Rebuilds the code, checks it, prints the stall count and writes the table image
   * - ``python3 model/write_ldpc_vectors.py OUT``
     - Writes the engine case file (233 cases, add ``--quick`` for 44)
   * - ``python3 model/find_operating_point.py``
     - Writes ``dv/tests/cases/operating_point.txt``
   * - ``python3 -m pytest -q model/tests``
     - Runs the model tests

Each case in the case file is one engine job, written as follows:

.. list-table:: Case file lines
   :header-rows: 1
   :widths: 45 55

   * - Line
     - Content
   * - ``case <index> <limit> <raw> <status> <iterations> <corrected> <layers>``
     - Job fields and expected result, status as in ``decode_status_e``, layers
       processed (0 for raw)
   * - ``llr <column> <128 hex digits>``
     - 148 lines, the load word of the column with lane ``k`` at bits [4k+3:4k]
   * - ``hard <column> <32 hex digits>``
     - 130 lines for a converged or raw job only, lane ``k`` at bit ``k``
   * - ``end``
     - End of the case

Hex values are printed most significant digit first. The full set covers hard reads
from error-free to past the waterfall, soft reads (LLR +2, -2, +7 and -7), raw jobs,
iteration limits 1, 2, 4, 8 and 20, codewords that never converge, and the extension
at the limit. Cases 228 to 230 of the full set (39 to 41 with ``--quick``) converge only
in the extension, and cases 231 and 232 (42 and 43) fail in it.
