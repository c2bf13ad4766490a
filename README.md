# Novara-SPS

Novara-SPS is a real-time single-pulse search block for a radio telescope's beamformer back end. It
takes beamformed filterbank packets on a 256-bit AXI4-Stream port, cleans them, dedisperses them
with a fast dispersion-measure transform at three time resolutions, searches every dispersion row
with a nine-width boxcar bank, groups hits into events and writes one candidate per event to a ring
in host memory through a 512-bit AXI4 master. A trigger record leaves on its own port when an event
first crosses the trigger threshold. Registers are on APB4. The design is SystemVerilog for one
600 MHz clock in ASAP7.

```
 AXI4-Stream  +--------+  +-----+  +--------+  +-----------+  +----------+  +--------+  +---------+  +------+  trigger
 ------------>| ingest |->| rfi |->| ladder |->| fdmt_near |->| fdmt_far |->| boxcar |->| cluster |->| cand |-------->
              +--------+  +-----+  +--------+  +-----------+  +----------+  +--------+  +---------+  +------+
                                                                    |            |                      |
                                                              +----------------------------------------------+  AXI4
                                                              |                   nsp_mem                    |<------>
                                                              +----------------------------------------------+
 APB  +-------------------------------------------------------------------------------------------------------+
 ---->| nsp_ctrl: registers, epochs, plan banks, host mask, beam states, error log, interrupts, scrub, init    |--> irq_o
      +-------------------------------------------------------------------------------------------------------+
```

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`). `doc/interface.rst`
gives every port and register, and `doc/design_review.rst` the review of the plan.

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL by unit, with `.f` file lists. `rtl/nsp.f` is the full build and `rtl/nsp_reduced.f` the reduced layout build. `rtl/common_sim.f` lists the behavioral models of the ASAP7 memory macros. |
| `dv/model/` | Transaction-level Python reference model (`nspmodel`) and its self-checks |
| `dv/tb/` | cocotb environment for `nsp_top` (`nsptb`) |
| `dv/tests/` | Unit tests (`unit/`) and top-level tests (`top/`) |
| `dv/mutants/` | Mutant table and runner. The mutants are deliberate test bugs, each applied to a copy of the tree. |
| `dv/coverage/` | Coverage report of `make coverage`, its exclusions with their reasons, and the list of named cover points |
| `dv/formal/` | Checker modules bound into the units, and the SymbiYosys runner of `make formal` |
| `dv/gate/` | Gate-level checks of a synthesized netlist in Icarus (`make pnr-check`) |
| `syn/` | Lint waivers, the Yosys elaboration checks, and the synthesis and timing scripts of `make synth` |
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
| `budget` | Outside CI. The memory, cycle and latency estimate of the top-size mode, which prints the tables of the Budgets section |
| `perf` | Outside CI. Rate, hit-storm and latency cases of the full build at the input rate, memory at 300-cycle latency and a 50% throttle, with the working, starved and blocked cycles of every handshake and the beats by client per beam and grain period |
| `synth` | Outside CI. Yosys synthesis to ASAP7 cells and OpenSTA timing at 600 MHz at the slow corner, whole or one unit with `SYNTH_TOP` (see the Implementation section) |
| `pnr` | Outside CI. Layout of units of the reduced build, one after another, in the OpenROAD flow on ASAP7 from one configuration and one SDC, with the report of `syn/pnr/report.py` |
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
no longer writable. The unit models keep every signal readable and writable.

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
| nsp_ingest | CRC-32 and header checks, the 16-slot reorder window with gaps, duplicates, late packets, sequence jumps and the flush timer, tiles in global order, one issue pulse per work item, per-beam counters | 16 cases against a Python model of the window |
| nsp_rfi | Running mean and deviation per channel with a ramped settle span after a prime start, normalization, excision, host and automatic masks, zero-DM, counters, patrol scrub of the channel state and both span buffers with a registered answer | Bit-exact against the reference model |
| nsp_ladder | Levels 1 and 2 as exact sums, items of 8, 4 and 2 samples in work order | Against a Python model |
| nsp_fdmt_near | Stages 1 to 6 at every level on 16 adder lanes, two rows a cycle, SECDED history in eight banks sized per level, prime start and poisoned words, the larger count of the two items a window reads | Bit-exact against the reference model with random stalls, below its rate target |
| nsp_fdmt_far | Far stages on the reworked history beats, items streamed back to back with two in flight, the next item's history reads and merges during the current item's final stage, the barrier per beam and level, stale and poisoned reads, the larger count of the two items a window reads | Bit-exact against the reference model at 300-cycle latency and a 50% throttle, with its rate measured over items back to back |
| nsp_mem | AXI4 master with 64 reads outstanding, read reorder, inline SECDED, region checks, error reports, a fixed share of the port for the candidate ring | Against a Python AXI4 slave model, with a candidate burst against the ring's share |
| nsp_boxcar | Nine widths, S/N on two shared reciprocal-square-root units, noise estimate updated from the item beyond the widest window with a settle span after a PRIME, eligibility, lost-prefix restart, state records in an on-chip SECDED SRAM with the previous item at every level, tail and prefix-ring reads only at the lags the widths reach | Against the reference model at 300-cycle latency, with beats per item equal to the estimator's |
| nsp_cluster | Friends-of-friends grouping at one hit a cycle, peaks, forced and flushed closes, triggers | Against the reference model on random hit streams with merges, forced closes, flushes and epoch switches |
| nsp_cand | Descriptor ring with retries and fault, overflow accounting, trigger port with hold-off | Against a Python model of the ring |
| nsp_ctrl | Registers, shadow copies and epochs, plan banks with the final-entry check at a commit, host mask, initialization, beam states with stall, error-limit and write-error reactions, coalescing error log that takes one event a cycle, with one open entry for every key in a SECDED SRAM, a closing scan of its own copy that reads a key every cycle and writes a closed entry within a stated bound, copy word errors logged, far-history errors logged over every grain they can change, an exact retired grain, the LOG_CLOSE command that waits for room in the log queue, interrupts, patrol scrub of every unit's RAM group with full word addresses | Against an independent register table and models of the beam states, log and scrub written from the specification |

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
responses, a stalling port and a full tag pool, the ring's share in a candidate burst, every hit
across a quarantine and after a reset in mid-item, and a size that overfills the near history. Their failures are known
issues. Cases marked
`long` in `dv/tests` run outside CI (`pytest -m long dv/tests`).

## Measured results

Figures come from the logs of the named target on the reduced build, except those of `budget`,
which are estimates for the top-size mode, and those of `perf`, which runs the full build.
Synthesis figures per unit are in the *Implementation* section of the specification.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Row stream, descriptors and triggers against the model | Every row grain bit-exact at 64 and at 256 channels, descriptors and triggers equal at 64 channels with pulses | Bit-exact | `test` |
| Cleaned samples against the model | 1,800 channel grains and four spans of 64 to 1,024 channels bit-exact | Bit-exact | `test` |
| Ladder output at full rate | 1,353 beats in 1,366 cycles | One beat a cycle | `test` |
| Near engine, 1,024 channels, D = 1,024 | 4,116 cycles per level-0 item (13.9 row-samples a cycle), 2,774 at levels 1 and 2 | 16 row-samples a cycle | `test` |
| Far engine rows a cycle over items back to back, 1,024 channels, D = 1,024 | 0.919 with memory always ready, 0.908 at 300-cycle latency and a 50% throttle | 0.9 | `test` |
| Far engine cycles per beam and grain period, top size, from the measured rate and the estimator's rows | 28,743 with level 0, 41,353 with levels 0 and 1, 54,239 with all three | 56,250 | `test`, `budget` |
| Boxcar cycles per row-sample at 300-cycle latency, level 0 | 1.002 | 1 | `test` |
| Boxcar and far beats per item against the estimator | Equal at every level | Equal | `test` |
| Cluster hits per cycle | 1.000 without merges, 0.992 with merges and forced closes | 1 | `test` |
| Memory master at a 50% throttle | 0.500 beats a cycle, 64 reads outstanding reached | 64 outstanding | `test` |
| Trigger latency, two beams of 64 channels, levels 0, 1 and 2 | 14.75, 15.24 and 13.95 input intervals | 16 | `test` |
| Memory beats per beam and grain period, top size (estimate) | 34,990 for the search clients, 37,334 with the candidate ring at its fixed share | 34,100 and 37,500 | `budget` |
| Trigger latency at the top size, levels 0, 1 and 2 (estimate) | 16.004, 15.0 and 13.1 input intervals with the ring at its share | 16 | `budget` |
| On-chip SRAM of the full build (estimate) | 772.8 Mbit over all units, of which the near history takes 639.4 Mbit with its banks sized per level | Less than 900.2 | `budget` |
| Rate case, two beams of 4,096 channels, D = 4,096, three levels, six grain periods | Fails. Beats per beam stay at or below 34,992 in every grain period, but the far-to-boxcar stream moves 10,875 to 12,214 of the 16,390 beats that two beams need per grain period, and the last grain's packets are taken about 215,000 cycles after their delivery interval | 37,500 beats, no packet later than the reorder window (9,309 cycles) | `perf` |
| Hit-storm case, same size, three grains of noise with a candidate threshold of S/N 1 and linking lengths of 0 | Fails on input lateness (grains taken 15,074 to 41,965 cycles late) and one received packet more than the bench expects. The candidate queue fills, 106 candidates are written and 67 counted lost, 173 in all as in the model, and no beam passes 34,992 beats in a grain period | As above | `perf` |
| Trigger latency of the full build, two beams of 128 channels, D = 128, levels 0, 1 and 2 | 13.34, 13.99 and 12.63 input intervals over 17 triggers at every grain position | 16 | `perf` |
| Reported S/N against the floating-point value, 40 pulses at S/N 10 to 50, widths 1 to 256, every level, sample-aligned and at fractional times | 17 of the 28 pulses that reach reference S/N 10 miss, from -33.1% at width 2 to +2.2% at width 128, all but one at widths 1 to 16. With the tracks made ideal the worst error is -2.2%, and every other source stays inside its share of the budget | 5% | `test` |
| Line and branch coverage of the shipped RTL | 98.9% of lines and 99.3% of branches, at least 96.9% of lines in every unit, every one of the 98 named cover points hit | 90% | `coverage` |
| Line and branch coverage per unit (% of lines, % of branches) | boxcar 96.9 and 99.6, cand 100.0 and 99.5, cluster 100.0 and 100.0, common 100.0 and 100.0, ctrl 99.1 and 98.4, far 99.8 and 99.6, ingest 98.2 and 98.8, ladder 100.0 and 99.6, mem 100.0 and 100.0, near 98.5 and 99.3, rfi 99.6 and 99.2, top 100.0 and 100.0 | 90% | `coverage` |
| Formal proofs | Unbounded and closed: `fifo_depth2`, `fifo_depth5`, `skid_buffer`, `ctrl_beam`, `cand_ring`, `mem_tag_pool`, `ingest_counts`, `ram_1r1w`, `secded_codec` (abc pdr) and `log_store` (k-induction at 12 cycles). Bounded at 16 cycles: `ingest_window`. Undecided: `mem_reorder` | Every proof closed | `formal` |
| Mutants | 55 rows: 36 killed, 4 proved equal from every pair of equal register states (10, 12, 13, 51), 1 waived (6), 14 retired because their lines are gone | Every survivor killed or proved, at most two waived | `mutants` |
| Synthesis of nsp_top at 600 MHz, slow corner, reduced build, units linked and timed together | 1,128,715 um2, no failing endpoint, worst setup slack 59.6 ps. Per unit: ladder 361.3, far 207.3, ctrl 179.9, mem 175.0, ingest 159.2, rfi 131.4, near 110.8, cand 92.1, cluster 76.5, boxcar 59.6 ps, on the RTL before the third rounds of far, ctrl and rfi | 100 ps | `synth` |
| Synthesis of the third rounds alone, reduced build | nsp_fdmt_far 197.3 ps with every output within its budget, nsp_ctrl 109.3 ps, nsp_rfi 79.9 ps | 100 ps | `synth` with `SYNTH_TOP` |
| Synthesis alone, full build | nsp_cluster 203.9, nsp_ingest 144.1, nsp_ladder 117.7, nsp_cand 107.4, nsp_ctrl 66.5, nsp_mem 6.7, nsp_rfi 0.9, nsp_fdmt_far 0.0 ps, no failing endpoint, each on the RTL that the Implementation section names. nsp_fdmt_near and nsp_boxcar not run | 100 ps | `synth` with `SYNTH_BUILD=full` |
| Layout of nsp_cand, reduced build, 48,643 cells | Global routing done with no overflow, 213.7 ps worst setup and 25.0 ps worst hold slack and no violation on global-route wires. Stopped by its 215-minute limit at 10% of detailed routing | Routed, no violation, no negative slack | `pnr` |
| Gate-level checks of the synthesized nsp_cand netlist, earlier RTL | 8 of 8 unit cases pass, every control output known in the 32 cycles after a reset from unknown values | Pass | `pnr-check` |
| CI on a fresh clone with an empty HOME | Passed in 29.8 minutes of wall time and 170 minutes of CPU time, with a layout run on two threads beside it for the first 14 minutes. `test` 406 passed and 7 strict expected failures in 21.5 minutes, `mutant-proofs` 16.4, `formal` 10.0, `mutants` 7.9, `elab` of the full build 4.1 | About 30 minutes on 8 cores | `.ci/run` |

## Known issues

Each line is a missed target, a failing or missing check, or a feature not yet built. The strict
expected failures named here stay in the suite and fail if they start to pass.

1. nsp_fdmt_near reaches 13.9 row-samples a cycle at level 0 against 16, because two rows share a cycle only within one high-half row's run, and levels 1 and 2 use 8 and 4 of the 16 lanes. Its `full_rate` unit test is a strict expected failure. Filling the lanes at levels 1 and 2 needs tokens that span two or four high-half row visits, with more pointer, tail and stage-buffer banks.
2. The far engine reaches 0.919 and 0.908 rows a cycle at 1,024 channels but 0.875 and 0.870 at 512 channels, because a level-0 item's input is twice the rows of the level-2 final stage that it overlaps. The 512-channel figure was measured once on a copy of the unit test and is not a case of the suite.
3. The block does not sustain the top-size rate. In the rate case of `make perf` the far engine waits for nsp_boxcar in 41% to 47% of the cycles, the row stream carries two thirds to three quarters of the work that the input brings, and back-pressure holds the input past the reorder window from the first grain on. The hit-storm case fails on the same lateness. The rate case ran with four measured grain periods instead of eight, and the latency case at the top size was not run, for lack of simulation time. The hit-storm case reads 385 received packets of beam 0 where its bench expects 384 with every loss counter at 0, which is not explained, and its three grains give a short burst, not the ring's sustained share.
4. The search clients take 34,990 beats per beam and grain period at the top size against the aim of 34,100, because the level-2 pair buffer is not built. With the ring at its share the port needs 37,334 of 37,500 beats, and the level-0 latency estimate is 16.004 intervals (`test_top_size_estimate_with_ring_writes`, a strict expected failure). The SRAM per unit table of `make budget` counts the boxcar's RAMs before its level-0 record grew. It also leaves out the 38-bit lagged prefix that every state record now holds for the noise update, 19.9 Mbit before check bits at full size and 21.9 Mbit in the record SRAMs' SECDED words.
5. The model's S/N misses the 5% target on narrow pulses (`test_snr_sweep_model`, five strict expected failures). The quantized tracks of the transform cost up to 27.4% at widths 1 to 4 and 7.0% at width 8, against a share of 1.0% in the error budget, because a track deviates from the rounded ideal sweep by 0.4 to 0.6 level samples rms about its mean at every level. Rounding half to even, or carrying the remainder to the low half, changes no split of these plans. `test_model_snr_within_five_percent[52-4-12.0]` misses by 5.6% for the same reason and is a strict expected failure. `test_snr_sweep_block`, which requires the block's S/N to equal the model's on the same pulses, runs with the long cases and was not run on this build.
6. `test_ring_fills_in_rfi_burst` is a strict expected failure. Since the noise estimate's clip, the model's check before the run finds 14 windows of its burst inside the S/N band of CAND_THRESHOLD, where the block may report either way, so the exact candidate count that the test compares is open, and no seed and threshold tried both fill the ring and keep every window outside the band. `test_ring_share_in_candidate_burst` fills the candidate queue in a burst and checks the written and dropped candidates against a range of the model.
7. Uncorrectable errors in the far engine's own stage buffers reach stored history but are logged with a span of zero, and the boxcar's poisoned tails and records also change later items. A region violation cannot be put on one beam alone, because every beam has the same layout. Commit checks accept sizes whose near history or boxcar records exceed their on-chip share (design review row r), and a change of D can leave late far writes over the new boxcar area (row s).
8. Synthesis misses the 100 ps margin after two rounds. Inside the reduced block nsp_boxcar has 59.6 ps (its row result's fanout to the write queues' macros), nsp_cluster 76.5 and nsp_cand 92.1, and nsp_rfi has 79.9 ps alone after its third round. nsp_fdmt_near passes inside the block but has 64.4 ps alone under the unit input budget, on the path from `plan_ready_i` to its plan read index. On the full build nsp_fdmt_far has 0.0 ps at its 256-beam saturation count, nsp_rfi 0.9 ps on the RTL before its last round, nsp_ctrl 66.5 ps and nsp_mem 6.7 ps under the earlier constraints, and nsp_fdmt_near, nsp_boxcar and the whole full block were not run. The block was linked on the RTL before the third rounds of nsp_fdmt_far, nsp_ctrl and nsp_rfi. Paths move by up to about 70 ps between runs of nearly the same RTL, as nsp_rfi's 131.4 ps inside the block against 47.0 ps alone on the same RTL shows, so one run does not settle a figure near the margin.
9. The reorder proof of `make formal` is undecided in 600 s unbounded, and is marked as a known issue there. The log store proof runs at 6 keys instead of 130, assumes a log queue with room and leaves out store word errors. The FIFO proofs cover only the flop variant.
10. Mutant 6 is waived on a written argument, and so is row 24, which has since retired. Retired rows, whose lines are gone from the RTL, stay in the table and are reported as retired. Row 36's line was rewritten as a compare per entry candidate in the log store (`candidate_reaches_past`), so the row retired, and the same fault on the new line is not in the table.
11. Layout has no routed unit after three runs of nsp_cand. The third finished global routing with positive setup and hold slack and was stopped by its 215-minute limit during the detailed router's first iteration, so there is no DRC, signoff or routed-netlist figure. nsp_ladder and nsp_ingest were not laid out. `make pnr-check` passed on the flow's synthesized nsp_cand netlist of an earlier RTL and has not been run on the current one.
12. The full build's open-entry log store takes about 195 register-file macros and a second copy of every entry, whose placement has not been checked.
13. CI on a 2-core machine was not measured. Its CPU time of 170 minutes on 8 cores suggests well over an hour on 2, and the wall-clock limits of the proofs in `make formal`, three times their measured times, may trip on a slower machine.
