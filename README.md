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
| Safety unit: a saturating counter per TMR source and per RAM, first uncorrectable error, safety interrupts | built, checked against a model in its testbench |
| Top level with every unit of the main path, end-to-end tests against the model | built |
| Formal proofs of matching validity, the passing bound, quotas and buffer conservation (`make formal`) | five of seven property sets proven, see the known issues |
| Patrol scrub scheduler, top-level upset campaign, coverage, layout | not built yet |
| Patrol reads under a per-partition engine budget, refresh queue with merging by block, SRAM scrub pacing and pass counts (`pgh_scrub`) | built, checked against the model |
| Safety counters unit, coverage, layout | not built yet |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected user bits per cycle, eight partitions, all channels streaming | at least 47 | 57.8 (62.8 after start-up) | `make throughput` |
| Corrected user bits per cycle, one partition | at least 47 | 58.4 (63.5 after start-up) | `make throughput` |
| Corrected user bits per cycle, eight partitions, all channels streaming | at least 47 | 58.3 (63.5 after start-up) | `make throughput` |
| Corrected user bits per cycle, partitions 0 to 6 streaming on every channel, patrol at 8,192 engine cycles per window in all eight partitions, SRAM scrubbing on | at least 47 | 49.7 (53.3 after start-up) | `make scrub-playback` |
| Patrol engine cycles of one partition in one budget window, budget 8,192 | at most two budgets plus one step | 8,375 at most | `make scrub-playback` |
| Corrected user bits per cycle, one partition | at least 47 | 58.6 (63.7 after start-up) | `make throughput` |
| Maximum-size matchings, 100,000 random request matrices (p = 1/2) | at least 98% | 99.984% | `make test-match` |
| Lowest weighted engine-cycle share of a backlogged partition per 100,000-cycle window, partition 0 in soft decode, weights 1, 2, 4, 8, 1, 2, 4 on partitions 1 to 7, quotas and reserves by the supply rule | at least 95% | 91.4% (partition 6, window 7, missed, see the known issues) | `make isolation` |
| The same with every weight 4 | at least 95% | 95.2% (partition 5, window 7) | `make isolation-scenarios` |
| The same with partition 0 on engines 0 and 1 only | at least 95% | 90.8% (partition 2, window 6, missed) | `make isolation-scenarios` |
| The same with partition 4 idle in mid-run | at least 95% | 81.9% (partition 2, window 5, while partition 4 drains), 83.4% for partition 4 in window 19, the first full window after its return (missed) | `make isolation-scenarios` |
| The same with the weights and quotas of partitions 4 and 5 swapped in mid-run | at least 95% | 65.2% (partition 5 at its new weight 8, window 16, missed) | `make isolation-scenarios` |
| The same with every quota 4 and reserve 2, outside the supply rule (figure only) | none | 49.9% (partition 4, window 6) | `make isolation-fixed` |
| Buffer hold from reservation to load end, partitions of weight 4 and 8 | 3,600 used for sizing | 3,559 to 3,648 (2,790 of it to the verdict) | `make isolation` |
| Decision slots at maximum size in the top-level runs (slots with a request) | at least 98% | 100% (257 of 257, 244 of them with a maximum of one pair) | `make match-top` |
| Random single iteration, N = 4 and N = 8 | 0.684 and 0.656 within 1% | 0.6831 and 0.6555 | `make model-test` |
| Flip-flops per protected bit after `opt_dff -sat` and `abc -dff`, with every flop flipped in the gate netlist | 3 | 3 (75 of 75), upsets corrected and counted | `make test-tmr-netlist` |
| LDPC cycles per iteration | 304 plus stalls | 304.00 (0 stalls) | `make test-ldpc` |
| BCH cycles per sector, with and without errors | at most 697 | 541 and 261 | `make test-bch` |
| Worst setup slack at 64 MHz, slow corner, before placement, `pgh_ldpc` synthesized alone | at least 0 ns | 0.301 ns | `make synth` |
| The same, the rest of `pgh_top` with `pgh_ldpc` as a black box | at least 0 ns | -8.015 ns (missed, see the known issues) | `make synth` |
| Cell and macro area of four engines and the rest of the top, before placement | none given | 126 mm2, of which 96.7 mm2 are SRAM macros | `make synth` |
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
| `make isolation` | the isolation target run at the top level (not part of `make test` while it misses) |
| `make isolation-scenarios` | the other isolation scenarios: equal weights, engine mask, idle partition, weight change (not part of `make test`) |
| `make isolation-fixed` | the isolation run with every quota 4 and reserve 2, printed as a figure (not part of `make test`) |
| `make test-scrub` | the scrub unit test against the model (part of `make test`) |
| `make scrub-playback` | patrol at the largest budget beside full playback, with SRAM scrubbing on (part of `make test`) |
| `make isolation` | the isolation stress target at the top level (not part of `make test`) |
| `make isolation-weighted` | the same run with buffer quotas and reserves sized by weight (not part of `make test`) |
| `make match-top` | the matching figure from top-level runs, judged with SciPy (not part of `make test`) |
| `make formal` | SymbiYosys proofs (not part of `make test`) |
| `make synth` | Yosys synthesis to SG13G2 cells and SRAM macros, and slow-corner timing at 64 MHz with OpenROAD (not part of `make test`) |
| `bash .ci/run` | lint, test, elab and mutants, as CI runs them |

You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Icarus Verilog, g++,
Python 3 with NumPy, SciPy, galois and pytest, and preferably ccache. `.ci/run` installs
ccache, g++ and make with apt-get and the Python packages with pip. The EDA tools must
already be on `PATH`.

Run make with `-j` and the number of cores, for example `make -j$(nproc) test`. Every
testbench compiles its C++ inside make's own job slots, so one `-j` sizes the whole run.
When ccache is installed, builds share a compiler cache in `build/ccache`, so that a
mutant recompiles only the files its change touches. `make mutants` runs one mutant per
core and starts each one from the unit build that `make test` left.

Every testbench run uses a fixed Verilator seed (`SIM_SEED`, 1 by default) and starts
from a zero initial state (`SIM_INIT=0`), so each run and each figure repeats exactly.
`make test SIM_SEED=7 SIM_INIT=2` runs from a random initial state drawn from seed 7.

`bash .ci/run` runs lint, test and elab as one `make -j$(nproc)`, then the mutants of
every unit whose own tests passed, and ends with a count of passed and failed checks.
You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Python 3 with
NumPy, SciPy, galois and pytest. `.ci/run` installs the Python packages. `make synth`
also needs OpenROAD and the IHP SG13G2 PDK under `$PDK_ROOT`.

The documents are in `doc/`: the interface specification, the code and decoder, engine
scheduling, the wrappers, memories and synthesis, the testbench models and the design
review.

## Known issues

| Item | Reason |
|---|---|
| Isolation target (95% of the weighted share per 100,000-cycle window) | missed. `make isolation` (seed 1, partition 0 on a dead die in soft decode at weight 4, partitions 1 to 7 backlogged with weights 1, 2, 4, 8, 1, 2, 4, quotas 3, 2, 2, 3, 5, 2, 2, 3 and reserves 2, 1, 1, 2, 4, 1, 1, 2 by the supply rule, warm-up 50,000 cycles, ten windows, measured with the deficit rules that charge uncredited decodes only down to zero and before the partition value counted half of each booking) gives partitions 6, 3 and 4 a lowest share of 91.4%, 91.7% (window 0) and 95.0% (just under 95 before rounding), while partitions 1 and 5 (weight 1) take 110% to 150%. Partitions of weight 4 and 8 waited 620 to 710 cycles for an engine on average, so their buffers supply the share on average, but when an engine frees, a partition with credit often has no buffer ready, and the engine goes to a weight-1 partition without credit, which is charged only down to zero. The run stays out of `make test` until it passes. `make isolation-scenarios` misses as well: 90.8% with partition 0 on two engines, 81.9% while partition 4 drains for an idle spell (quotas sized for all eight weights cannot feed the larger shares of the others then), and 83.4% for partition 4 in the first window after it returns, and 65.2% for partition 5 after the weight swap gives it weight 8, while partitions 1 and 4 at weight 1 take up to 226% and the engines are 94% busy. In that run partition 1 ran out of descriptors after window 20, and in `make isolation-fixed` partitions 1 and 5 ran out after four and five windows at about 200% of their share, so both runs fail their window count as well |
| Isolation windows with a partial backlog | the top-level runs judge every partition that is backlogged throughout a window against the weights of the partitions that have descriptors published and not completed in each cycle, so they also judge windows in which another partition drains, returns or applies a new weight. The scheduling chapter judges no partition in such windows. The figures above are the stricter ones |
| Replenish quantum | one round of replenishes (16,384 per unit of weight) is longer than the 100,000-cycle window at the weights above, and a model run in which every share is reachable gives weight-1 partitions 78% in their worst window (96% with a quantum of 4,096). The quantum is unchanged |
| Patrol scrub (`pgh_scrub`) and its budget test | not built yet. Patrol inputs of the ladder are tied off in `pgh_top` |
| Top-level upset campaign | not built yet. `pgh_safe` is checked by its unit testbench only |
| Uncorrectable error in an engine's hard-decision buffer | counted, but the codeword is not failed at once. The flipped bits reach the BCH decoder like channel errors, which corrects up to eight per codeword, and a raw codeword (step 9) writes them into its sector |
| Scrub steps | `pgh_top` drives `scrub_step` from `CONTROL.scrub` in every cycle until `pgh_scrub` paces it |
| Mutant M34 (`pgh_safe`, first-error search starting two entries past the end of the event vector) | survives `test-safe`. The two extra iterations read outside `ram_event_i`, which every simulator returns as no event, so no testbench can tell the difference. It is not waived, because the two waivers allowed are taken, so `make mutants` reports it. It was not checked with eqy, where the out-of-range read is undefined rather than zero |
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
| CI duration | not yet timed end to end after the build changes. The sum of per-target CPU times, measured on a shared and heavily loaded machine, is about 40 CPU-minutes for lint, test and elab and about 18 for the mutants, against 205 CPU-minutes for the last full `bash .ci/run` before them. That points to about 12 minutes on 8 cores, where the top-level build and its runs are the longest chain, and about 30 minutes under `taskset -c 0,1`. Time both with `bash .ci/run` on an idle machine before relying on them |
| Coverage and layout | not run yet |
| Timing at 64 MHz outside the engines | the -8.015 ns and 20,814 failing endpoints above were measured before these paths were cut. The stranded-context search of `pgh_ladder` is registered. Each admission waits in a register between the partition arbiter and the event stage, so the descriptor and patrol ready signals no longer depend on the event stage, and a waiting admission counts as in flight. The apply check of `pgh_regs` uses a registered total of the active reserves. The release counts of `pgh_llr` and the booked costs of `pgh_match` are summed in balanced trees, with the same results. The event stage of the ladder (arbiter, context lookup and decision) still runs combinationally into the ready signals of the channels and BCH decoders |
| RAM shapes | the APP banks (74 x 1296), check summaries (18 x 2448) and message queues (32 x 2349) of the engines fill a small part of each two-port macro and take 63.4 of the 96.7 mm2 of macros. They are not reshaped |
| Two-port macros | the macros have no collision handling, so each two-port array holds its writes for one cycle, which costs two words of flip-flops per array (about 15,000 flip-flops per engine) |
| Unit tests on the macro models | `make test-ldpc` with `PGH_SRAM_MACROS` and the models passes phases 1 and 2 (304.00 cycles per iteration, bit-exact) and fails 4 checks of phase 3, because the testbench flips stored bits through `u_array.words_q`, which the macro build does not use |
| CI duration | `bash .ci/run` took 38 minutes on an 8-core machine (205 CPU-minutes), against an aim of ten. Most of it is the C++ compile of each unit testbench, once for the tests and once for every mutant. On a 2-core machine expect well over an hour |
| Invariants of the corner tests at the ports | `test-top` tests `mix1` to `mix3` count the reads open at the channel ports against each partition's quota, which is a lower bound on the buffers it holds. Engine masks are not visible at the ports, so masked pairs rest on `test-match` and on `make match-top`, which judges `mix1` but only for requested pairs. The port rule for reset and the resume after quiesce are proposed rules in the interface specification, not yet confirmed for the design |
| Two waived mutants | both are provably equivalent (listed with reasons in `dv/mutants/waivers.tsv`) |
