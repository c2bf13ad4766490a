# Novara-SPS

Novara-SPS is a real-time single-pulse search block for a radio telescope's beamformer back end. It
takes beamformed filterbank packets on a 256-bit AXI4-Stream port, cleans them, dedisperses them
with a fast dispersion-measure transform at three time resolutions, searches every dispersion row
with a nine-width boxcar bank, groups hits into events and writes one candidate per event to a ring
in host memory through a 512-bit AXI4 master. A trigger record leaves on its own port when an event
first crosses the trigger threshold. Registers are on APB4. The design is SystemVerilog for one
600 MHz clock in ASAP7.

```
 AXI4-Stream  +--------+  +-----+  +--------+  +-----------+  +----------+  +-------+  +--------+  +---------+  +------+  trigger
 ------------>| ingest |->| rfi |->| ladder |->| fdmt_near |->| fdmt_far |->| items |->| boxcar |->| cluster |->| cand |-------->
              +--------+  +-----+  | grain  |  +-----------+  +----------+  +-------+  +--------+  +---------+  +------+
                                   | buffer |                       |                        |                      |
                                   +--------+                 +----------------------------------------------------------+  AXI4
                                                              |                          nsp_mem                         |<------>
                                                              +----------------------------------------------------------+
 APB  +---------------------------------------------------------------------------------------------------------------------+
 ---->| nsp_ctrl: registers, epochs, plan banks, host mask, beam states, error log, interrupts, scrub, init                  |--> irq_o
      +---------------------------------------------------------------------------------------------------------------------+
```

The ladder's grain buffer holds one packet span of every beam, so the front end takes a span at
its own rate whatever the engines' pace. The item buffer between the far engine and the boxcar
holds one item of final rows a half, so each of the two runs at its own pace.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`). `doc/interface.rst`
gives every port and register, and `doc/design_review.rst` the review of the plan.

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL by unit, with `.f` file lists. `rtl/nsp.f` is the full build and `rtl/nsp_reduced.f` the reduced layout build. `rtl/common_sim.f` lists the behavioral models of the ASAP7 memory macros. |
| `dv/model/` | Transaction-level Python reference model (`nspmodel`) and its self-checks |
| `dv/tb/` | cocotb environment for `nsp_top` (`nsptb`) |
| `dv/tests/` | Unit tests (`unit/`) and top-level tests (`top/`) |
| `dv/mutants/` | Mutant table, runner and the script that limits a draw to some lines. The mutants are deliberate test bugs, each applied to a copy of the tree. |
| `dv/coverage/` | Coverage report of `make coverage`, its exclusions with their reasons, and the list of named cover points |
| `dv/formal/` | Checker modules bound into the units, and the SymbiYosys runner of `make formal` |
| `dv/gate/` | Gate-level checks of a synthesized netlist in Icarus (`make pnr-check`) |
| `syn/` | Lint waivers, the Yosys elaboration checks, the synthesis and timing scripts of `make synth`, and the port budgets that `make synth` and `make pnr` share |
| `syn/pnr/` | OpenROAD flow configuration, constraints and report script of `make pnr` |
| `sw/nsp_regs.h` | C register header |

## Build and test

CI runs `bash .ci/run`, which installs the missing system packages (among them ccache and GNU
time), checks the tools and calls the test command:

```
make lint elab test coverage formal mutants
```

Make runs independent targets in parallel, one job per core, and starts the coverage report and
the mutants once the tests have passed. When the run ends, `.ci/run` prints the wall and CPU time of every target. Set
`JOBS` to run with fewer jobs than cores.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra` on the full and the reduced build, waivers in `syn/lint_waivers.vlt` and the Makefile with their reasons |
| `elab` | Yosys with `read_slang` on both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `test` | The model's self-checks, every unit test and the top-level tests, on the reduced build from random initial state with assertions on |
| `coverage` | Line and branch coverage of the shipped RTL from the models that `test` ran, merged over every unit and top-level case, per unit and in total, failing below 90% or when a named cover point was never hit |
| `formal` | SymbiYosys proofs of the FIFOs, the skid buffer, nsp_mem's tag pool and read reorder, the candidate ring and the beam states, each also run as concurrent SVA in the unit tests |
| `mutants` | The committed one-line RTL faults, each against its unit test, and an equivalence proof for every row that the table marks as proved |
| `budget` | Outside CI. The memory, cycle, latency and SRAM estimate of all three modes, which prints the tables of the Budgets section |
| `perf` | Outside CI. Rate cases at 64 beams of 128 channels, at two beams of 1,024 channels and at the top size, a hit storm and latency cases of the full build, sent by the worst case of the input schedule, memory at 300-cycle latency and a 50% throttle, with the working, starved and blocked cycles of every handshake and the beats by client per beam and grain period |
| `synth` | Outside CI. Yosys synthesis to ASAP7 cells and OpenSTA timing at 600 MHz at the slow corner, whole or one unit with `SYNTH_TOP` (see the Implementation section) |
| `pnr` | Outside CI. Layout of every unit of `nsp_top` alone at the reduced build, one after another on all cores, in the OpenROAD flow on ASAP7 from one configuration and one SDC, with the report of `syn/pnr/report.py`, which fails when any unit has no finished layout or misses a check. The whole block has about 1.8 million cells, so it is laid out unit by unit. The top level's own logic is not laid out |
| `pnr-check` | Outside CI. The unit tests of nsp_cand on its synthesized netlist in Icarus with the platform's cell models, and a reset from unknown values that must leave every control output known |

The structural checks of `elab` run on the flattened netlist as `read_slang` gives it, unused
logic included. Yosys's `check` pass takes time in the square of a cell's width, and the array
writes of the near and far engines give cells of up to 16,384 bits. So `elab` first cuts every
bitwise cell wider than 64 bits into slices with the map in `syn/elab_slices.v`, which keeps
every bit connection as it was. Each step prints its time.

Each Verilator model is built once per configuration and shared by every test that uses it. A
model's folder in `build/sim` is named by a digest of its top level, parameters, defines and
source files, and a file lock keeps parallel pytest workers from building the same model twice.
The C++ is compiled at `-O1`, and the one-time set-up code at `-O0`, through ccache with its cache
in `build/ccache`.

The benches of `nsp_top` reach its signals through the Verilator control file
`dv/nsp_top_public.vlt`. Every port and register and the row stream between the far engine and the
boxcar can be read, but only the top-level inputs and the RAM arrays in which the fault benches
plant bit errors can be written. Verilator evaluates the logic that reads a writable signal again on
every call into the model, and with every signal writable that evaluation was the largest cost of a
top-level case. The file names signals by their suffix, because a pattern that matches every name
also makes genvars visible, and cocotb then no longer indexes the blocks of a generate loop. A bench
that reads or writes a further signal needs it added to the control file. Verilator's expansion of
wide expressions is turned off for this model, because it runs out of memory once most signals are
no longer writable. The benches of `nsp_mem` reach only its ports, which `dv/nsp_mem_public.vlt`
makes visible. The other unit models keep every signal readable and writable.

The clock of the shared bench components in `dv/tb/nsptb` toggles inside cocotb's simulator
interface, the cycle count follows from the simulation time, and the watchdog sleeps until the first
cycle at which one of its limits can be reached. The memory model writes an input only when its
value changes and reads a channel's payload only while the channel's valid is high or a transfer
waits on it.

A test run records the outcome and duration of every case in `build/test/results.json`, together
with a digest of the files that the tests read (`rtl/`, `dv/`, `doc/`, `sw/` and `pytest.ini`).
Workers take one case at a time. The first case of every test file starts ahead of the rest, so
that the models build side by side, and the other cases follow longest first by the durations of
the last run, or top-level tests first when there is none.

The mutant runner applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs the
row's test on it with pytest's `-x`, one row per core at a time. A mutant counts as killed only
where a test case fails on the mutant and passed on the unmutated tree. The passes come from the
recorded results when their digest matches the tree. Where no result exists for the tree, or a
mutant fails only cases that the results lack, the row's test first runs to the end on an
unmutated copy. A build error or a wall-clock time-out is never a kill. A copy reads the models
that the tests built, so a mutant recompiles only the C++ that its fault changes. A row whose
`proof` column names `sby` must also be proved equal to the product. SymbiYosys then checks a
miter of the mutated module against the product's on the full and the reduced build, from every
pair of equal register states, and the row fails if the proof does not close. A line
that has moved is followed within its file and then within the other files of its unit.

Every test model is built with Verilator's line and user coverage, and each simulation writes its
counts to `build/coverage`, which `make test` empties first. `make coverage` merges them with
`verilator_coverage` and counts the lines and branches of the files in `rtl/nsp.f`, less the
constant functions listed in `dv/coverage/exclusions.tsv`. The named cover points in
`dv/coverage/cover_points.tsv` are `NSP_COVER` properties in the RTL. The unit test models also
carry the checkers of `dv/formal`, so the proof properties run there as concurrent assertions.

The tools are those of the machine (Verilator 5.052, slang 11, Yosys 0.69, SymbiYosys, Icarus
Verilog 13). Python
packages are pinned in the Makefile and installed into `build/venv`.

## Status

The table below says what each unit does today. A unit counts as tested when its own unit test
compares it with the reference model or an independent Python model written from the
specification.

| Unit | What it does today | Unit test |
|---|---|---|
| nsp_ingest | CRC-32 and header checks, the 16-slot reorder window with gaps, duplicates, late packets, sequence jumps that leave only after the spans they release, a jump record that expires once the head has moved 2J places, the global order and frame phase across the sequence wrap, the flush timer, tiles in global order, one issue pulse per work item, per-beam counters | 26 cases against a Python model of the window |
| nsp_rfi | Running mean and deviation per channel with a ramped settle span after a prime start, normalization, excision, host and automatic masks, zero-DM, counters, two grains in flight in its collection, patrol scrub of the channel state and both span buffers with a registered answer | Bit-exact against the reference model, and its intake cycle for cycle against the intake model of the ingest bench |
| nsp_ladder | A SECDED grain buffer of one packet span for every beam, levels 1 and 2 as exact sums, items of 8, 4 and 2 samples in work order | Against a Python model, with the grain buffer full, empty, spans back to back, poisoned words and scrub finds |
| nsp_fdmt_near | Stages 1 to 6 at every level on 16 adder lanes, two rows a cycle, SECDED history in eight banks sized per level, prime start and poisoned words, the larger count of the two items a window reads | Bit-exact against the reference model with random stalls, below its rate target |
| nsp_fdmt_far | Far stages on the reworked history beats, items streamed back to back with two in flight, level-2 beats of two items written once from a SECDED pair buffer, the next item's history reads and merges during the current item's final stage, the barrier per beam and level, a drain of the old layout before the first item of a commit that moves the memory layout, stale and poisoned reads, the larger count of the two items a window reads, stage-buffer and pair-buffer word errors logged over every grain that their rows can change, an item-deep double buffer of final rows in front of the boxcar | Bit-exact against the reference model at 300-cycle latency and a 50% throttle, with its rate measured over items back to back. The item buffer against a Python model of its own |
| nsp_mem | AXI4 master with 64 reads outstanding, read reorder, inline SECDED, region checks, error reports, a fixed share of one beat every 256 cycles of the port for the candidate ring | Against a Python AXI4 slave model, with a candidate burst against the ring's share |
| nsp_boxcar | Nine widths, S/N on four shared reciprocal-square-root units, noise estimate updated from the item beyond the widest window with a settle span after a PRIME, eligibility, lost-prefix restart, state records in an on-chip SECDED SRAM with the previous item at every level, lost records logged over every grain they can change, tail and prefix-ring reads only at the lags the widths reach | Against the reference model at 300-cycle latency, with beats per item equal to the estimator's and the settle spans after a PRIME and a REJOIN |
| nsp_cluster | Friends-of-friends grouping at one hit a cycle, peaks, forced and flushed closes, triggers, a progress event ahead of every item's triggers, level progress restarted at a flush item | Against the reference model on random hit streams with merges, forced closes, flushes and epoch switches |
| nsp_cand | Descriptor ring with retries and fault, overflow accounting, trigger port with a hold-off that holds across the wrap of the sample time and stops counting once the search has passed its end, a walk that drops passed ends, a count of the error events that its queues drop | Against a Python model of the ring |
| nsp_ctrl | Registers, shadow copies and epochs, plan banks with the final-entry and extent checks at a commit, host mask, initialization, beam states with stall, error-limit and write-error reactions, a prime at a confirmed jump after its released spans and at a commit that moves the memory areas, prime starts that follow a beam searching longer than 2^30 grains, coalescing error log that takes one event a cycle, with one open entry for every key in a SECDED SRAM, entries that coalesce however far ahead of the retired grain a jump opens them, entries dropped and counted while the log queue is full once the retired grain has passed them by more than 2^30 grains, error-limit counts kept to their frame by a per-beam flag, a closing scan of its own copy that reads a key every cycle and writes a closed entry within a stated bound, copy word errors logged, far-history errors logged over every grain they can change, an exact retired grain, the LOG_CLOSE command that waits for room in the log queue, interrupts, patrol scrub of every unit's RAM group with full word addresses | Against an independent register table and models of the beam states, log and scrub written from the specification |

Every unit is instantiated in `nsp_top`, and the main path works end to end. The top-level
datapath tests compare every row grain on the far-to-boxcar stream with the integer model on two
beams at 64 channels and at 256 channels (D = 128), and the pulse case at 64 channels also
compares every host-ring descriptor and trigger record with the model. Every unit reports its
errors with their beam and grain span, walks its SECDED RAMs for the patrol scrub, and the
grain of the items leaving nsp_cluster, or ingest's grain while no
item is in flight, closes the log entries. Further top-level tests cover register access,
initialization, commits under traffic, input faults, trigger back-pressure, the ring filling,
memory at half bandwidth, resets, the trigger latency, quarantine and rejoin by stall, error
limit, write error and region violation, the patrol scrub, the interrupts, log overflow, the
busy plan bank, ring write retries, a poisoned payload word, a lost grain and a lost packet on
the deepest ladder track with both run invariants, the log store's copy words, the closing bound,
LOG_CLOSE with a full log queue, scrub finds by word address, the far engine against late write
responses, a stalling port and a full tag pool, the order of the far engine's and the boxcar's
accesses across a commit that doubles or halves D, the ring's share in a candidate burst, every hit
across a quarantine and after a reset in mid-item, a size that overfills the near history and is refused at commit, the front-end intake of a span at port peak, the ingest counters across the bring-up, the far engine's pace behind the item buffer, a double-bit error in the item buffer, the candidate ring filling during an RFI burst, and sequence jumps, the sequence wrap and trigger hold-offs and clusters across the wrap of the sample time. Their failures are known
issues. Cases marked
`long` in `dv/tests` run outside CI (`pytest -m long dv/tests`).

## Measured results

Figures come from the logs of the named target on the reduced build, except those of `budget`,
which are estimates for the full-size modes, and those of `perf`, which runs the full build.
Synthesis figures per unit are in the *Implementation* section of the specification.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Row stream, descriptors and triggers against the model | Every row grain bit-exact at 64 and at 256 channels, descriptors and triggers equal at 64 channels with pulses | Bit-exact | `test` |
| Cleaned samples against the model | 1,800 channel grains and four spans of 64 to 1,024 channels bit-exact | Bit-exact | `test` |
| Ladder output at full rate, through the grain buffer | 1,353 beats in 1,374 cycles | One beat a cycle | `test` |
| Front-end intake, one span of 8 samples of four beams of 1,024 channels sent at port peak | 0.533 beats a cycle, 0.254 before nsp_rfi overlapped two grains | 0.322, 1.3 times the input schedule | `test` |
| Front-end intake, one span of 32 samples of two beams of 1,024 channels sent at port peak | 0.631 beats a cycle | 0.295, 1.3 times the input schedule | `test` |
| Front-end intake, four spans of 8 samples of four beams of 256 channels sent at port peak | 0.488 beats a cycle | 0.322, 1.3 times the input schedule | `test` |
| Input held after a confirmed sequence jump, four beams of 1,024 channels, a full window and the released slots behind it leaving at nsp_rfi's pace, a commit's prime-start walk over the full build's 256 beams | 1,411 cycles with spans of 8 samples, 2,542 with 16 and 4,799 with 32, from the confirming packet's last beat until `s_axis_tready_o` rises again | Within the bound that *Packet input* derives for the top size at each span | `test` (`test_ingest[jump_flow_control_8]`, `[jump_flow_control_16]`, `[jump_flow_control_32]`) |
| Near engine, 1,024 channels, D = 1,024 | 4,284 cycles per level-0 item (13.3 row-samples a cycle), 2,805 at levels 1 and 2 | 16 row-samples a cycle | `test` |
| Far engine rows a cycle over items back to back, 1,024 channels, D = 1,024 | 0.920 with memory always ready, 0.908 at 300-cycle latency and a 50% throttle | 0.9 | `test` |
| Far engine cycles per beam and grain period, top size, from the measured rate and the estimator's rows | 28,837 with level 0, 41,446 with levels 0 and 1, 54,223 with all three | 56,250 | `test`, `budget` |
| Far engine held up by a sink at the boxcar's pace, 1,024 channels, scaled to the top size's balance | 9.2% of its cycles with the item buffer, every one with a level-2 item waiting while the sink reads a level-0 item, 24.3% without | Under 10% | `test` |
| Boxcar on four root units at 300-cycle latency and a 50% throttle, four beams in work order | 1.006 cycles per row-sample at level 0, 4.031 and 3.875 cycles per row at levels 1 and 2 | 1.02 and 4.1 | `test` |
| Boxcar and far beats per item against the estimator | Equal at every level, per pair of items at level 2 | Equal | `test` |
| Cluster hits per cycle | 1.000 without merges, 0.992 with merges and forced closes | 1 | `test` |
| Memory master at a 50% throttle | 0.500 beats a cycle, 64 reads outstanding reached | 64 outstanding | `test` |
| Trigger latency on the input schedule with every packet at the end of its slot, two beams of 64 channels, levels 0, 1 and 2 | 14.96, 15.22 and 13.33 input intervals | 16 | `test` |
| Trigger latency on the worst case of the input schedule, two beams of 256 channels, levels 0, 1 and 2 | 11.08, 10.40 and 8.57 input intervals, with a window of one interval, on the plans before their ratios were fitted. With the fitted plans the case is a strict expected failure, because its pulses no longer reach every position of a grain at level 0 | 16 | `pytest -m long` (`test_top_latency_short_window`) |
| Memory beats per beam and grain period, top size (estimate) | 34,042 for the search clients, 34,335 with the candidate ring at its share of one beat every 256 cycles (91.6% of the allowance) | 34,100, and 92% of 37,500 | `budget` |
| Every mode (estimate) | Every unit under 75% of its cycles and the port under 92% of its allowance in the 64 x 4,096, 256 x 1,024 and 16 x 16,384 modes | 75% and 92% | `budget` |
| Trigger latency, levels 0, 1 and 2 (estimate) | 15.76, 14.79 and 12.81 input intervals at the top size with the ring at its share and 5% of the port's time for bubbles. Level 0 of the other modes 14.13 and 10.45 | 16 | `budget` |
| On-chip SRAM of the full build (estimate) | 836.7 Mbit over all units with the grain, pair and item buffers and the noise update's lagged prefix, of which the near history takes 519.4 Mbit with each level sized for the largest need of the three modes | 905 | `budget` |
| Scaled rate case, two beams of 1,024 channels, D = 1,024, ten spans sent by the worst case of the input schedule, reduced build | Passes on the RTL of this tree. Every packet is taken within its slot plus the reorder window (worst 1,158 of 1,164 cycles), at most 6,805 of 9,375 beats per beam in a grain period, requests end within two grain periods of the last grain | No packet past its slot plus the window, 9,375 beats per beam | `pytest -m long` (`test_top_perf_scaled`) |
| Many-beams case, 64 beams of 128 channels, D = 128, two spans to fill and eight measured, sent by the worst case of the input schedule, full build | Passes on the RTL of this tree. No packet is taken past its slot plus the reorder window (worst 1,158 of 1,164 cycles), at most 507 of 1,172 beats per beam in a grain period, every ingest counter as expected, the last memory request 0.69 grain periods after the last grain's period began | No packet past its slot plus the window, 1,172 beats per beam | `perf` (`NSP_PERF_CASES=many_beams`) |
| Rate case at the top size, two beams of 4,096 channels, D = 4,096, two grains to fill and eight measured, sent by the worst case of the input schedule, full build | Fails on the RTL of this tree, on one of its four checks. No packet is taken past its slot plus the reorder window (worst 1,158 of 1,164 cycles) and no beam passes 34,762 of 37,500 beats in a grain period, but the two beams move 55,032 to 57,264 beats a grain period against about 68,000 that the input brings, so memory requests still run two grain periods after the last grain. The far engine is held up 5.3% to 10.5% of each measured period, the boxcar takes rows in 8.0% to 10.5%. About 970 cycles a second, 36 minutes for the case | No packet past its slot plus the window, 37,500 beats per beam, requests end within two grain periods of the last grain, far engine held up under 10% | `perf` (`NSP_PERF_CASES=rate`) |
| Hit-storm case at the top size, sixteen grains, on the RTL of this tree | Fails on two of its ten checks. No packet late, 7,513 candidates lost and counted in `CountCandOverflow` and in 57 overflow descriptors, 859 written, ring writes never closer than 256 cycles, at most 34,797 of 37,500 beats per beam, but the candidate queue is not full through a whole grain period, and memory requests still run two grain periods after the last grain | Queue full through two grain periods, every candidate written or counted, requests end within two grain periods of the last grain | `perf` (`NSP_PERF_CASES=hit_storm`) |
| Latency case at the top size, two beams of 4,096 channels, nine level-0 pulses over 22 grains, on the RTL of this tree | Fails. The latency grows with every trigger, from 11.41 input intervals at the first to 35.82 at the eighth, which fits the block falling behind the top-size rate (known issue 3). The ninth trigger of the model had not come out when the case ended, so the port gave 8 records against 9. 61 minutes at about 940 cycles a second | 16 input intervals | `perf` (`NSP_PERF_CASES=latency_top`) |
| Trigger latency of the full build, two beams of 128 channels, D = 128, levels 0, 1 and 2, sent by the worst case of the input schedule | 15.06, 15.94 and 14.28 input intervals over 17 triggers at every grain position, with a reorder window of two intervals at this size | 16 | `perf` (`NSP_PERF_CASES=latency_levels`) |
| Spans of derived errors, one double-bit error planted in a far stage buffer, the pair buffer, the item buffer, a boxcar state record, a tail beat and a prefix ring beat, against an error-free run of the same input | On the tree before the timing fixes merged, six of seven pass, every differing item of beam 1 inside the one logged entry and beam 0 unchanged. The tail beat changed no output, so that case checks only beam and unit. The item buffer case fails (strict expected failure), its hits differing three to nine grains past the span | Every differing grain inside the logged span | `pytest -m long` (`test_top_derived_spans.py`) |
| Memory layout change under traffic, two beams of 256 channels, D doubled and halved, one client's write responses 8,000 cycles late | Both pass. Every request of either client under the new layout leaves after the response to the other client's last write under the old layout, the closest 23 cycles after it, and no beat written under the new layout takes the other client's data. Before the barrier both failed, the doubling case on a far write 1,321 cycles early and the halving case on far history rows that held boxcar data | No request before the old layout's last write response | `pytest -m long` (`test_delay_doubling_barrier`, `test_delay_halving_barrier`) |
| Reported S/N against the floating-point value, 40 pulses at S/N 10 to 50, widths 1 to 256, every level, sample-aligned and at fractional times, plan ratios fitted to the ideal sweeps | 15 of the 29 pulses that reach reference S/N 10 miss, from -33.5% at width 1 to -8.7% at width 16, and one pulse of width 64 has no candidate because its cluster is still open when the record ends. With the tracks made ideal the worst error is -2.2%, and every other source stays inside its share of the budget. The tracks alone cost up to 24.2% at widths 1 to 4 and 4.5% at widths 8 and 16 | 5% | `test` |
| Residual gain error at the end of the settle spans | nsp_rfi's gain +0.07% over 32 grains, the boxcar's variance -4.6% over 1,024 items | Inside the S/N budget | `test` (`test_settle.py`) |
| Line and branch coverage of the shipped RTL | 99.0% of lines and 99.2% of branches, at least 97.2% of lines in every unit, no named cover point left unhit of the 115 instrumented | 90% | `coverage` |
| Line and branch coverage per unit (% of lines, % of branches) | boxcar 97.2 and 99.4, cand 99.7 and 99.1, cluster 100.0 and 100.0, common 100.0 and 100.0, ctrl 99.2 and 98.6, far 99.3 and 99.6, ingest 98.3 and 98.9, ladder 100.0 and 99.8, mem 100.0 and 100.0, near 98.5 and 99.1, rfi 99.5 and 98.9, top 100.0 and 100.0 | 90% | `coverage` |
| Formal proofs | Unbounded and closed: `fifo_depth2`, `fifo_depth5`, `skid_buffer`, `ctrl_beam`, `cand_ring`, `mem_tag_pool` (44 s in CI), `ingest_counts`, `ram_1r1w`, `secded_codec` (abc pdr) and `log_store` (k-induction at 12 cycles). Bounded at 16 cycles: `ingest_window`. Bounded at 13 cycles with a pool of four tags, which it fills and reuses: `mem_reorder` (399 s in CI, with the new check that each read valid follows its buffer) | Every proof closed | `formal` |
| Mutants | 72 rows: 51 killed, 4 proved equal from every pair of equal register states (10, 12, 13, 51), 3 waived (6, 60 and 72) and 14 retired because their lines are gone, in 8.5 minutes of the CI run below | Every survivor killed or proved, at most two waived | `mutants` |
| Synthesis of nsp_top at 600 MHz, slow corner, reduced build, units linked and timed together | 1,128,715 um2, no failing endpoint, worst setup slack 59.6 ps, on the RTL before the third rounds of far, ctrl and rfi and before the grain buffer, item buffer, four root units, pair buffer and noise update | 100 ps | `synth` |
| Synthesis alone of every unit, reduced build, with every unit output that feeds another unit leaving a register | On the RTL of this tree, worst internal slack and worst output slack: nsp_fdmt_far_items 232.9 and 354.2 ps, nsp_ladder 147.3 and 355.6, nsp_fdmt_far 77.1 and 370.9, nsp_cand 164.3 (internal), nsp_cluster 23.3 and 357.9, nsp_ctrl 147.0 and 148.1 (its plan and mask read data), nsp_ingest 187.6 and 372.4, nsp_mem 232.5 and 377.5, nsp_rfi 40.7 and 367.7. nsp_fdmt_near 15.4 and 372.2, on the path from the row plan's time step to its product, which the output change did not touch and which had 129.9 ps in the run just before it, and nsp_boxcar 0.7 and 356.2, from the core's row result to the write unit's ring beat count, the path that had 18.7 ps before the outputs changed. No failing endpoint | 100 ps | `synth` with `SYNTH_TOP` |
| Synthesis alone, full build | On the RTL of this tree nsp_fdmt_far_items 293.9, nsp_mem 194.5, nsp_ladder 73.0 with the grain buffer (worst output 39.4), nsp_cand 114.0 at the ring's sequence number increment and nsp_rfi 21.6 ps. On earlier RTL nsp_cluster 203.9, nsp_ingest 144.1, nsp_fdmt_far 124.4 and nsp_ctrl 66.5 ps. No failing endpoint. nsp_fdmt_near fails by 47.9 ps at 3 endpoints of its plan read index on the RTL before its fix. Each on the RTL that the Implementation section names. nsp_boxcar not run | 100 ps | `synth` with `SYNTH_BUILD=full` |
| Layout of every unit, reduced build, under the port budgets that synthesis uses and with the reset release timed | Fails. nsp_cand routes and meets every check (row below). nsp_cluster fails at its outputs by 67.4 ps after clock tree synthesis and did not finish detailed routing, nsp_fdmt_far_items, nsp_ingest and nsp_ctrl fail at their outputs after clock tree synthesis by 407.8 to 685.5 ps at the slow corner, nsp_ladder did not finish macro placement, nsp_mem failed in clock tree synthesis at hold repair, and nsp_fdmt_far, nsp_fdmt_near, nsp_rfi and nsp_boxcar were synthesized but not laid out (known issue 11) | Every unit routed, no violation, no negative slack | The flow and configuration of `pnr`, run one unit at a time up to the step that *Implementation* names |
| Layout of nsp_cand, reduced build, on the RTL of this tree, under the port budgets that synthesis uses and with the reset release timed | Routed in 89 minutes at a peak of 16.4 GB, 58,838 cells, 0 DRC violations, 0 unrouted nets. Setup slack 27.0 ps at the slow corner, at `mem_write_valid_o`, and 238.4 ps at the fast corner. Hold 46.2 and 19.9 ps, recovery 772.8 and 1,005.4 ps, removal 255.6 and 114.6 ps | Routed, no violation, no negative slack | `pnr` (`PNR_UNITS=nsp_cand:reduced PNR_CORES=3`) |
| Gate-level checks of the synthesized and the routed nsp_cand netlist, on the RTL of this tree, without delays | 22 of 22 unit cases pass on each, every control output known in the 32 cycles after a reset from unknown values | Pass | `pnr-check`, and `pnr-check` with `PNR_CHECK_NETLIST` naming `6_final.v` |
| CI on a fresh clone with an empty HOME, on the RTL and tests of this tree, 8 cores | Passes in 31.9 minutes, 188 CPU minutes, beside a layout whose detailed route was held for the run and a clock tree synthesis at low priority: `lint`, `elab`, `test` 551 passed and 12 strict expected failures in 23.2 minutes, `coverage`, `formal` 12 proofs closed, `mutant-proofs` 4 closed, `mutants` 58 passed and 14 retired | About 30 minutes on 8 cores | `.ci/run` |
| CI on two cores, `taskset -c 0,1`, on the tree before the derived-error spans, layout drain, fitted plans and mutant rows 65 to 72 | Passes in 124.7 minutes: `test` 77.2 with `formal` and `mutant-proofs` beside it, `mutants` 42.8 after it | Under 100 minutes | `.ci/run` |

## Known issues

Each line is a missed target, a failing or missing check, or a feature not yet built. The strict
expected failures named here stay in the suite and fail if they start to pass.

1. nsp_fdmt_near reaches 13.3 row-samples a cycle at level 0 against 16, because two rows share a cycle only within one high-half row's run, and levels 1 and 2 use 8 and 4 of the 16 lanes. Its `full_rate` unit test is a strict expected failure. Filling the lanes at levels 1 and 2 needs tokens that span two or four high-half row visits, with more pointer, tail and stage-buffer banks.
2. The far engine reaches 0.920 and 0.908 rows a cycle at 1,024 channels but 0.875 and 0.870 at 512 channels, because a level-0 item's input is twice the rows of the level-2 final stage that it overlaps. The 512-channel figure was measured once, before the pair buffer, on a copy of the unit test and is not a case of the suite.
3. The block does not sustain the top-size rate. In the top-size rate case of `make perf` (two beams of 4,096 channels, D = 4,096, full build, on the RTL of this tree) the intake keeps the input schedule, because the grain buffer holds the waiting samples, but the two beams move 55,032 to 57,264 memory beats a grain period against about 68,000 that the input brings, so memory requests still run two grain periods after the last grain, and the far engine is held up in up to 10.5% of a grain period against 10%. Which engine holds the rate was not found. The near engine's 13.3 row-samples a cycle against 16 (issue 1) is the nearest figure. The hit storm fails because its candidate queue overflows in bursts and is never full through a whole grain period, and because memory requests run two grain periods late as in the rate case. The top-size latency case misses its target, most likely for the same reason: each trigger comes later than the one before, up to 35.82 input intervals against 16, and the last of the model's nine triggers had not come out when the case ended. The item buffer holds one item a half, so the level-2 item can find both halves full behind a level-0 item that the boxcar is still reading. At the top size's balance in the far unit test every cycle that holds up the far engine is of this kind, and their share stays under the target of 10% (`test_far_pace_buffered`, `test`).
4. The level-2 pair beats hold 4 rows where single-item beats held 8, so reads take 54% of the tag pool at the top size against the plan's half (`test_top_size_estimate_within_allowance`, a strict expected failure, and `budget`). The far engine reads each group of stored rows on its own, and even one request per group would take 52%. Level-0 far history whose rings of two groups alternate slot by slot would read the same beats and bring the reads to 40% of the pool by the estimate, but it changes the far engine's history writes, segments, load buffers and fetch and was not built (see *Budgets*). No commit check keeps a beam's stored level-2 rows within its share of the pair buffer, and the patrol scrub does not walk it, because every word in use is written again every second grain period. The full build's pair buffer takes 512 macros of 2,048 x 39.
5. The model's S/N misses the 5% target on narrow pulses (`test_snr_sweep_model`, eight strict expected failures in ten sets). The quantized tracks of the transform cost up to 24.2% at widths 1 to 4 against a share of 1.0% in the error budget, because a track deviates from the rounded ideal sweep by 0.4 to 0.6 level samples rms about its mean at every level, and at levels 1 and 2 a pulse narrower than a level sample falls in one level sample or the next. The plan's ratios are fitted to the ideal sweeps, which brought the worst loss at widths 1 to 4 down from 27.4% and at width 8 from 7.0%. A split per row by least squares and a time reference at each subband's middle were measured in `test_snr_sources` and give larger worst losses, and the first would need a split table that the engines do not read. With the fit, `test_model_snr_within_five_percent[100-16-15.0]` misses by 7.3% and is a strict expected failure, while `[52-4-12.0]` now passes. In set 3 of the sweep a width-64 pulse's cluster is still open when the record ends, so its beam has no candidate. The fit needs more near history pointer words, so the full build's level-0 pointer rows grow from 215 to 227 and those of levels 1 and 2 from 142 to 145, while its level-0 tail rows shrink from 106 to 102. `test_snr_sweep_block` could not run on the reduced build while the sets held eight beams, because a commit for more beams than the build's four is refused. With sets of four beams it was started on the tree before the derived-error spans, the layout drain and the timing fixes merged. Sets 1 and 3 pass, so the block's S/N equals the model's on their eight beams, after about 77 minutes each on a shared machine. The other eight sets were not run to the end. The row stream of `test_lost_grain_counts` and `test_deep_track_loss` equals the model with the fitted plans, and no count falls below the samples that its window reads. nsp_rfi's channel state is cleared at a REJOIN and ramps again there, but the search does not wait for it.
6. The commit check that refuses more boxcar state records than the record SRAM holds cannot be reached in the reduced build, so only `test_plan_check_full_build` on nsp_ctrl alone covers it, and no top-level case. The near history check trusts the plan's extent entry, so a plan that understates its tails still meets the region errors of the near engine. The full build's near history is sized for the largest need of the three modes on the band of the Budgets section, 99% to 100% used, so a plan that needs more is refused at commit.
7. nsp_ctrl widens a far-history read error by the history lags alone (D x 2^L / 8 grains), while the far engine's own word errors also cover the later stages' count rounding and the boxcar's widest window. A region violation cannot be put on one beam alone, because every beam has the same layout. An uncorrectable item buffer word is logged over the boxcar window of its row (grains 12 to 43 in `test_far_item_buffer_word`), but the zeroed row skips its noise update and changes hits later (grains 46 to 52), so that long case is a strict expected failure.
8. Synthesis misses the 100 ps margin. Alone, on the RTL of this tree, nsp_boxcar has 0.7 ps, from the core's row result to the write unit's ring beat count (18.7 ps in the run before its outputs left registers, on an unchanged path), nsp_fdmt_near 15.4 ps from the row plan's time step to its product (129.9 ps in the run before), nsp_cluster 23.3 ps from the window compare through two chained lowest-bit picks into the match stage, nsp_rfi 40.7 ps in a lane multiplier and nsp_fdmt_far 77.1 ps inside the merge unit (195.6 ps on the same path in the run before). None of these paths changed with the output registers, and ABC maps them differently from run to run. nsp_ctrl's plan and mask read data leave through the bank select behind the RAM wrappers' output registers with 148.1 ps, where a register straight at a port gives about 386 ps, because their documented read latency of three cycles leaves no cycle for another register. On the full build, on earlier RTL, nsp_fdmt_far_items has 293.9 ps, nsp_mem 194.5 ps, nsp_ladder 73.0 ps and nsp_rfi 21.6 ps, nsp_fdmt_near failed by 47.9 ps at its plan read index before a fix that was not synthesized on the full build again, nsp_ctrl has 66.5 ps, and nsp_boxcar and the whole full block were not run. The reduced block was last linked and timed as a whole at 59.6 ps on RTL before the rate work, and not since the outputs changed. Paths move by up to about 200 ps between runs of nearly the same RTL.
9. The reorder proof of `make formal` is bounded at 13 cycles with the tag pool shrunk to four tags by a define of the shared package that only the proof sets, because unbounded it stays undecided. The bound fills the pool and hands a released tag out again, but reaches no read of 16 beats from a full pool, and the proof took 399 seconds in the CI run. The log store proof runs at 6 keys instead of 130, assumes a log queue with room and leaves out store word errors. The FIFO proofs cover only the flop variant. The tag pool proof took from 74 s alone to more than its former limit of 1,011 s beside a full test run on eight cores, where it failed a CI rehearsal, so its limit is now 1,800 s.
10. Three mutant rows are waived on written arguments, 6, 60 and 72, against the requirements' limit of two, and so is row 24, which has since retired. Row 72 cuts the boxcar core's elapsed count to 31 bits. Since nsp_boxcar gives an item before its prime start an elapsed count of 0 and nsp_ctrl keeps every searching beam's prime start within 2^30 grains of its items, the count never reaches 2^31, so the cut changes no value. The equivalence flow proves a mutated module alone, and nsp_boxcar_core alone takes any count at its input, so the row cannot be proved there. Row 60's equivalence proof found a counterexample from registers that the miter could not pair, which was not explained. Rows 57 to 64 were drawn by a limited draw whose script was not kept. `dv/mutants/draw_lines.py` draws rows 57 to 63 again from the tree before them, but row 64's line came fourth in its shuffled order, and why the three lines ahead of it were passed over is not recorded. Retired rows, whose lines are gone from the RTL, stay in the table and are reported as retired.
11. `make pnr` fails. It lays out every unit of `nsp_top` alone at the reduced build, and only nsp_cand is routed and meets setup, hold, recovery and removal at both corners, with 27.0 ps of setup slack at `mem_write_valid_o` at the slow corner. nsp_cluster, on a denser floorplan with its clock pin at the middle of an edge, misses 13 output bits by up to 67.4 ps after clock tree synthesis at the slow corner, because its registers see the clock 380.4 ps after the edge, while every path into a register or macro passes. Its detailed route did not finish: the first of the router's iterations took 54 minutes and left 43,492 violations at a peak of 21.3 GB, so the denser floorplan that shortens its clock tree is also harder to route. The other units that reached clock tree synthesis fail there at their outputs by far more, on the RTL before their outputs left registers. An output must settle within 500 ps of the ideal clock edge, and their macros spread the clock tree so far that it arrives at the slow corner after 597.5 ps at the worst output register of nsp_fdmt_far_items (worst output -407.8 ps), after 562.0 to 1,248.9 ps in nsp_ingest (-554.2 ps) and after 511.1 to 842.0 ps in nsp_ctrl (-685.5 ps at `plan_data_o`). nsp_ingest and nsp_ctrl also miss hold by up to 549.4 and 551.1 ps, because their trees are skewed by 331 to 687 ps. nsp_mem failed in clock tree synthesis, where hold repair inserted 24,396 buffers for 13,315 failing endpoints without repairing them all, and detailed placement then found no site for 7 of them. The hierarchical macro placer did not finish nsp_ladder's 252 macros in 1 hour 52 minutes. nsp_fdmt_far, nsp_fdmt_near, nsp_rfi and nsp_boxcar, with 224,000 to 332,000 cells and 75 to 291 macros, were synthesized in the flow but not laid out. A detailed route of nsp_cand's 52,000 cells peaked at 16.4 GB, a second run that shared the machine was ended by the kernel at 13.3 GB when memory ran out, and nsp_cluster's 71,000 cells took 21.3 GB, so the larger units may not route in the machine's 24 GB at all. The top level's own logic is not laid out. Which steps each unit reached, and on which RTL, is in the *Implementation* section. The unit budgets do not credit the receiving unit's own clock insertion delay, and they are kept as they are. The flow times both corners against the fast corner's insertion delay, which over-repairs hold at the slow corner. `make pnr-check` simulates the routed netlist of nsp_cand without delays, so no gate-level simulation checks timing, and the whole block was not synthesized with the shared port rules.
12. The full build's open-entry log store takes about 195 register-file macros and a second copy of every entry, whose placement has not been checked.
13. CI on two cores misses its target of 100 minutes. `.ci/run` on the tree before the derived-error spans, the layout drain, the fitted plans and mutant rows 65 to 72, restricted to two cores with `taskset` beside other jobs on the other six, passed in 124.7 minutes (`test` 77.2, the mutants 42.8 after it, `formal` and `mutant-proofs` beside the tests). Mutant benches now stop at their first failing case and nsp_mem's models show only their ports, which the measurements on the affected tests put at about 10 minutes saved, while the cases added since then lengthen the run. Three surviving rows that run their whole test folders (6, 51 and 60) take about 30 minutes of worker time.
14. The front-end intake was measured on the reduced build only, which takes at most four beams, with 1,024 and 256 channels a beam. A point of 16 beams of 256 channels needs the full build and was not run. After the overlapped collection nsp_rfi's lane feed, one channel a cycle, holds the intake, and ingest holds `s_axis_tready_o` low in a burst at port peak while its window waits for nsp_rfi.
15. A grain buffer header word keeps four copies of its fields. If all four are uncorrectable the item's length is lost, and the beam's items read after it are not reliable until a reset. nsp_ladder gives its level buffers' error events priority over the grain buffer's.
16. At two beams of 64 channels the ring's share of one beat every 256 cycles writes about one descriptor per input sample of both beams, so a census of every hit at S/N 3 drops candidates in the bursts around a pulse. The census cases `test_hits_across_quarantine_and_rejoin` and `test_hits_after_reset_mid_item` therefore send at the input rate with `CAND_THRESHOLD` at S/N 4, and check fewer hits than they did at S/N 3.
17. `test_top_latency` offers every packet at the end of its schedule slot rather than at its deadline. At two beams of 64 channels the reorder window lasts four input intervals against 0.002 in the three modes, and a sender that uses all of it delays the triggers by up to that time, past the target of 16. *Packet input* states that the target holds in the modes. The long case at 256 channels offers every packet at its deadline, but with the fitted plans its pulses no longer give level-0 triggers at every position of a grain, so it stops at that check (a strict expected failure) and gives no latency on them.
18. A lost boxcar record and a boxcar read error of nsp_mem carry the largest span, 65,535 grains, because the noise estimate keeps a reseed or a skipped update in every later item. Their log entries therefore close at once, so a burst of poisoned boxcar beats takes one entry per beat and can fill the log queue. Tail entries and ring entries below the widest lag reach only their own item, but nsp_mem's event does not say which lag a beat held. Uncorrectable item buffer words and input faults also feed the noise estimate, but their spans end earlier.
19. nsp_ctrl moves a searching beam's prime start forward at a lookup 2^30 or more grains after it, taking the write port after the rejoin stamp and the prime walk. If a lookup's write were skipped at every lookup for 2^30 grains the prime start could still age past 2^31. Ingest's spacing of lookups makes this impossible in the cases run, but no proof covers it.
20. The reference model counts grains on past 2^32 instead of wrapping them, and its beam-state and boxcar ages are not taken modulo 2^32. The benches compare grains and prime starts modulo 2^32, which is exact for a span of 8 samples, while with spans of 16 or 32 samples the model's grains differ from the block's beyond 2^31 sequence numbers. No case runs there.
21. The search's progress that ends a trigger hold-off is a 35-bit sample time, so it sees a move only modulo 2^35. A forward jump with a packet span of 16 or 32 that moves the sample time by within 2^18 samples of a whole number of wraps, or a time without any item that is that close to a whole number of wraps, looks like a small move, and an end can then hold a beam's triggers off for up to 2^17 samples more. When the progress moves back over an end within 17 cycles per beam of passing it, by a backward jump or by forward jumps that add up to nearly a whole wrap, whether the end still counts depends on whether the drop walk had reached it. The nsp_cand cases leave the walk that time around every progress jump, and depend on it.
22. The error log sees the retired grain modulo 2^32. With a packet span of 16 or 32, one forward jump of more than 2^31 grains reads as a backward move, so the entries it passes stay open and can take events of the new head. The same happens to an entry that the retired grain has passed but the scan has not yet pushed, for example while the log queue is full, when one forward move takes the retired grain more than 2^31 grains past it. A new head's entry 2^31 grains or more ahead of the retired grain reads as passed, so its events are logged one by one. That happens when the forward jumps whose items are still in flight add up to 2^31 grains, and `test_trigger_holdoff_lapse_after_wrap` fails this way at its second and third jumps of 2^30 sequences, where the retired grain still lies in the first segment. A backward jump of less than 2^30 grains also lets new-head events join old entries, and events of one key that arrive out of grain order, such as late packets, join an entry whose span does not cover them. The fault unit's per-beam flag cannot alias, but it is checked only by its assertions, because the old failure needs 2^32 frames.
23. The far engine keeps a 16-bit count of history writes per beam and level until that beam and level's next item. A beam that is quarantined while the others write 2^16 or more history beats can be held at its next item until the writes then outstanding are answered. This only delays the item. A simulation assertion in the far engine's port compares grains unsigned and checks nothing across the grain wrap. Both were found by reading the RTL.
24. Ingest's jump record expires once the head has moved 2J places. When the confirming packet lies more than J from the round the window restarts at, the reference model stores it by releasing slots, while ingest and its bench model record it as a new jump. *Packet input* does not say which is right, and no case reaches it. With two or more configured beams of which only one sends, no jump is ever confirmed.
25. *Clustering* does not decide the order of two level progresses exactly 2^31 grains apart. A flush item at every search start keeps the documented flows away from it, but items sent without a flush after such a pause would reach it.
26. The RAM wrappers do not give the next state of their initialization walks, so nsp_ladder's grain buffer and nsp_boxcar's record store each run a copy of their banks' walk, with the wrappers' tiling rule for its length, to register their done flags a cycle ahead. An assertion in each checks that the copy stays in step with the banks. Several units likewise keep their own port copy of the valid or ready of `nsp_fifo_sync` or `nsp_skid_buffer`, each with an assertion against the original, where a registered port in those shared modules would serve them all. The shared modules were left as they are because nsp_cand, the only unit that passes layout, uses them.

