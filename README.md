# Pronghorn-LDPC

Pronghorn-LDPC is the read side of a flash controller for a spaceflight solid-state
recorder. It reads codewords from eight NAND channels, decodes a quasi-cyclic LDPC
inner code of 18,944 bits at rate 0.878 with four layered min-sum engines, cleans up
with a BCH outer code over GF(2^15) that corrects 8 bits, and writes corrected 2 KiB
sectors and completion records to system memory. Weak pages climb a recovery ladder
of retries and a soft sense. Eight partitions share the engines under quotas and
weighted deficits, patrol reads scrub the flash under a per-partition engine budget,
and the control logic is triplicated while every RAM carries SECDED. The RTL is
SystemVerilog for IHP SG13G2 at one 64 MHz clock.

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

   APB 0x800                        APB 0xC00
  +-------------+  patrol reads    +-------------+
  |  pgh_scrub  |--> pgh_ladder    |  pgh_safe   |<-- TMR mismatches and RAM
  | budgets,    |<-- refresh       | counters,   |    events of every unit
  | refresh     |    requests      | first error,|
  | queue, SRAM |--> scrub steps   | interrupts  |
  | scrub pace  |    to every RAM  +-------------+
  +-------------+
```

## Features

| Feature | State |
|---|---|
| LDPC engine: 256 lanes, two circulants per cycle, 6-bit messages, early stop with extension at the limit, double-buffered input and output | built, bit-exact with the model |
| BCH decoder: 64-bit syndromes, inversion-free Berlekamp-Massey, 32-way Chien search, arbiter of four engines onto two decoders | built, checked against the model and galois |
| Matcher: request-grant-accept with grant passing, weighted deficits credited on a round clock, bookings kept apart, long decodes held to credit | built, bit-exact with the model |
| Recovery ladder: 128 contexts, per-channel per-partition queues, retries, soft sense, raw step, erased pages, patrol steps parked until booked | built |
| Channel ports with the three-sense merge, 16 codeword buffers with quotas and LUTs | built |
| Registers with shadowed settings and apply checks, descriptor prefetch, in-order completion with 0xFF fill | built |
| Patrol scrub (`pgh_scrub`): patrol reads under a per-partition engine budget, refresh queue with merging by block, SRAM scrub pacing and pass counts | built, checked against the model |
| Safety unit (`pgh_safe`): a saturating counter per TMR source and per RAM, first uncorrectable error, safety interrupts | built, checked against a counter model in its testbench |
| SECDED on every RAM with clearing sweep, paced scrubber and write-back of corrected reads, TMR control registers, FIFO pointers and wrapper state | built in the shared wrappers and used by every unit |
| Top level with every unit, end-to-end tests against the model, ladder and reset corner cases, mixed traffic with applies and quiesce | built |
| Top-level upset campaign: flips of every TMR register and errors in every RAM array under traffic, through VPI | built, the register trials in `make test`, the RAM trials outside it, see the known issues |
| Synthesis to SG13G2 cells and SRAM macros with slow-corner timing (`make synth`) | built, timing missed outside the engines |
| Formal proofs of matching validity, the passing bound, quotas and buffer conservation (`make formal`) | five of seven property sets proven, see the known issues |
| Coverage and layout | not built yet |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected user bits per cycle, eight partitions, all channels streaming (after start-up, judged; overall in parentheses) | at least 47 | 63.6 (58.5) | `make throughput` |
| The same, one partition | at least 47 | 63.4 (58.4) | `make throughput` |
| The same, partitions 0 to 6 streaming on every channel, patrol at 8,192 engine cycles per window in all eight partitions, SRAM scrubbing on | at least 47 | 49.0 (45.9) | `make scrub-playback` |
| Patrol engine cycles of one partition in one 65,536-cycle budget window, budget 8,192 | at most two budgets plus one step | 8,375 at most | `make scrub-playback` |
| Lowest weighted engine-cycle share of a backlogged partition per 100,000-cycle window, partition 0 in soft decode, weights 1, 2, 4, 8, 1, 2, 4 on partitions 1 to 7, quotas and reserves by the supply rule | at least 95% | 93.3% (partition 4, window 8, missed) | `make isolation` |
| The same in the system model of the scheduler, seeds 1 to 3 | at least 95% | 94.2% | `python3 model/simulate_isolation.py` |
| Maximum-size matchings, 100,000 random request matrices (p = 1/2) | at least 98% | 99.990% | `make test-match` |
| Decision slots at maximum size in the top-level runs (slots with a request) | at least 98% | 100% (257 of 257, 244 of them with a maximum of one pair), measured before the current deficit rules and not run again since | `make match-top` |
| Random single iteration, N = 4 and N = 8 | 0.684 and 0.656 within 1% | 0.6831 and 0.6555 | `make model-test` |
| Register flips under traffic, own counter at exactly 1 and every other at 0 | every flip | 200 of 200, plus 2 in the first cycle after reset | `make test-upset-registers` |
| Register flips that meet a transition of their register | at least 10% per run | 12% and 17% (seeds 1 and 2), copies a, b and c flipped 34, 33 and 33 times in each | `make test-upset-registers` |
| Flip-flops per protected bit after `opt_dff -sat` and `abc -dff`, with every flop flipped in the gate netlist | 3 | 3 (75 of 75), upsets corrected and counted | `make test-tmr-netlist` |
| LDPC cycles per iteration | 304 plus stalls | 304.00 (0 stalls) | `make test-ldpc` |
| BCH cycles per sector, with and without errors | at most 697 | 541 and 261 | `make test-bch` |
| Worst setup slack at 64 MHz, slow corner, before placement, `pgh_ldpc` synthesized alone | at least 0 ns | 0.301 ns | `make synth` |
| The same, the rest of `pgh_top` with `pgh_ldpc` as a black box | at least 0 ns | -9.127 ns, 21,757 failing endpoints (missed, see the known issues) | `make synth` |
| Cell and macro area of four engines and the rest of the top, before placement | none given | 126 mm2, of which 96.7 mm2 are SRAM macros | `make synth` |
| Channel bit error rate for a mean of 4 or fewer iterations | found by the model | 0.0025 (3.84 iterations) | `python3 model/find_operating_point.py` |
| `bash .ci/run` in a fresh clone with an empty HOME, 8 cores | at most 20 minutes | 18 minutes 15 seconds on 6 of the 8 cores (`taskset -c 2-7`, while the 2-core run below used the other two), 91 passed, 0 failed | `bash .ci/run` |
| `bash .ci/run` under `taskset -c 0,1`, fresh clone, empty HOME | at most 60 minutes | 41 minutes 23 seconds (lint, test and elab 30 minutes, 41 mutants 11 minutes), measured on the commit before the three-channel matcher run was added, where mutant M44 still survived | `bash .ci/run` |

The throughput runs use pages at the operating point's bit error rate, where the
model's mean iteration count is 3.78. They count 16,384 data bits per sector completed
as OK. The overall figure runs from the first doorbell to the last completion, and the
judged figure starts at the first completion. Every run uses a fixed seed and a random
initial state drawn from it, so each figure repeats exactly.

## Using the repository

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | model tests (pytest), every unit testbench and the top-level tests below that say so |
| `make elab` | Yosys elaboration of every file list, and the TMR preservation check |
| `make mutants` | the committed mutant table against each unit's test |
| `make test-top` | the top-level scenarios, corner cases and mixed traffic (part of `make test`) |
| `make throughput` | the throughput target (part of `make test`) |
| `make scrub-playback` | patrol at the largest budget beside full playback, with SRAM scrubbing on (part of `make test`) |
| `make isolation` | the isolation target run, which prints its figure (part of `make test`) |
| `make isolation-target` | the same run, failing while any partition misses 95% (not part of `make test`) |
| `make isolation-scenarios` | equal weights, engine mask, idle partition and weight change (not part of `make test`) |
| `make isolation-fixed` | the isolation run with every quota 4 and reserve 2, printed as a figure (not part of `make test`) |
| `make test-upset-registers` | the register trials of the upset campaign (part of `make test`) |
| `make test-upset`, `make upset-full` | the whole upset campaign, on two and on eight seeds (not part of `make test`) |
| `make test-tmr-netlist` | triplicated registers synthesized to gates, with every flop flipped (part of `make test`) |
| `make match-top` | the matching figure from top-level runs, judged with SciPy (not part of `make test`) |
| `make formal` | SymbiYosys proofs (not part of `make test`) |
| `make synth` | Yosys synthesis to SG13G2 cells and SRAM macros, and slow-corner timing at 64 MHz with OpenROAD (not part of `make test`) |
| `bash .ci/run` | lint, test, elab and the mutants of every unit whose tests passed, as CI runs them |

You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Icarus Verilog, g++,
ccache and Python 3 with NumPy, SciPy, galois and pytest. `.ci/run` installs ccache,
g++ and make with apt-get and the Python packages with pip. The EDA tools must already
be on `PATH`. `make synth` also needs OpenROAD and the IHP SG13G2 PDK under `$PDK_ROOT`.

Run make with `-j` and the number of cores, for example `make -j$(nproc) test`. Every
testbench compiles its C++ inside make's own job slots, so one `-j` sizes the whole
run, and builds share a compiler cache in `build/ccache`, so that a mutant recompiles
only the files its change touches. Every run uses a fixed Verilator seed (`SIM_SEED`,
1 by default) and a random initial state drawn from it (`SIM_INIT=2`).

The documents are in `doc/`: the interface specification, the code and decoder, engine
scheduling, the wrappers, memories and synthesis, the testbench models, verification
and the design review.

## Known issues

| Item | Reason |
|---|---|
| Isolation target (95% of the weighted share per 100,000-cycle window) | missed. `make isolation` (partition 0 on a dead die in soft decode at weight 4, partitions 1 to 7 backlogged with weights 1, 2, 4, 8, 1, 2, 4, quotas 3, 2, 2, 3, 5, 2, 2, 3 and reserves 2, 1, 1, 2, 4, 1, 1, 2 by the supply rule, ten windows after a 50,000-cycle warm-up) gives lowest shares of 94.8%, 93.7%, 93.3%, 94.5% and 94.1% to partitions 2, 3, 4, 6 and 7, while the weight-1 partitions 1 and 5 take 114%. When an engine frees, a partition with credit often has no buffer ready, and the engine goes to a partition without credit. The system model gives 94.2% at best. The run is part of `make test` and prints its figure, and `make isolation-target` fails on the miss. The scheduling rules have been redesigned three times, and the miss stays listed |
| Other isolation scenarios | `make isolation-scenarios` was last run before the final matcher rule (half of each booking counted in the partition value): 95.2% with equal weights, 90.8% with partition 0 on two engines, 81.9% while partition 4 drains for an idle spell and 83.4% for it in the first window after its return, and 65.2% for partition 5 after a weight swap gives it weight 8. The top-level runs also judge windows in which another partition drains or applies a new weight, which the scheduling chapter does not judge |
| Upset campaign | only the register trials are part of `make test` (`make test-upset-registers`, 3.7 CPU-minutes). The whole campaign (`make test-upset`) needs far more than the CI budget, and its last run failed. The merge planes of channels 0, 1, 3, 4 and 6, plane 1 of nine codeword buffers and the hard-decision banks held after the first group did not count a single-bit error within 100,000 cycles, although the vectors soft-sense early on every channel, and the traffic of 160 descriptors ended before the double-bit trials. The merge planes that did count were rewritten by one soft read in that time, so the traffic soft-senses each channel less often than the vectors suggest |
| Code table write-back | a single-bit error in a code table word is counted when a decode reads it, but `make test-upset` (seed 2) saw the corrected word written back 679 to 2,231 cycles later, not in the next cycle of the write port as "SRAM scrub schedule" says. The table is a single-port array, so the write-back seems to wait for a cycle without a decode read |
| Code table reload after a table fault | the campaign waits for `STATUS.engines_idle`, reloads the table and checks that no table write is answered with `PSLVERR`, the rule that a change in the register file brings. It has not been run against a design with that rule, and the last run skipped it as known issue `table_reload` |
| Double-bit errors in the hard-decision buffers | the campaign expects status memory error, the rule of the engines now. The one run with that rule (seed 2 with `+upset_kinds=doubles`) drew engine 0, half 1, bank 0, which no decode wrote or read within 100,000 cycles, so the rule is not judged yet |
| Double-bit errors in the descriptor prefetch RAM | seed 1 of `make test-upset` with `+upset_kinds=doubles`: partitions 0 and 1 entered their error state and each dropped one descriptor, but `PART_STATUS` read 0x9 (enabled, error) right after `PART_CONTROL` was written with 0x5 (enable, clear error), and neither partition completed another descriptor (125 of 160 in all). A second run that polls 100 times for the error to clear saw the same |
| Sector written beside a memory error record | seed 1 of `make test-upset` with `+upset_kinds=doubles`: after double-bit errors in the edge queue of engine 3 (counted at about cycle 77,800), record 7 of partition 6 (tag 0x6007) has status memory error, but the first line of its sector had been written. The specification writes no sector for a memory error |
| Double-bit errors in the completion slot RAM written at admission | seed 2 of `make test-upset` with `+upset_kinds=doubles`: after errors in bits 0 and 1 of every word of `u_cpl.u_open_ram`, record 17 of partition 7 (tag 0x7011) has status memory error but destination 0x0108F003 instead of 0x0108F000, and its sector was written. The specification drops the sector |
| Completion slot RAMs in `pgh_cpl` | not scrubbed, because the unit has no scrub step input yet, so these two long-lived RAMs rely on the write-back of corrected functional reads |
| Scrub playback | the patrol of the damaged die in partition 7 finishes 6 of its 8 codewords in the run, so it checks one refresh request. The testbench counts patrol cycles from the engines' usage reports, whose patrol flag comes from the context number, so a wrong flag would also mislead that check |
| Timing at 64 MHz outside the engines | missed after two rounds of fixes. `make synth` gives -9.127 ns and 21,757 failing endpoints with `pgh_scrub` and `pgh_safe` in the top (the first run, without them, gave -8.015 ns). `pgh_regs` (+2.1 ns) and `pgh_llr` (+1.9 ns) meet timing since the ladder's stranded-context search and each admission were registered, the apply check's reserve total was registered and the release and booking sums were built as trees. The worst path is the patrol booking loop from a patrol context through the `pgh_scrub` grant and the ladder's event stage back into the `pgh_scrub` patrol state. The ladder's event stage still reaches its context entries (-2.4 ns) and the channel port control (-1.0 ns), and `pgh_match` (-0.17 ns) and one BCH decoder (-0.02 ns) miss narrowly. The figure was taken before the balanced booking sum in `pgh_match` was in the build |
| RAM shapes | the APP banks (74 x 1296), check summaries (18 x 2448) and message queues (32 x 2349) of the engines fill a small part of each two-port macro and take 63.4 of the 96.7 mm2 of macros. They are not reshaped |
| Two-port macros | the macros have no collision handling, so each two-port array holds its writes for one cycle, which costs two words of flip-flops per array (about 15,000 flip-flops per engine) |
| Unit tests on the macro models | `make test-ldpc` with `PGH_SRAM_MACROS` and the models passes phases 1 and 2 (304.00 cycles per iteration, bit-exact) and fails 4 checks of phase 3, because the testbench flips stored bits through `u_array.words_q`, which the macro build does not use |
| Invariants of the corner tests at the ports | `mix1` to `mix3` count the reads open at the channel ports against each partition's quota, which is a lower bound on the buffers it holds. Engine masks are not visible at the ports, so masked pairs rest on `test-match` and `make match-top`. The port rule for reset and the resume after quiesce are proposed rules in the interface specification |
| TMR copies through a flat front end | each copy is a kept `pgh_tmr_copy` module, and `opt_dff -sat` and `abc -dff` leave the copies apart only when synthesis reads the design with its hierarchy kept (`read_slang --keep-hierarchy`). A flat read leaves only the `keep` attributes, which those two passes ignore |
| Matching figure at the top level | `make match-top` judges only a few hundred slots, nearly all with one possible pair, because the engines are busy most of the time. The 98% figure over 100,000 matrices rests on `make test-match` |
| `make formal`, set `reserve-apply` | fails with a counterexample: after one partition holds a buffer above its reserve, an apply can raise the other reserves to 16 in total, and a partition below its reserve is then refused until that buffer is released. `make formal` is not part of CI |
| `make formal`, set `reserve-quiescent` | undecided, the induction times out at 300 seconds, which counts as a failure |
| Formal sizes | the buffer proofs run at 16 buffers and 8 partitions, because `pgh_llr` takes those counts from the package, and the proofs merge the TMR copies, so upsets are outside them |
| Debt floor | the deficit rules never reach the floor, so no slot run shows it, and the assertion `FloorNeverReached` checks that instead |
| Coverage and layout | not run yet |
| Two waived mutants | both are provably equivalent (listed with reasons in `dv/mutants/waivers.tsv`) |
