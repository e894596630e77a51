# Pronghorn-LDPC

Pronghorn-LDPC is the read side of a flash controller for a spaceflight solid-state
recorder. It reads codewords from eight NAND channels, decodes a quasi-cyclic LDPC
inner code of 18,944 bits at rate 0.878 with four layered min-sum engines, cleans up
with a BCH outer code over GF(2^15) that corrects 8 bits, and writes corrected 2 KiB
sectors and completion records to system memory. Weak pages climb a recovery ladder
of retries and a soft sense. Eight partitions share the engines under quotas and
weighted deficits. The RTL is SystemVerilog for IHP SG13G2 at one 64 MHz clock.

```
              APB4                                   AXI4 manager (128-bit)
                |                                      ^            |
          +-----v------+   descriptors          +------+-----+      |
          |  pgh_regs  |------------------------> pgh_ladder |      |
          |  prefetch  |<-- AXI AR/R ------------|  contexts  |      |
          +------------+                        +--+---^--+--+      |
                                   read commands   |   |  | slots   |
  8 NAND   +-----------+  column   +-----------+   |   |  |   +-----+-----+
 channels--> pgh_chan  |---------->  pgh_llr   <---+   |  +--->  pgh_cpl  |--> AXI AW/W/B
           | 8 ports   |  writes   | 16 buffers|       |      | reorder,  |
           +-----------+           | LUTs      |       |      | records   |
                                   +-----+-----+       |      +-----^-----+
                             loads       |   ^ grants  |            | sectors
                          +--------------v-+ |         |      +-----+-----+
                          | pgh_ldpc x 4   | +--pgh_match     | pgh_bch x2|
                          | layered min-sum|---------------->| BM, Chien |
                          +----------------+  hard decisions  +-----------+
```

## Features

| Feature | State |
|---|---|
| LDPC engine: 256 lanes, two circulants per cycle, 6-bit messages, early stop with extension at the limit, double-buffered input and output | built, bit-exact with the model |
| BCH decoder: 64-bit syndromes, inversion-free Berlekamp-Massey, 32-way Chien search, arbiter of four engines onto two decoders | see known issues |
| Matcher: request-grant-accept with grant passing, weighted deficits with separate bookings | built, bit-exact with the model |
| Recovery ladder: 128 contexts, per-channel per-partition queues, retries, soft sense, raw step, erased pages | built |
| Channel ports with the three-sense merge, 16 codeword buffers with quotas and LUTs | built |
| Registers with shadowed settings, descriptor prefetch, completion unit | see known issues |
| SECDED on every RAM with clearing sweep and scrubber, TMR control registers | wrappers built and used by every unit |
| Patrol scrub scheduler, safety counters unit, formal proofs, layout | not built yet |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Maximum-size matchings, 100,000 random request matrices (p = 1/2) | at least 98% | 99.984% | `make test-match` |
| Random single iteration, N = 4 and N = 8 | 0.684 and 0.656 within 1% | 0.6831 and 0.6555 | `make model-test` |
| LDPC cycles per iteration | 304 plus stalls | 304.00 (0 stalls) | `make test-ldpc` |
| Channel bit error rate for a mean of 4 or fewer iterations | measured | 0.0025 (3.84 iterations) | `python3 model/find_operating_point.py` |
| Corrected user bits per cycle | at least 47 | not measured yet | `make throughput` |

## Using the repository

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | model tests (pytest) and every unit testbench |
| `make elab` | Yosys elaboration of every file list, and the TMR preservation check |
| `make mutants` | the committed mutant table against each unit's test |
| `bash .ci/run` | everything above, as CI runs it |

You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Python 3 with
NumPy, SciPy, galois and pytest. `.ci/run` installs the Python packages.

The documents are in `doc/`: the interface specification, the code and decoder, engine
scheduling, the wrappers, the testbench models and the design review.

## Known issues

| Item | Reason |
|---|---|
| Top-level integration and the top-level testbench | in progress |
| Throughput, isolation and scrub budget targets | not measured yet |
| `pgh_scrub`, `pgh_safe`, formal proofs, coverage, layout | not built yet |
