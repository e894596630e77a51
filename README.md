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
| BCH decoder: 64-bit syndromes, inversion-free Berlekamp-Massey, 32-way Chien search, arbiter of four engines onto two decoders | built, checked against the model and galois |
| Matcher: request-grant-accept with grant passing, weighted deficits with separate bookings and credit kept by backlog | built, bit-exact with the model |
| Recovery ladder: 128 contexts, per-channel per-partition queues, retries, soft sense, raw step, erased pages | built |
| Channel ports with the three-sense merge, 16 codeword buffers with quotas and LUTs | built |
| Registers with shadowed settings and apply checks, descriptor prefetch, in-order completion with 0xFF fill | built |
| SECDED on every RAM with clearing sweep and scrubber, TMR control registers | built in the shared wrappers and used by every unit |
| Top level with every unit of the main path, end-to-end tests against the model | built |
| Formal proofs of matching validity, the passing bound, quotas and buffer conservation (`make formal`) | five of seven property sets proven, see the known issues |
| Patrol reads under a per-partition engine budget, refresh queue with merging by block, SRAM scrub pacing and pass counts (`pgh_scrub`) | built, checked against the model |
| Safety counters unit, coverage, layout | not built yet |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected user bits per cycle, eight partitions, all channels streaming | at least 47 | 58.3 (63.5 after start-up) | `make throughput` |
| Corrected user bits per cycle, partitions 0 to 6 streaming on every channel, patrol at 8,192 engine cycles per window in all eight partitions, SRAM scrubbing on | at least 47 | 49.7 (53.3 after start-up) | `make scrub-playback` |
| Patrol engine cycles of one partition in one budget window, budget 8,192 | at most two budgets plus one step | 8,375 at most | `make scrub-playback` |
| Corrected user bits per cycle, one partition | at least 47 | 58.6 (63.7 after start-up) | `make throughput` |
| Maximum-size matchings, 100,000 random request matrices (p = 1/2) | at least 98% | 99.984% | `make test-match` |
| Lowest weighted engine-cycle share of a backlogged partition per 100,000-cycle window, partition 0 in soft decode | at least 95% | 50.0% (missed, see the known issues) | `make isolation` |
| The same, with buffer quotas and reserves sized by weight | at least 95% | 80.5% (missed) | `make isolation-weighted` |
| Decision slots at maximum size in the top-level runs (slots with a request) | at least 98% | 100% (257 of 257, 244 of them with a maximum of one pair) | `make match-top` |
| Random single iteration, N = 4 and N = 8 | 0.684 and 0.656 within 1% | 0.6831 and 0.6555 | `make model-test` |
| Flip-flops per protected bit after `opt_dff -sat` and `abc -dff`, with every flop flipped in the gate netlist | 3 | 3 (75 of 75), upsets corrected and counted | `make test-tmr-netlist` |
| LDPC cycles per iteration | 304 plus stalls | 304.00 (0 stalls) | `make test-ldpc` |
| BCH cycles per sector, with and without errors | at most 697 | 541 and 261 | `make test-bch` |
| Channel bit error rate for a mean of 4 or fewer iterations | found by the model | 0.0025 (3.84 iterations) | `python3 model/find_operating_point.py` |

The throughput runs use pages at the operating point's bit error rate, where the
model's mean iteration count is 3.78, and count 16,384 data bits per sector completed
as OK, from the first doorbell to the last completion.

## Using the repository

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | model tests (pytest) and every unit testbench |
| `make elab` | Yosys elaboration of every file list, and the TMR preservation check |
| `make test-tmr-netlist` | synthesis of triplicated registers to gates and upsets flipped in the netlist (part of `make test`) |
| `make mutants` | the committed mutant table against each unit's test |
| `make throughput` | the throughput target at the top level (part of `make test`) |
| `make test-scrub` | the scrub unit test against the model (part of `make test`) |
| `make scrub-playback` | patrol at the largest budget beside full playback, with SRAM scrubbing on (part of `make test`) |
| `make isolation` | the isolation stress target at the top level (not part of `make test`) |
| `make isolation-weighted` | the same run with buffer quotas and reserves sized by weight (not part of `make test`) |
| `make match-top` | the matching figure from top-level runs, judged with SciPy (not part of `make test`) |
| `make formal` | SymbiYosys proofs (not part of `make test`) |
| `bash .ci/run` | lint, test, elab and mutants, as CI runs them |

You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Python 3 with
NumPy, SciPy, galois and pytest. `.ci/run` installs the Python packages.

The documents are in `doc/`: the interface specification, the code and decoder, engine
scheduling, the wrappers, the testbench models and the design review.

## Known issues

| Item | Reason |
|---|---|
| Isolation stress target (95% of the weighted share per 100,000-cycle window) | missed after two attempts. `make isolation` (seed 1, partition 0 on a dead die in soft decode, partitions 1 to 7 backlogged with weights 1, 2, 4, 8, 1, 2, 4, every partition at quota 4 and reserve 2) gives partitions 3, 4 and 7 a lowest share of 92.0%, 50.0% and 93.7%. With every reserve at 2, each partition holds two buffers, which supply about 62,000 engine cycles per window, below the 117,000 that partition 4 needs. `make isolation-weighted` sizes quotas (2, 2, 3, 4, 6, 2, 3, 4) and reserves (1, 1, 1, 2, 4, 1, 1, 2) by weight. Its best figure is a lowest share of 80.5% (partition 1, weight 1), partition 4 reaches 91.2% and partition 0 takes 104% to 148%. In its last window partition 4 ran out of descriptors, so that run needs more pages. The first run, before credit was kept by backlog, gave 60.2%, 32.9% and 58.9%. Neither run is part of `make test` |
| Replenish quantum | one round of replenishes (16,384 per unit of weight) is longer than the 100,000-cycle window at the weights above, and a model run in which every share is reachable gives weight-1 partitions 78% in their worst window (96% with a quantum of 4,096). The quantum is unchanged |
| Completion slot RAMs in `pgh_cpl` | not scrubbed. The unit has no scrub step input yet, so these two long-lived RAMs rely on the correction of functional reads. The prefetch, descriptor, link and code table RAMs are scrubbed |
| Patrol engine cycles in `make scrub-playback` | the testbench counts patrol cycles from the engines' usage reports, whose patrol flag the engine derives from the context number (120 and above), so a wrong flag would also mislead the check |
| Safety unit (`pgh_safe`) and the upset campaign | not built yet. Events are counted in `pgh_regs` |
| Upsets inside the RAM wrappers' sweep state and the FIFO pointers | corrected by the vote or not triplicated, and not counted, because those wrappers have no mismatch output |
| Slot lookups in `pgh_cpl` | a sector lookup also reads the finish word of its slot, so a stale uncorrectable finish word left in a reused slot is counted as an uncorrectable error although no codeword uses it |
| Head descriptor of each partition in `pgh_regs` | the three queued behind it are in the SECDED prefetch RAM, but the one at the head waits in a plain 81-bit register, so an upset there while admission is blocked hands out a wrong descriptor |
| TMR copies through a flat front end | each copy is a kept `pgh_tmr_copy` module, and `opt_dff -sat` and `abc -dff` leave the copies apart only when synthesis reads the design with its hierarchy kept (`read_slang --keep-hierarchy`). A flat read leaves only the `keep` attributes, which those two passes ignore |
| Matching figure at the top level | `make match-top` judges only 257 slots, nearly all with one possible pair, because the engines are busy most of the time. The 98% figure over 100,000 matrices rests on `make test-match`. `match-top` is not part of `make test` |
| `make formal`, set `reserve-apply` | fails with a counterexample: after one partition holds a buffer above its reserve, an apply can raise the other reserves to 16 in total, and a partition below its reserve is then refused until that buffer is released. `make formal` is not part of CI |
| `make formal`, set `reserve-quiescent` | undecided, the induction times out at 300 seconds, which counts as a failure |
| Formal sizes | the buffer proofs run at 16 buffers and 8 partitions, because `pgh_llr` takes those counts from the package, and the proofs merge the TMR copies, so upsets are outside them |
| Coverage, synthesis timing and layout | not run yet |
| CI duration | `bash .ci/run` took 38 minutes on an 8-core machine (205 CPU-minutes), against an aim of ten. Most of it is the C++ compile of each unit testbench, once for the tests and once for every mutant. On a 2-core machine expect well over an hour |
| Two waived mutants | both are provably equivalent (listed with reasons in `dv/mutants/waivers.tsv`) |
