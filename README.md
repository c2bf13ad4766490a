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
| `perf` | Outside CI. The full build with two beams of 4,096 channels, D = 4,096 and three levels at the input rate, memory at 300-cycle latency and a 50% throttle, with beats by client, read requests and busy cycles per beam and grain period against the estimate |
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
| nsp_rfi | Running mean and deviation per channel, normalization, excision, host and automatic masks, zero-DM, counters, patrol scrub of the channel state and both span buffers with a registered answer | Bit-exact against the reference model |
| nsp_ladder | Levels 1 and 2 as exact sums, items of 8, 4 and 2 samples in work order | Against a Python model |
| nsp_fdmt_near | Stages 1 to 6 at every level on 16 adder lanes, two rows a cycle, SECDED history in eight banks sized per level, prime start and poisoned words, the larger count of the two items a window reads | Bit-exact against the reference model with random stalls, below its rate target |
| nsp_fdmt_far | Far stages on the reworked history beats, items streamed back to back with two in flight, the next item's history reads and merges during the current item's final stage, the barrier per beam and level, stale and poisoned reads, the larger count of the two items a window reads | Bit-exact against the reference model at 300-cycle latency and a 50% throttle, with its rate measured over items back to back |
| nsp_mem | AXI4 master with 64 reads outstanding, read reorder, inline SECDED, region checks, error reports, a fixed share of the port for the candidate ring | Against a Python AXI4 slave model, with a candidate burst against the ring's share |
| nsp_boxcar | Nine widths, S/N on two shared reciprocal-square-root units, noise estimate, eligibility, lost-prefix restart, state records in an on-chip SECDED SRAM with the previous item at every level, tail and prefix-ring reads only at the lags the widths reach | Against the reference model at 300-cycle latency, with beats per item equal to the estimator's |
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
LOG_CLOSE with a full log queue and scrub finds by word address. Their failures are known
issues. Cases marked
`long` in `dv/tests` run outside CI (`pytest -m long dv/tests`).

## Measured results

Figures come from the logs of the named target on the reduced build, except those of `budget`,
which are estimates for the top-size mode. Synthesis figures per unit are in the *Implementation*
section of the specification.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Row stream, descriptors and triggers against the model | Every row grain bit-exact at 64 and at 256 channels, descriptors and triggers equal at 64 channels with pulses | Bit-exact | `test` |
| Cleaned samples against the model | 1,800 channel grains and four spans of 64 to 1,024 channels bit-exact | Bit-exact | `test` |
| Ladder output at full rate | 1,353 beats in 1,366 cycles | One beat a cycle | `test` |
| Near engine, 1,024 channels, D = 1,024 | 4,116 cycles per level-0 item (13.9 row-samples a cycle), 2,774 at levels 1 and 2 | 16 row-samples a cycle | `test` |
| Far engine rows a cycle over items back to back, 1,024 channels, D = 1,024 | 0.919 with memory always ready, 0.906 at 300-cycle latency and a 50% throttle | 0.9 | `test` |
| Far engine cycles per beam and grain period, top size, from the measured rate and the estimator's rows | 28,844 with level 0, 41,454 with levels 0 and 1, 54,340 with all three | 56,250 | `test`, `budget` |
| Boxcar cycles per row-sample at 300-cycle latency, level 0 | 1.002 | 1 | `test` |
| Boxcar and far beats per item against the estimator | Equal at every level | Equal | `test` |
| Cluster hits per cycle | 1.000 without merges, 0.992 with merges and forced closes | 1 | `test` |
| Memory master at a 50% throttle | 0.500 beats a cycle, 64 reads outstanding reached | 64 outstanding | `test` |
| Trigger latency, two beams of 64 channels, levels 0, 1 and 2 | 14.75, 15.24 and 13.95 input intervals | 16 | `test` |
| Memory beats per beam and grain period, top size (estimate) | 34,990 for the search clients, 37,334 with the candidate ring at its fixed share | 34,100 and 37,500 | `budget` |
| Trigger latency at the top size, levels 0, 1 and 2 (estimate) | 16.004, 15.0 and 13.1 input intervals with the ring at its share | 16 | `budget` |
| On-chip SRAM of the full build (estimate) | Near history 637 Mbit per level sizes, 772.8 Mbit over all units, of which the boxcar's figure predates its level-0 record | Less than 900.2 | `budget` |
| Reported S/N against the floating-point value, S/N 10 to 50 at every level | -13.5% to +11.1% in the model, and the block reports the model's values | 5% | `test` |
| Line and branch coverage of the shipped RTL | 98.9% of lines and 99.3% of branches, at least 96.9% of lines in every unit, 95 of 95 named cover points hit | 90% | `coverage` |
| Line and branch coverage per unit (% of lines, % of branches) | boxcar 96.9 and 99.6, cand 100.0 and 99.5, cluster 100.0 and 100.0, common 100.0 and 100.0, ctrl 99.1 and 98.3, far 99.8 and 99.6, ingest 98.2 and 98.8, ladder 100.0 and 99.6, mem 100.0 and 100.0, near 98.5 and 99.3, rfi 99.6 and 99.2, top 100.0 and 100.0 | 90% | `coverage` |
| Formal proofs | Unbounded (abc pdr) and closed: `fifo_depth2`, `fifo_depth5`, `skid_buffer`, `ctrl_beam`, `cand_ring`, `mem_tag_pool`. Undecided: `mem_reorder` | Every proof closed | `formal` |
| Mutants | 41 rows: 36 killed, 4 proved equal from every pair of equal register states (10, 12, 13, 51), 1 waived (6) | Every survivor killed or proved, at most two waived | `mutants` |
| Synthesis at 600 MHz, slow corner, reduced build, worst setup slack | nsp_mem 217.0, nsp_ladder 186.2, nsp_ingest 175.3, nsp_cluster 160.5, nsp_cand 139.1, nsp_fdmt_near 76.5, nsp_fdmt_far 31.9, nsp_boxcar 0.4, nsp_rfi 1.1 before its last fix, nsp_ctrl -161.1 at 5 endpoints (ps) | 100 ps | `synth` |

## Known issues

Each line is a missed target, a failing or missing check, or a feature not yet built. The strict
expected failures named here stay in the suite and fail if they start to pass.

1. nsp_fdmt_near reaches 13.9 row-samples a cycle at level 0 against 16, because two rows share a cycle only within one high-half row's run, and levels 1 and 2 use 8 and 4 of the 16 lanes. Its `full_rate` unit test is a strict expected failure. Filling the lanes at levels 1 and 2 needs tokens that span two or four high-half row visits, with more pointer, tail and stage-buffer banks.
2. The far engine reaches 0.919 and 0.906 rows a cycle at 1,024 channels but 0.875 and 0.870 at 512 channels, because a level-0 item's input is twice the rows of the level-2 final stage that it overlaps. The 512-channel figure was measured once on a copy of the unit test and is not a case of the suite.
3. The search clients take 34,990 beats per beam and grain period at the top size against the aim of 34,100, because the level-2 pair buffer is not built. With the ring at its share the port needs 37,334 of 37,500 beats, and the level-0 latency estimate is 16.004 intervals (`test_top_size_estimate_with_ring_writes`, a strict expected failure). The SRAM per unit table of `make budget` counts the boxcar's RAMs before its level-0 record grew.
4. `make perf` was not run on this build, so its figures and the Budgets page's measured traffic predate the streaming far engine, the level-0 record and the ring's share. Its hit-storm and latency cases, eight grain periods with assertions and the busy cycles per unit are not built.
5. The model's S/N misses the 5% target from -13.5% to +11.1% (`test_snr_sweep_model`, a strict expected failure). The sources are measured one at a time in `test_snr_sources` and tabled in the Search page. The pulse pulls the running noise estimate, the quantized tracks cost most at widths 1 to 4, and nsp_rfi's one-grain spread seed leaves the noise estimate high. None is fixed yet.
6. A far-history double-bit error is logged over every grain it can change, but `test_far_word_double_bit` stays a strict expected failure because the items of beam 1 at grains 0 and 1 differ from the error-free run before the poisoned read, outside the logged grains 2 to 18. The cause is not found. Uncorrectable errors in the far engine's own stage buffers reach stored history but are logged with a span of zero, and the boxcar's poisoned tails and records also change later items. An entry whose copy word is uncorrectable closes only after a cycle without an event. A region violation cannot be put on one beam alone, because every beam has the same layout.
7. nsp_cluster differs from the Search page on two points: on equal S/N between levels it keeps the first hit rather than the lower level (`test_cluster[level_ties]`), and it does not compare times modulo 2^35 across the wrap (`test_cluster[time_wrap]`). Both are strict expected failures.
8. Synthesis at 600 MHz misses the 100 ps margin on nsp_fdmt_near (76.5 ps after two rounds, its outputs `plan_read_o` and `scrub_answer_o` fail the unit output budget), nsp_fdmt_far (31.9 ps after its count rule, its output `plan_read_o` -433.0 ps), nsp_boxcar (0.4 ps, its scrub answer now registered but not synthesized again) and nsp_ctrl (-161.1 ps at 5 endpoints after one round of fixes, outputs -503.2 ps). nsp_rfi and nsp_ingest were not synthesized after their last fixes. The whole block has no figure, and of the full build only nsp_ladder (117.7 ps), nsp_ingest (144.1) and nsp_cluster (203.9) were run under the current constraints.
9. The reorder proof of `make formal` is undecided, in 600 s unbounded and in 600 s bounded at 12 cycles, and is marked as a known issue there. The ingest reorder window and the error log's coalescing have no proof, and the FIFO proofs cover only the flop variant.
10. Mutant 6 is waived on a written argument. Mutants 28 and 29 left the table because the boxcar's read unit no longer has their lines, and rows 54 and 55 were drawn in their place.
11. Layout has no routed unit. The one run of nsp_cand (reduced, 48,643 cells) reached clock tree synthesis with 268.0 ps of setup and 0.5 ps of hold slack on estimated wires and was stopped at global routing. `make pnr-check` passes on the flow's synthesized nsp_cand netlist.
12. The full build's open-entry log store takes about 195 register-file macros and a second copy of every entry, whose placement has not been checked.
13. CI time was not measured to its end. One `.ci/run` on a fresh clone with an empty HOME of this tree, before its last README and implementation-page edits, passed lint, elab, `test` (392 passed and 7 strict expected failures in 19.8 minutes), `coverage` and `formal`, and every mutant row but row 51, whose equivalence proof had reached its reduced build and was still running 25 minutes after it started when the results were due. The machine was shared with another mutant run for the first 19 minutes. The proof of row 51 is the longest step of `mutants` and keeps `.ci/run` above the aim of half an hour.
