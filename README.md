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
| Matcher: request-grant-accept with grant passing, weighted deficits credited on a round clock with a cap of six rounds, capped partitions left out of the round, free grants charged where another partition could use the engine, bookings kept apart, one long decode per partition and slot, held to credit unless no other backlogged partition may use the partition's engines | built, bit-exact with the model |
| Recovery ladder: 128 contexts, per-channel per-partition queues, retries, soft sense, raw step, erased pages, patrol steps parked until booked | built |
| Channel ports with the three-sense merge, 16 codeword buffers with quotas counted from the read issue, bound at the first beat of a read's data, and LUTs | built |
| Registers with shadowed settings and apply checks, descriptor prefetch, in-order completion with 0xFF fill | built |
| Patrol scrub (`pgh_scrub`): patrol reads under a per-partition engine budget, refresh queue with merging by block, SRAM scrub pacing and pass counts | built, checked against the model |
| Safety unit (`pgh_safe`): a saturating counter per TMR source and per RAM, first uncorrectable error, safety interrupts | built, checked against a counter model in its testbench |
| SECDED on every RAM with clearing sweep, paced scrubber and write-back of corrected reads, TMR control registers, FIFO pointers and wrapper state | built in the shared wrappers and used by every unit |
| Top level with every unit, end-to-end tests against the model, ladder and reset corner cases, mixed traffic with applies and quiesce, schedule, reserve, region and ring settings changed under traffic, with an apply pending across a disable and a quiesce (`make test-top-modes`), and cases at the limits of the BCH correction, the iteration limit, the ladder and the refresh queue (`make test-top-limits`), all also in `make test-top` | built |
| Top-level upset campaign: flips of every TMR register and errors in every RAM array under traffic, through VPI | built, the register flips, the single-bit errors of every array (103 of 103 counted in the last run of `make test-upset`) and the double-bit trials of every RAM kind in `make test` |
| Synthesis to SG13G2 cells and SRAM macros with slow-corner timing (`make synth`), the engines timed inside the top through a timing model of `pgh_ldpc`, failing on negative slack or an unconstrained endpoint | built, both netlists of the design as it lands meet 64 MHz before placement (engine alone with its port budgets 2.812 ns, the top with the engine models 1.914 ns) |
| Formal proofs of matching validity, the passing bound, quotas, buffer conservation and the admission ring's ownership and retirement order (`make formal`) | all eight property sets proven, in CI, and the ring properties also bound into `make test-ladder` |
| Line and branch coverage of the RTL over every simulation of `make test`, after the listed exclusions | at least 90% each | 98.9% of lines and 99.7% of branches, see the measured results | `make coverage-report` |
| Invariant checker bound into every top-level build: load commands on requested and masked pairs, quotas, each buffer released once, records in descriptor order | built, in every top-level run |
| Channel faults: tagged requests, a per-channel response timeout (`CHAN_TIMEOUT`), framing by the last flag or the beat count, `CHANNEL_FAULT` counters and `SAFE_IRQ` bit 3 | built, `chanfault` checks seven faulty channels beside a clean one, and `make test-top-channel` a disabled timeout, a timeout rewritten under a running count, reads that wait for a buffer past the timeout, the counter at its limit with `irq_o`, and a merge-plane error under a framing fault |
| Layout unit by unit with the OpenROAD flow on IHP SG13G2 (`make pnr`, four runs at a time on eight cores, every unit checked even when one fails), port budgets taken from the timing of the whole top with a wiring reserve at every unit boundary (`syn/pnr/budgets.tsv`), sign-off of a finished layout against the current budgets (`make pnr-signoff-<unit>`), and a count of the three copies of every protected bit in each netlist | built. The completion, scrub, buffer and matcher units are laid out whole at reduced sizes. Against the current budgets, 4 units of the current RTL pass sign-off and 2 miss it, and the others have no layout timed against them, see the known issues |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected user bits per cycle, eight partitions, all channels streaming (after start-up, judged; overall in parentheses) | at least 47 | 63.5 (58.4) | `make throughput` |
| The same, one partition | at least 47 | 63.7 (58.6) | `make throughput` |
| The same two runs in sector data from the first completion to the end of streaming, the rule of `make scrub-playback`, for comparison | none, not judged | 63.1 with eight partitions and 63.0 with one | `make throughput` |
| The same, partitions 0 to 6 streaming on every channel, patrol at 8,192 engine cycles per window in all eight partitions, SRAM scrubbing on, judged in sector data in every budget window from the first completion to the end of streaming on every channel (verification chapter, section Throughput judging; lowest judged window, then the records of each window from the first completion, and after start-up and overall, in parentheses) | at least 47 in every window | 59.7 in window 0 (cycles 8,082 to 64,929), and window 1 not judged because channel 3 took its last host read at cycle 64,929 (records 45.0 and 61.1, not judged; 50.0 and 47.0) | `make scrub-playback` |
| Patrol engine cycles of one partition in one 65,536-cycle budget window, budget 8,192, from the usage reports and from the table words of the patrol reads at the channel ports | at most two budgets plus one step | 9,573 engine cycles by the usage reports and 9,325 table words at the ports at most, both partition 7, from the last `.ci/run` | `make scrub-playback` |
| Refresh queue after partition 7's pass over its 24 codewords (damaged die, planted BCH errors, erased tails) | the model's queue | 3 of 3 entries in the model's order, with reasons 7, 2 and 3 merged from 2, 2 and 4 requests | `make scrub-playback` |
| Lowest weighted engine-cycle share of a backlogged partition per 100,000-cycle window, partition 0 in soft decode, weights 1, 2, 4, 8, 1, 2, 4 on partitions 1 to 7, quotas and reserves by the supply rule | at least 95% | 98.3% (partition 4, window 2), every other judged partition at 98.9% or more, 10 of 10 windows judged, 6,257 checks passed and 0 failed, 144 CPU-seconds. The figure is one sample of the traffic (known issues, One random stream for the sequencer models) | `make isolation` |
| The same over 40 judged windows on each of two vector seeds | at least 95% | missed: seed 1 90.6% (partition 4, window 22), seed 2 93.1% (partition 4, window 1), every other judged partition at 98.4% or more, 40 of 40 windows judged on each seed, every other check passed (13,505 and 13,463), 264 and 263 CPU-seconds | `make isolation-long` |
| The same in the system model of the scheduler, seeds 1 to 5 | at least 95% | 98.3% (partition 3, seed 4) with the rules built, and 97.4% or more in each of the five scenarios (equal weights 98.5%, engine mask 98.4%, idle and back 97.4%, weight change 98.6%). Driven from the vectors of the top-level runs instead (`make isolation-model`), it gives 97.9% (partition 4, window 7) against 98.3% for `isolation`, with single shares up to 8.3 points apart, and 71.7% (partition 5, window 26) against 58.4% for `isolation_weight`. It meets the one-point agreement of the lowest share on `isolation` alone and misses the two-point agreement of every share on both runs | `python3 model/simulate_isolation.py` |
| Maximum-size matchings, 100,000 random request matrices (p = 1/2) | at least 98% | 99.990% | `make test-match` |
| Decision slots at maximum size in the top-level runs `throughput8`, `random1`, `mix1` and `isolation_mask` (slots with a request) | at least 98% | 100% (1,310 of 1,310, of which 22 have two possible pairs and the rest one), and every one of the 54,509 slots accepts exactly the model's engines | `make match-top` |
| Random single iteration, N = 4 and N = 8 | 0.684 and 0.656 within 1% | 0.6831 and 0.6555 | `make model-test` |
| Line and branch coverage of the RTL over every simulation of `make test`, after the listed exclusions | at least 90% each | 98.9% of 1,673 lines and 99.7% of 1,076 branches, and every bin of the 15 test-plan cover points hit, from the last `.ci/run`, in which every top-level run passed. That run left 21 points unreached (`build/coverage/uncovered.txt`): the size and mask functions of the ladder package, the RAM arrays and the top level, which run only at elaboration, and the branch of the register unit's check that two enabled partitions share a context, which the apply and enable rules keep from happening. The matcher's rank for a partition credited at or above its cap is reached by the rules run of `make test-match` | `make coverage-report` |
| Formal property sets | every task proven | 8 of 8 sets proven (k-induction, depths in the formal chapter) | `make formal` |
| Top-level invariants inside the block | no violation | 0 violations in every top-level run of the last `.ci/run` (919 reservations, 919 loads and 881 records checked in `isolation` alone) | `make test` |
| Top-level limit cases: eight and nine BCH errors at the ends of the BCH word, decodes that end at iteration limits 1, 6 and 63 or in their extension, every ladder step to the raw step, the erased threshold, a sector across 4 KiB, twenty refresh requests for a queue of 16 | every record, sector, channel read, `ENGINE_CYCLES`, refresh entry, drop count and interrupt bit equal to the model | `bchlimit` 117, `ldpclimit` 135, `ladderlimit` 141 and `refreshfull` 228 checks passed, 0 failed, in a `make test-top` of 15,244 checks | `make test-top-limits` |
| Top-level channel limit cases: a disabled timeout, a timeout raised and lowered under a running count, reads that wait for a buffer more than three times as long as the timeout, `CHANNEL_FAULT` to its limit of 65,535 with `irq_o`, a timeout and a dropped beat in one cycle at the limit, a merge-plane error alone and under a framing fault | every record, sector and counter equal to the model or the interface specification's rule | `chanzero` 190, `chanrewrite` 119, `chanwait` 791, `chansaturate` 91 and `chanmemerr` 114 checks passed, 0 failed, 104 CPU-seconds in all, on a build with coverage | `make test-top-channel` |
| Register flips under traffic, own counter at exactly 1 and every other at 0 | every flip | 200 of 200, plus 2 in the first cycle after reset | `make test-upset` |
| Register flips that meet a transition of their register | at least 10% per run | 67% and 60% (seeds 1 and 2) over 643 triplicated registers, copies a, b and c flipped 34, 33 and 33 times in each | `make test-upset` |
| RAM arrays whose single-bit error is counted in their own source only, data unchanged | every array | 103 of 103 (seeds 1 and 2), 7,681 checks passed and 0 failed with no known issue listed, 54 and 65 CPU-seconds and 80 seconds of wall time. Every trial on a codeword buffer counted within its 100,000-cycle window, and each trial on a BCH sector buffer within 4,350 cycles | `make test-upset` |
| RAM kinds whose double-bit error is counted, raises `irq_o` and the first-error registers, and follows the rule of the RAM source table | every kind | 15 of 15 (7 and 8 over seeds 1 and 2), 2,416 checks passed and 0 failed, 79 and 120 CPU-seconds | `make test-upset-doubles` |
| The whole upset campaign, 250 register flips and every array and RAM kind on each of seeds 3 to 10, 512 descriptors | every flip and array | 82,872 checks passed and 0 failed, 2,273 CPU-seconds and 35 minutes of wall time with two seeds at a time on a loaded machine, each seed drawing its own trials. Every register flip was corrected and counted (50% to 61% in a transition), double errors counted in 15 of 15 kinds and single errors in 103 of 103 arrays on every seed. Every trial on a codeword buffer counted, one of them after its 100,000-cycle window while it waited for a soft load of its plane (122,001 cycles). The 16 trials on the BCH sector buffers, 13 of them in slot 1 (7 in decoder 1), were each met by a read and counted within 3,932 to 4,320 cycles | `make upset-full` |
| Double-bit trials alone, every RAM kind on each of seeds 3 to 6, 512 descriptors | every kind | 15 of 15 on every seed, 9,547 checks passed, 0 failed, 746 CPU-seconds and 7 minutes of wall time with two seeds at a time | `make upset-doubles-full` |
| Flip-flops per protected bit after `opt_dff -sat` and `abc -dff`, with every flop flipped in the gate netlist | 3 | 3 (75 of 75), upsets corrected and counted | `make test-tmr-netlist` |
| LDPC cycles per iteration | 304 plus stalls | 304.00 (0 stalls) | `make test-ldpc` |
| BCH cycles per sector, with and without errors | at most 697 | 541 and 261 | `make test-bch` |
| Worst setup slack at 64 MHz, slow corner, before placement, `pgh_ldpc` synthesized alone with the port budgets of its layout constraints (`syn/pnr/budgets.tsv`) | at least 0 ns | 2.812 ns, from the read data of a sign memory through its SECDED decoder to `ram_event_o`, no failing endpoint and no unconstrained endpoint, 5,220 of 5,220 TMR copy flops kept, 240,359 cells, on the design as it lands | `make synth` |
| The same, `pgh_top` with its four engines linked to the engine's timing model and a third of the period outside its own ports | at least 0 ns | 1.914 ns, from `apb_paddr_i` into the scrub unit's register target, no failing endpoint and no unconstrained endpoint, on the design as it lands. Paths into the engines keep 9.752 ns. By unit the worst endpoints keep 1.914 ns in the scrub unit, 3.172 ns in the ladder, 3.196 ns in the register file, 3.305 ns in the matcher, 4.912 ns in the completion unit, 5.160 ns in the BCH decoders, 5.409 ns in the channel ports, 5.426 ns in the safety unit and 5.822 ns in the buffer unit. 78,873 of 78,873 TMR copy flops kept, 689,483 cells, Yosys 15 CPU-minutes at 3.3 GB | `make synth` |
| The matcher alone, a third of the period at its ports, worst path between registers | at least 2 ns | measured before the unit runs took the port budgets of the layout constraints, and not run again since: 3.705 ns, from the start index in the slot control through the accept to the load command queue (`u_control`). The rank and estimate snapshots keep 4.120 ns and the booking sums 4.619 ns, where they kept 0.003 ns and 0.995 ns before the ranks were taken from every candidate deficit and the offers priced ahead of the accept. Paths from the input ports now meet with a third of the period taken outside the unit, the worst (0.099 ns) from `config_i` to a value register and 0.293 ns from `in_flight_i`, where they missed by 3.221 ns before. The unit grew from 83,785 to 99,585 cells | `make synth-pgh_match` |
| Cell and macro area of four engines and the rest of the top, before placement | none given | about 109 mm2 (engine 21.80 mm2 with 239,649 cells, rest of the top 21.56 mm2 with 681,085 cells and 102,566 flip-flops), of which 80.3 mm2 are SRAM macros | `make synth` |
| Layout at 64 MHz, slow and fast corners: every net routed, no router DRC violation, no negative slack, with the port budgets of the whole top | every unit | missed. No port bit of the top or the engine has negative slack in the budget run. Against the current port budgets `pgh_ldpc_update`, `pgh_match`, `pgh_bch_output` and `pgh_bch_solver` pass, `pgh_scrub` misses setup by 0.466 ns and `pgh_regs` by 0.693 ns with 0.337 ns of reset recovery, and the other 17 units have no layout timed against them, each listed in the known issues and the layout chapter, section Results | `make pnr-<unit>`, `make pnr-signoff-<unit>` |
| Channel bit error rate for a mean of 4 or fewer iterations | found by the model | 0.0025 (3.84 iterations) | `python3 model/find_operating_point.py` |
| `bash .ci/run` in a fresh clone with an empty HOME, 8 cores | at most 30 minutes | 993 s (16.6 minutes) on an idle machine: 105 passed, 0 failed, coverage 98.9% of lines and 99.7% of branches, 48 of 50 mutants killed and 2 waived | `bash .ci/run` |
| `bash .ci/run` under `taskset -c 0,1`, fresh clone, empty HOME | at most 100 minutes | 3,357 s (56.0 minutes), with simulation and synthesis runs on the six other cores: 105 passed, 0 failed, the same coverage and mutant figures | `bash .ci/run` |

The throughput runs use pages at the operating point's bit error rate, where the
model's mean iteration count is 3.78. They count 16,384 data bits per sector completed
as OK. The overall figure runs from the first doorbell to the last completion, and the
judged figure starts at the first completion. Every run uses a fixed seed and a random
initial state drawn from it, so each figure repeats exactly. The top-level
figures come from make's default testbench build, which carries the coverage
instrumentation, as CI runs it. A build with `COVERAGE=0` runs other traffic and gives
other figures (known issues, One random stream for the sequencer models).

## Using the repository

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | model tests (pytest), every unit testbench and the top-level tests below that say so |
| `make elab` | Yosys elaboration of every file list, and the TMR preservation check |
| `make mutants` | the committed mutant table against each unit's test |
| `make test-top` | the top-level scenarios, corner cases, mixed traffic and error cases (part of `make test`) |
| `make test-top-errors` | the failed record write, failed descriptor fetch and quiesce at a full ring alone (also part of `make test-top`) |
| `make test-top-limits` | eight and nine BCH errors at the ends of the BCH word, decodes that end at the iteration limit or in its extension, every ladder step up to the raw step, the erased threshold and a refresh queue that overflows, alone (also part of `make test-top`) |
| `make test-top-channel` | a disabled and a rewritten `CHAN_TIMEOUT`, reads that wait for a buffer past the timeout, `CHANNEL_FAULT` at its limit with `irq_o`, and a merge-plane error under a framing fault, alone (also part of `make test-top`) |
| `make throughput` | the throughput target (part of `make test`) |
| `make scrub-playback` | patrol at the largest budget beside full playback, with SRAM scrubbing on, which prints its throughput per budget window (part of `make test`) |
| `make scrub-playback-target` | the same run, failing while a budget window misses 47 bits per cycle (not part of `make test`) |
| `make isolation` | the isolation target run, which prints its figure (part of `make test`) |
| `make isolation-target` | the same run, failing while any partition misses 95% (not part of `make test`) |
| `make isolation-long` | the isolation target run over 40 judged windows on each of two vector seeds, failing while any partition misses 95% (not part of `make test`) |
| `make isolation-scenarios` | equal weights, engine mask, idle partition and weight change (not part of `make test`) |
| `make isolation-fixed` | the isolation run with every quota 4 and reserve 2, printed as a figure (not part of `make test`) |
| `make isolation-model` | the system model driven by the vectors of `isolation` and `isolation_weight`, compared with their breakdown tables when the top-level runs have written them (model only, not part of `make test`) |
| `make isolation-trace` | the `isolation` run and the system model with event traces, compared phase by phase and step by step from verdict to decode start for every partition, with the issue order of the channels, the retirement time, the engine loads and the credit at each slot (not part of `make test`) |
| `make test-upset` | the register flips and the single-bit errors of every RAM array, on two seeds (part of `make test`) |
| `make upset-full` | the whole upset campaign with the double-bit trials, on eight seeds (not part of `make test`) |
| `make soak` | `random4` to `random20` and the mixed seeds from 4 to 24 that the vector writer accepts, one run per goal, so run it with `-j2` (not part of `make test`) |
| `make test-upset-doubles`, `make upset-doubles-full` | the double-bit RAM trials alone, each RAM kind once over seeds 1 and 2 (part of `make test`), and every kind on each of seeds 3 to 6 with 512 descriptors (not part of `make test`) |
| `make test-tmr-netlist` | triplicated registers synthesized to gates, with every flop flipped (part of `make test`) |
| `make match-top` | the matching figure from top-level runs, judged with SciPy (not part of `make test`) |
| `make formal` | SymbiYosys proofs (part of CI, not of `make test`) |
| `make coverage` | the simulations of `make test`, then `make coverage-report` (not part of `make test`) |
| `make coverage-report` | merges the coverage files that the instrumented runs of `make test` left in `build/coverage/data` and fails below 90% of lines or branches, on a test-plan cover point never hit, on an exclusion without a reason, and on a missing or empty coverage file (part of CI) |
| `make test-macros` | the unit tests of `pgh_ldpc`, `pgh_bch`, `pgh_chan`, `pgh_cpl`, `pgh_llr` and `pgh_ladder` on the SRAM macro models (not part of `make test`) |
| `make synth` | Yosys synthesis to SG13G2 cells and SRAM macros, and slow-corner timing at 64 MHz with OpenROAD (not part of `make test`) |
| `make synth-cells` | cells of each unit two levels deep (not part of `make test`) |
| `make synth-pgh_match`, `make synth-pgh_ladder` | one unit alone with the constraints of its layout (not part of `make test`) |
| `make gate-reset-units`, `make gate-reset-top`, `make gate-top-<unit>`, `make gate-top-rest`, `make gate-flops` | gate-level checks on the netlists of `make synth`: control outputs known after reset from X in Icarus, the top-level `smoke` test with one unit netlist in place or with every unit of the top but the engines as netlists, and the flop models that it uses checked in Verilator (not part of `make test`) |
| `make pnr`, `make pnr-<unit>` | the OpenROAD flow on IHP SG13G2, unit by unit, and the check of each run's reports. `make pnr` runs one layout per two cores and per 4 GiB of memory (`PNR_JOBS`, `PNR_CORES`), goes on past a failed unit and fails if any unit misses (not part of `make test`) |
| `make budgets` | the port budgets of the layout units (`syn/pnr/budgets.tsv`) from the timed netlists of `make synth` (not part of `make test`) |
| `bash .ci/run` | lint, test, elab, formal, the coverage report and the mutants of every unit whose tests passed, as CI runs them |

You need Verilator 5.052 or newer, slang, Yosys with `read_slang`, Icarus Verilog, g++,
ccache and Python 3 with NumPy, SciPy, galois and pytest. `.ci/run` installs ccache,
g++ and make with apt-get and the newest Python packages with pip (galois 0.5.2 in the last run, whose BCH decoder takes `return_errors` where earlier releases took `errors`, and the model test takes either). The EDA tools must already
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
| Isolation target (95% of the weighted share per 100,000-cycle window) | missed after a second attempt. The buffer unit counts a read in its quota from its issue and binds its buffer at the first beat of its data (a soft read at its centre transfer), and the matcher charges free grants where another backlogged partition may use the engine, caps credit at six rounds, leaves capped partitions out of the round, adds 32 engine cycles to every partition's round credit, grants at most one long decode per partition and slot, and offers long decodes without credit to a partition that shares no engine with another backlogged partition. `make isolation` meets the target (98.3%, partition 4, window 2, with partition 4 starved for 10,422 cycles per window on average). `make isolation-long` misses it on both vector seeds (90.6% and 93.1%, partition 4), and of the other scenarios the idle and return run (76.8%, partition 4) and the weight change run (58.4%, partition 5) miss it. `make isolation-target` stays out of `make test`. The system model gives 97.4% or more in all five of its own scenarios. Driven from the vectors of the `isolation` run (`make isolation-model`), with the verdict, load command, first column, load length and decode start timed as the event traces of `make isolation-trace` show them, and with each slot sampling only the events of earlier cycles, it gives 97.9% (partition 4, window 7) against 98.3% (partition 4, window 2) at the top level. Single judged shares differ by up to 8.3 points (partition 5, window 1), so the model meets the one-point agreement of the lowest share but misses two points of every share. Partition 4 waits 407 cycles from the first slot with a free engine to its grant in the model, against 263 at the top level. On `isolation_weight` the model judges 11 windows where the top level judges 13, with a lowest share of 71.7% (partition 5, window 26) against 58.4% (partition 5, window 17), and in the ten windows that both judge its shares differ from those of the top level by 10.6 points on average. The model takes the retirement time as 593 cycles, while the top level spreads it over 550 to 806 cycles (10% to 90%, median 606). Over retirement times of 550 to 675 cycles the model's lowest share of `isolation` moves between 85.8% and 99.0% (engine scheduling chapter, section Top-level runs in the model). A model of the retirement from the BCH decode, the writes and the testbench's poll was not built. Rules tried earlier are listed in the engine scheduling chapter, and issue of reads by owed share on each channel, named by the review of the isolation rules, was not tried |
| Other isolation scenarios | `make isolation-scenarios`: with equal weights the lowest share is 99.5% (partition 7, window 2) and with partition 0 on engines 0 and 1 it is 98.5% (partition 4, window 8), so these two meet the target. While partition 4 drains, stays idle and returns, it gets 76.8% after its return (window 20), partition 1 87.2% and partition 5 89.9%, and the others 96.2% or more. After partitions 4 and 5 swap weights, partition 5 at weight 8 gets 58.4% (window 17), partition 1 68.8% and partition 3 82.7%, and the others 97.6% or more. Every run passed all its other checks (6,247, 6,348, 10,925 and 10,757), in 135 to 222 CPU-seconds |
| Fixed quotas run | `make isolation-fixed`, the isolation run with every quota 4 and every reserve 2, gives a lowest share of 51.8% (partition 4, window 0) but fails, because partitions 1 to 7 are judged in only 7 of its 10 windows, where the testbench requires all 10 (5,725 checks passed, 7 failed, 139 CPU-seconds). The run is outside `make test` and CI |
| Channel placement in the weight change vectors | `model/write_top_vectors.py` deals the descriptors of partitions 1 to 7 to the channels in turn across the partitions that still have some. With the swapped counts of `isolation_weight`, six, four or two partitions are left for long stretches, so each keeps to four or two channels, and the ladder issues the reads of a channel round-robin whatever the weight. In window 17 partition 5 (weight 8) had 59 of its 69 reads on channels 0, 2, 4 and 6, which had a request outstanding in 96.7% to 100% of the cycles against 67.5% to 76.5% for the odd channels, and it received 58.4% of its share. The scenario therefore measures this placement as much as the scheduler. The vectors were not changed (engine scheduling chapter, section Top-level breakdown) |
| One random stream for the sequencer models | every `pgh_nand_channel` and the AXI memory model seed `$urandom` with their own values, but Verilator keeps one random state per simulation, so the last seed wins and all of them draw their gaps and stalls from one stream in evaluation order. Any change of the testbench or the design that moves the order or number of draws changes the traffic, and a top-level isolation figure is one sample. A build without the coverage instrumentation (`COVERAGE=0`) runs other traffic and gives other figures: `make isolation` 96.7% (partition 4, window 0), `make isolation-long` 95.8% and 88.4% (partition 4 on both seeds), and of `make isolation-scenarios` 99.2% with equal weights, 95.2% with the engine mask, 89.2% (partition 4) in the idle and return run and 33.0% (partition 1) in the weight change run |
| Upset campaign | `make test-upset` and `make test-upset-doubles` run in `make test`. The upset traffic keeps each partition on one channel for four rounds, so that queue links are read, and after the first two rounds seven reads in eight come from a slow die whose pages fail the hard step and converge at the soft step, so reads wait for the engines with their buffers bound and the pool fills. The first two rounds read good dies only, so that their hard decodes reach both BCH decoders together and fill both slots of each sector buffer while the trials on the sector buffers wait for a read. `make upset-full` and `make upset-doubles-full` ran to the end on the design as it lands (2,273 and 746 CPU-seconds), and both passed |
| Code table reload after a table fault | `TABLE_DATA` and `TABLE_CONTROL.commit` now get `PSLVERR` while `STATUS.engines_idle` is clear (interface specification, section Code table reload), and an engine's table fault clears at the first table word of the reload. `test-regs` and the `tablereload` case of `make test-top` check the rule. The double-bit trial on the code table of engine 1 (`make test-upset-doubles`, seed 2) waited for `engines_idle`, reloaded the table without `PSLVERR`, and later codewords decoded normally. The fault clears at the first word, so a reload of part of the table also clears it, and words left faulty are found again only when read |
| Scrub playback length | `make scrub-playback` streams on every channel only in budget window 0, so the window that follows, with the carried patrol balance, is judged only in a longer run. In records, window 0 gave 45.0, because records leave in order within a partition and the last partition delivers its first record only after about 35,000 cycles, while the engines already decode at full load (verification chapter, section Throughput judging). Patrol took 6.5% of the window's engine cycles, where eight budgets allow 25%. With 64 reads per channel (`make scrub-playback SCRUB_PER_CHANNEL=64`, after removing `build/top/vectors/scrub.txt`) windows 0 to 2 give 59.9, 56.5 and 60.4 in sector data (45.9, 60.0 and 53.0 in records), patrol takes 10.7% of window 1, and every scrubbed RAM finishes its passes within 131,072 cycles (3,889 checks) |
| Scrub playback patrol count at the ports | each patrol read at a channel port is costed at the table words that the model's decode of that step reads, which is a lower bound of its engine cycles. The bound lies about 3% below the usage reports in this run, so an overrun of the budget smaller than that is seen only by the count from the usage reports. The window edges are taken from the scrub unit, checked against the 65,536-cycle spacing and the reset |
| RAM shapes | the APP banks (74 x 1152) and message queues (32 x 2317) of the engines fill a small part of each two-port macro and take 43.1 of the 80.3 mm2 of macros. Both are read and written at full width in every cycle. A one-port APP in two banks needs a code table that keeps the read and the write-back of a cycle in different banks, and no queue shape is much smaller, so they are only narrowed (the APP word without the channel sign, 36 columns instead of 41, and the queue with 72-bit SECDED segments, 73 columns instead of 74). The check summaries are stored in eight parts per layer (144 x 312, 10 macros instead of 77), which needs at least nine words in every layer of the code table |
| Two-port macros | the macros have no collision handling, so a two-port array holds its writes for one cycle, which costs two words of flip-flops per array. The engine's five two-port RAMs never read the word they write and set `SameWordRead` to 0, so they write their macros directly. The hold stays in the BCH sector buffers, the completion slot RAMs and the ladder descriptor RAM (about 900 flip-flops in all) |
| Unit tests on the macro models | `make test-macros` runs the unit tests of `pgh_ldpc`, `pgh_bch`, `pgh_chan`, `pgh_cpl`, `pgh_llr` and `pgh_ladder` on the SRAM macro models with their memory error cases flipping bits in the macro models, and every one passes. It takes 13.9 CPU-minutes from an empty build folder without the compiler cache (1.9 in the simulations), so it is not part of `make test`. `tb_pgh_ram` of `test-common` still flips stored bits through `u_array.words_q`, so it fails on the macros and is run only on the plain arrays |
| Plain control flops left | the partition settings (shadow and active, LUTs included), control FIFO entries, the load, sector and WLAST last flags (voted top bits of their FIFOs), input poison flags, scrub interrupt registers, the APB PREADY and PSLVERR flags, both stages of the reset synchronizer (TMR source 15), the even input beat of each BCH decoder and the matcher's usage cost and committed cost sums are triplicated and counted (`test-regs`, `test-common`, `test-scrub`, `test-bch`, `test-match`). Every register still held once is listed with its reason in the interface specification, section Safety, checked against a flop list of the elaborated top level. The reset synchronizer's flops are in the upset campaign's list, from which its runs draw at random, so a run may not flip them. Their flips are checked in `test-common` |
| Synthesis timing | Both netlists of the design as it lands meet 64 MHz. An earlier run of the rest of the top, before the matcher change below, kept only 0.078 ns on the matcher's path from a deficit copy to its rank snapshot, and an earlier matcher missed by 0.047 ns in the top while it met timing alone. The matcher now charges both usage sums in one step, takes the booking off every deficit the credit rule may pick before it picks one, and prices the buffer of every channel and engine before the accept. A Yosys equivalence proof of the old and new matcher at 2 and 3 channels with 2 engines found them equal, `make match-top` gives the same 54,509 slots as before, and `make synth-pgh_match` keeps 3.705 ns between registers. On the design as it lands, `make synth` keeps 1.914 ns in the top with the engine models and 2.812 ns in the engine alone with its port budgets. The safety and scrub units register the memory events at their inputs, so the events of every unit reach a flop right behind the unit boundary. The settings triplication keeps `pgh_regs` at about 121,700 cells, most of them in the eight partition register blocks, and whether their LUTs could be held in a SECDED RAM was not examined. Yosys took 15 CPU-minutes for the rest of the top at 3.3 GB (63 minutes of wall time on a loaded machine) |
| Gate-level checks | The reset check samples every output of each unit netlist except data outputs, each excluded by name with its reason in `syn/gate_reset.py`, and fails on an output that is in neither list or in both. On the netlists of the design as it lands, started from X in Icarus, all 13 unit netlists leave reset with their 131 sampled outputs (6,780 bits) known in all 100 cycles, 13,100 samples passed and 0 failed, with Icarus at 10.0 GB for 3.3 minutes (`make gate-reset-units`). The top with every engine output tied low passes 1,200 samples of 1,200, at 7.8 GB (`make gate-reset-top-tied`). Verilator 5.052 simulates the SG13G2 flop cells wrongly, so the Verilator runs use plain flop models, which pass 500 of 500 cycles (`make gate-flops`). No `gate-top` target was run on the netlists of the design as it lands, whose ladder, engine and four size parameters have changed since the netlists on which the top-level `smoke` test passed 63 checks of 63 with the netlist of each of these units in place of its RTL (`make gate-top-<unit>`, Verilator peak in parentheses): `pgh_cpl` (2.0 GB), `pgh_scrub` (1.7 GB), `pgh_rst_sync`, `pgh_apb_split`, `pgh_bch_arb` and `pgh_safe` (1.3 GB each), `pgh_bch` and `pgh_chan` (1.8 GB each), `pgh_match` (2.8 GB), `pgh_llr` (3.5 GB), `pgh_ladder` (3.5 GB) and `pgh_regs` (4.2 GB). Gate-level builds leave out the region tracker of the top-level testbench, which reads the ladder's internal admission handshake. `make gate-reset-top`, `make gate-top-pgh_ldpc` and `make gate-top-rest` were not run, because none fits in the memory of this machine beside other runs. An earlier run of the first, on earlier netlists, peaked at 16.4 GB in its Icarus compile, the second was stopped at 14.3 GB while still verilating, and the third at 7.5 GB |
| Ladder context counts | the iteration and corrected counts (21 of the 38 bits of each of the 128 triplicated context entries) stay in flip-flops. A SECDED RAM of 128 words would save about 0.2 mm2 before its read multiplexer, wrapper and sweep are added, so the move is not done |
| Invariant checker | a checker bound into every top-level build watches the buffer reservations, verdicts and releases, the load commands and the completion records, and fails a run on a load of an unrequested or masked pair, a quota exceeded, a buffer released twice or never, or a record out of descriptor order. `make test-invariant-checker` drives the checker alone with legal reads and one deliberate test fault per case, and every rule fires on its faults. It does not check that the engine's free input slot was still free at the grant, because the matcher samples it up to 12 cycles before the command. |
| TMR copies through a flat front end | each copy is a kept `pgh_tmr_copy` module, and `opt_dff -sat` and `abc -dff` leave the copies apart only when synthesis reads the design with its hierarchy kept (`read_slang --keep-hierarchy`). A flat read leaves only the `keep` attributes, which those two passes ignore |
| Matching figure at the top level | `make match-top` judges 1,295 slots with a request, and only 27 of them have more than one possible pair, because the engines are busy most of the time and two rarely free within one slot. The 98% figure over 100,000 matrices rests on `make test-match` |
| Formal sizes | the buffer proofs run at 16 buffers and 8 partitions, because `pgh_llr` takes those counts from the package, and the proofs merge the TMR copies, so upsets are outside them. The admission ring proof runs at 2 partitions and 7 contexts with the patrol requests tied off. `read_slang` defines `SYNTHESIS`, so the units' own `PGH_ASSERT` checks are in no proof |
| Debt floor | with capped partitions left out of the round, the deficits of the weighted scenario stay above 8.4 rounds of debt over 150 windows of the system model, but several heavy partitions in flight without ready buffers can still take a partition to the floor, so the floor is reachable. The assertion `FloorOnlyInDebt` checks that only a partition in debt reaches it, and no slot run reaches it |
| Coverage | a run that fails stops before Verilator writes a usable coverage file, so a failed check of any top-level run also fails the coverage report. The BCH solver result of degree above eight is reached by two model cases of `test-bch` (locator degrees 15 and 9). The saturation of a booking at `BookingMax` cannot be reached (at most three decodes of 20,544 cycles per engine, 246,528 in all, below 262,143) and is excluded with that reason. The excluded points rest on reading the RTL, each with its reason in `dv/coverage_exclusions.tsv`. A grant passed across the ring wrap over a channel that never requested is covered by `cp_match_pass_wrap_unrequested`, bound into the matching core in `test-match`. In this design such a chain passes over the silent channel rather than stopping there |
| CI time | `.ci/run` takes 16.6 minutes on eight idle cores and 56.0 minutes on two (measured results). The unit tests of the completion, buffer, scrub and matcher units also build and run a testbench at the reduced size, which each of their mutants builds too. The mutant stage deletes each mutant's build once it has its outcome, because the copies of all builds (about 13 GB) filled the disk of a CI machine. Every top-level test runs on one build, whose Verilator run peaks at 1.2 GB without coverage and at 1.4 GB with it (`make build-top`) |
| Layout | missed, with the best figure of each unit in the layout chapter, section Results. The RTL now breaks the eight path families that the budget run had shown with a register each: the buffer unit registers its claim limits and waiting raise and holds claims in the cycle after an apply check, the ladder registers its admission requests and admits one cycle later, the safety and scrub units register the memory events at their inputs and count each one cycle later, the APB split registers its window selects, the quiesce gate of the channel commands moved from `pgh_top` into the ladder, and the engine's control registers an uncorrectable read and its enable. The engine's input also registers its load data, the Q message queue's pop goes to a flop in the check block, and the completion unit's idle uses a registered term. With every boundary charged 2 x 1.0 ns, no port bit of the top or the engine has negative slack (worst 0.022 ns, from `can_bind_o` of the buffer unit to the channel ports' bind grants), and `make synth` keeps 1.914 ns in the top and 2.812 ns in the engine. `pgh_llr` now routes, with its macros placed as one block in the middle of the core (`syn/pnr/llr_macros.tcl`), where the macro placer had left them in columns at the edges and global routing stopped with 167 overflows behind them. Against the current budgets, `pgh_ldpc_update` (routed with them, 1.654 ns where its former layout missed by 0.195 ns on `flush_i`), `pgh_match`, `pgh_bch_output` and `pgh_bch_solver` pass. `pgh_scrub` at 2 partitions misses setup by 0.466 ns from `patrol_config_i` to `patrol_address_o` with no flop between the ports, which a registered patrol position would break. `pgh_regs` at 2 partitions, routed on the former table, misses setup by 0.693 ns from `apb_paddr_i` to `completion_resume_o` with no flop between the ports and reset recovery by 0.337 ns, where the reset passes about 40 buffers in series. Version 7 leaves 1.145 ns less outside `completion_resume_o` than the table it was routed with, and between two tables whose RTL differed only inside the safety unit the budgets of a port moved by up to 1.169 ns. The units of unchanged RTL below have rows up to 1.423 ns tighter than in their tables. `pgh_llr`'s layout of the RTL before the registered claim limit misses hold by 0.123 ns into its macros after a clock estimate 0.25 ns too late, and its repair now keeps 0.5 ns of hold margin, which has not been laid out. Not laid out on the current RTL and budgets: `pgh_llr`, `pgh_safe`, `pgh_cpl` and `pgh_ladder` (whose runs were stopped in detailed routing to free cores), `pgh_apb_split` and the engine's `pgh_ldpc_control`, `_queue`, `_input` and `_check`. The first run of `pgh_ldpc_input` on the current RTL stopped in global routing with 60 overflows at 40% utilization once it registered its load data, and its core is now sized for 30%, which has not been laid out to the end. Laid out on the current RTL but an earlier table, and not timed again: `pgh_rst_sync`, `pgh_bch_arb`, `pgh_ldpc_hard`, `pgh_bch_syndrome`, `pgh_chan_port`, `pgh_ldpc_issue`, `pgh_ldpc_app` and `pgh_bch_chien`. The logic of `pgh_chan`, `pgh_bch` and `pgh_ldpc` outside their blocks is in no run. KLayout DRC and LVS were not run |
| Admission time in the system model | the system model admits a descriptor 17 cycles after the testbench publishes it (`FETCH_CYCLES`), as traced on the design before the ladder took its admission requests from a register. The register adds a cycle, and the delay was not traced again, so `make isolation-model` rests on the former figure |
| Weight sets far from the isolation runs | the round bonus of 32 engine cycles per round owes a partition of weight 5 among seven of weight 1 only 94.6% of its weighted share, and the system model gives it 88.7% (`python3 model/simulate_isolation.py heavy --seeds 3`). A partition masked to one engine loses it to partition 0's soft decodes of 18,280 cycles and gets 71.0% (`narrow`). Both miss the target. Long decodes that avoid the engines of narrower masks gave 99% in the model but change how the matcher picks buffers, and no bonus value tried (0, 8, 16, 32) passes every scenario, so neither is fixed |
| Quiesce after a code table fault | with no engine load ending, every buffer stays held, issued reads wait at their first beat and `STATUS.idle` stays clear. The interface specification (section Buffer binding) tells you to reload the table before you wait for idle. Reads are not stopped while the table is unloaded. The `tablequiesce` case of `make test-top` faults the table under traffic, quiesces, reloads and then waits for idle. It passed with 591 checks, and 2 of the 9 reads that had ended at the fault were recorded with status memory error |
| Channel faults | a missing, early or extra last, a timeout, a wrong or stale tag and stray beats end only the reads outstanding or presented on their channel, and later reads on it complete (`chanfault`, seven faulty channels). The channel request rule of every top-level run follows tags and faults, and `erased`, whose short and long hard transfers are framing faults, expects every read ended by a fault to fail. Both passed on the design as it lands (518 and 226 checks). A sequencer that keeps sensing an accepted request after `STATUS.idle` and a reset is not covered by a test: its tag restarts at 0 and its stale data could match a new read, so the interface specification (section Reset and quiesce) requires you to reset the sequencer of a channel that has had a fault together with the block |
| Top-level error checks | `fetcherror` holds the AXI writes until the error state and requires the contexts admitted before the error to retire in it in order; it passed on the design as it lands (316 checks). `ENGINE_CYCLES` is compared exactly with the model's count of every decode (interface specification, section Engine shares). The committed table never stalls the read stream, so the stall part of that rule is checked only by the model tests on small tables. The refresh queue is compared with the model as a set, because its order depends on timing |
| Apply, enable and ring register rules with contexts in flight | the region check of an apply counts a disabled partition whose contexts are still in flight (`PART_STATUS[4]`), setting `enable` is refused while the partition's active region overlaps such a partition or an enabled one, and `RING_BASE`, `RING_SIZE`, `CPL_BASE` and `CPL_SIZE` hold their values until a disabled partition has drained. `test-regs` checks all three rules. At the top level `waitdisable` checks the apply and ring register rules on the partition it disables, with partition 7 as the applying one (known issue keys `apply_in_flight` and `ring_in_flight`, not listed). On the register unit before the change its three checks made with contexts in flight failed (apply accepted, both bases moved). `enableoverlap` of `make test-top` checks the enable rule at the top level. With partition 0 disabled and two of its contexts in flight, the enable of partition 7, whose region overlaps it, was ignored with `apply_refused` set and no `PSLVERR` (`PART_STATUS` 0x4), and the enable of partition 6, whose region overlaps none, was accepted, and the refused enable was accepted once partition 0 had drained (747 checks). The case first stopped on the completion unit's assertion `RetireFinished`, because a disabled partition whose region overlapped partition 0's retired partition 0's slots into its own ring. Each slot now keeps the partition that opened it, and a partition retires only its own slots (design review, section Findings of verification). The enable in the same cycle as another partition's apply check has no top-level case, because one APB master cannot place it there on purpose |
| Single-bit trials of the upset campaign | codeword buffer `b` is bound only while `b` others are held, and its plane 1 is written only by soft reads, so a trial on a buffer is held past its 100,000-cycle window until an engine load of its plane (a soft load for plane 1), commanded after the error was put in, has ended, or for at most 400,000 cycles (`UPSET_PLANE_WINDOW`). A BCH decoder takes slot 1 of its sector buffer only while slot 0 is busy, and the BCH arbiter gives decoder 1 a sector only while decoder 0 is busy or not ready, so a trial on a sector buffer is held in the same way until a read at the array's read port meets its error, or for at most 400,000 cycles (`UPSET_READ_WINDOW`). A trial that nothing reads in that time still fails. On the earlier upset traffic, slot 1 of decoder 1 was first read after 225,339 and 387,801 cycles on seeds 3 and 4 of `make upset-full`, so the traffic now starts with two rounds of good dies, and `make test-upset` and `make upset-full` pass every trial, each sector buffer trial within 4,350 cycles. What remains is that the sector buffer trials rest on that start. On other traffic, slot 1 of decoder 1 may go unread for the whole 400,000 cycles |
| Two waived mutants | both are provably equivalent (listed with reasons in `dv/mutants/waivers.tsv`) |
| Top-level checks of the remaining requirements | every row of the verification chapter's section Requirements and their tests now names a top-level test. The checks ride on existing runs: `random1` to `random3` (codeword index 8 to 15, step and refresh flag of a bus-error record, host refresh requests drained against the model, `SCRUB_IRQ_STATUS` at `irq_o`, the channel model's ready held high in `random1`, `enable` cleared under traffic in `random3`), `erased` (a failed centre and a failed low transfer of a soft sense), `fetcherror` (strict fetch error rule) and every run from one reset (channel request rule, `ENGINE_CYCLES` equal to the model's count). In an earlier `.ci/run`, `random1`, `random2`, `erased` and `fetcherror` passed (96, 90, 139 and 135 CPU-seconds), and `random3` passes since its clear of `enable` was moved (310 checks, 114 CPU-seconds). The AXI memory model now holds `random3`'s descriptor fetches of the disabled partition from before its doorbell until after the clear, so a published descriptor is unfetched at the clear for certain, and the case passes with 313 checks (`RING_CONSUMER` 4 of 6 published after the one waiting address went through) |
| Scrub pace at `SCRUB_PERIOD` 0 | a scrub read now starts in the result cycle of the one before it, so an idle RAM checks one word a cycle, and `auditscrub` of `make test-top-audit` counts 638 passes of the 32-word prefetch RAM in 20,412 cycles at period 0, where 637.9 are due (318 before the change). A correctable word whose result meets the pending write-back of the word before it is read again by a later step, so its error is counted twice (interface specification, section SRAM scrub schedule). `scrub_period_zero` is no longer listed in `TOP_KNOWN_ISSUES` |
| Disable hold of `random3` | the check that `RING_CONSUMER` keeps its value through the hold takes that value when the partition has settled, which can come before the data of the fetch that waited at the release. With the vectors of seed 5 under the `random3` test, the settle read came 16 cycles after the release, the data later, and the check failed. The CI vectors pass because their settle comes after the data. The design follows the interface specification, and the testbench still has to take its reference after that fetch (verification chapter, section Soak runs) |
| Set-up of `modemask`, `modepause` and `fetcherror` on other vectors | these cases assume that the partition still has contexts in flight when they apply, or has admitted a context when its fetch fails, which holds on the vectors of seed 1 only by timing. On `fullpool` vectors of seeds 2 and 3 `modemask` found partition 0 drained before the widening apply (on seed 2 also `modepause` before its second apply), and on the `random8` vectors under `fetcherror` the error came before partition 3 admitted either fetched descriptor. The block behaved as the interface specification says in each. The same drained start later failed `modemask` on the seed-1 vectors too, after other changes moved its timing, so `modemask` now posts the rest of partition 0's ring before it widens, and passes with 745 checks. The narrowing apply of `modemask`, the second apply of `modepause` and the fetch error of `fetcherror` still wait for their state rather than make it (verification chapter, section Soak runs) |
