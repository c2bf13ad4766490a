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
| nsp_rfi | Running mean and deviation per channel, normalization, excision, host and automatic masks, zero-DM, counters, patrol scrub of the channel state and both span buffers | Bit-exact against the reference model |
| nsp_ladder | Levels 1 and 2 as exact sums, items of 8, 4 and 2 samples in work order | Against a Python model |
| nsp_fdmt_near | Stages 1 to 6 at every level on 16 adder lanes, two rows a cycle, SECDED history in eight banks, prime start and poisoned words | Bit-exact against the reference model with random stalls, below its rate target |
| nsp_fdmt_far | Far stages on the reworked history beats, reads issued ahead, the barrier, stale and poisoned reads, the next item's input beside the current item's last merge | Bit-exact against the reference model at 300-cycle latency and a 50% throttle, below its rate target |
| nsp_mem | AXI4 master with 64 reads outstanding, read reorder, inline SECDED, region checks, error reports | Against a Python AXI4 slave model |
| nsp_boxcar | Nine widths, S/N on two shared reciprocal-square-root units, noise estimate, eligibility, lost-prefix restart, state records in an on-chip SECDED SRAM with the previous item at levels 1 and 2, tail and prefix-ring reads only at the lags the widths reach | Against the reference model at 300-cycle latency, with beats per item equal to the estimator's |
| nsp_cluster | Friends-of-friends grouping at one hit a cycle, peaks, forced and flushed closes, triggers | Against the reference model on random hit streams with merges, forced closes, flushes and epoch switches |
| nsp_cand | Descriptor ring with retries and fault, overflow accounting, trigger port with hold-off | Against a Python model of the ring |
| nsp_ctrl | Registers, shadow copies and epochs, plan banks with the final-entry check at a commit, host mask, initialization, beam states with stall, error-limit and write-error reactions, coalescing error log that takes one event a cycle, with one open entry for every key in a SECDED SRAM, a closing scan on its own copy, an exact retired grain and the LOG_CLOSE command, interrupts, patrol scrub of every unit's RAM group | Against an independent register table and models of the beam states, log and scrub written from the specification |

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
busy plan bank and ring write retries. Their failures are known issues 6 and 7. Cases marked
`long` in `dv/tests/top` run outside CI (`pytest -m long`).

## Measured results

Figures come from the logs of the named target on the reduced build, except those of `budget`,
which are estimates for the top-size mode, and those of `perf`, which runs the full build.
Synthesis figures per unit are in the *Implementation* section of the specification. Layout has
not been run.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Row stream, descriptors and triggers against the model | 24 items bit-exact at 64 and at 256 channels, 156 items and 3 descriptors and 3 triggers equal at 64 channels with pulses | Bit-exact | `test` |
| Cleaned samples against the model | 1,800 channel grains and four spans of 64 to 1,024 channels bit-exact | Bit-exact | `test` |
| Ladder output at full rate | 1,353 beats in 1,366 cycles | One beat a cycle | `test` |
| Near engine, 1,024 channels, D = 1,024 | 4,116 cycles per level-0 item (13.9 row-samples a cycle), 2,774 at levels 1 and 2 | 16 row-samples a cycle | `test` |
| Far engine rows a cycle per item, levels 0, 1 and 2 | 0.51, 0.43 and 0.41 at 256 channels; 0.57, 0.64 and 0.63 at 512 channels with 300-cycle latency and a 50% throttle | 1 | `test` |
| Boxcar cycles per row-sample at 300-cycle latency, level 0 | 1.002 | 1 | `test` |
| Boxcar beats per item against the estimator, D = 64 | Equal at every level | Within 5% | `test` |
| Cluster hits per cycle | 1.000 without merges, 0.992 with merges and forced closes | 1 | `test` |
| Memory master at a 50% throttle | 0.500 beats a cycle, 64 reads outstanding reached | 64 outstanding | `test` |
| Trigger latency, two beams of 64 channels, levels 0, 1 and 2 | 14.75, 15.24 and 13.95 input intervals | 16 | `test` |
| Reported S/N against the floating-point value, S/N 10 to 50 at every level | -13.5% to +10.9% in the model, and the block reports the model's values | 5% | `test` |
| Memory beats per beam and grain period, top size (estimate) | 36,356 for the search clients, 39,353 with the ring's writes while the candidate queue is full | 37,500 | `budget` |
| Read requests per beam and grain period, top size (estimate) | 6,806, 50% of the tag pool | 50% | `budget` |
| Trigger latency at the top size, levels 0, 1 and 2 (estimate) | 15.8, 14.8 and 12.9 input intervals, 16.4 at level 0 with the ring's writes | 16 | `budget` |
| Memory beats per beam in the first grain period at the top size, without assertions | 36,356 (far 22,728, boxcar 13,628), equal to the estimate at every level, and 6,661 read requests, 2.1% below it | Within 5% | `perf` |
| Busy cycles per beam in the second grain period at the top size | rfi 67,574, ladder and near 74,473, far 73,102, boxcar 37,523 | 75,000, with the input taken at its rate | `perf` |
| Units meeting 600 MHz synthesized alone at the slow corner, reduced build | nsp_ingest, nsp_ladder, nsp_fdmt_far, nsp_cluster, nsp_cand, nsp_mem and nsp_ctrl; nsp_fdmt_near fails by 144.7 ps, nsp_rfi by 15.4 ps, nsp_boxcar did not finish | Every unit | `synth` |
| Mutants | 36 killed, 3 proved equivalent, 2 waived with a reason, of 41 | Every survivor killed or proved | `mutants` |

## Known issues

Each line is a missed target, a failing or missing check, or a feature not yet built. The strict
expected failures named here stay in the suite and fail if they start to pass.

1. nsp_fdmt_near reaches 13.9 row-samples a cycle at level 0 against 16, because two rows share a cycle only within one high-half row's run, and levels 1 and 2 use 8 and 4 of the 16 lanes. Its `full_rate` unit test is a strict expected failure.
2. The near history is 2.15 times the exact tails at the top size (517 Mbit) against the bound of 1.25, because of whole-word rounding and the count and pointer words. The built RAMs hold 764 Mbit, because every level gets the size of level 0.
3. nsp_fdmt_far runs its final stage at 0.79 to 0.99 rows a cycle but each item waits once for its first history read, so an item reaches only 0.41 to 0.64 rows a cycle against 1.
4. The boxcar's read requests per item are 2 to 5% below the estimator's figure, which averages over page alignments, while its beats equal it. Rows at levels 1 and 2 take more than one cycle per row-sample, because a row needs 10 + 2L reciprocal square roots from two shared units.
5. The memory estimate of the search clients is within the allowance but above the aim of 34,000 beats. While the candidate queue is full, the ring's writes take the port to 39,353 beats against 37,500 and the level-0 latency estimate to 16.4 intervals (design review row k, `test_top_size_estimate_with_ring_writes` a strict expected failure). A whole lost grain can still raise a level-0 S/N (row l, not fixed). `make perf` was run without assertions, and only its first two grain periods are reported. In them the far engine and the boxcar match the estimate, but nsp_rfi, the ladder and the near engine are busy in 99% of the cycles, every grain's packets wait past their delivery interval, and the block falls further behind each grain, so the top-size rate is not sustained. The far engine's request-hold fault that stopped `make perf` with assertions on is fixed and checked in the far unit test, but `make perf` has not been rerun with assertions.
6. Fault confinement has these gaps. The open-entry log store takes an event every cycle, but while events arrive in every cycle the entries that its scan finds closed wait until the events pause. A bit error in the scan's own copy of the closing grains is repaired from the entry but not logged, so that detected error never appears in the log. While no item is in flight the retired grain follows ingest's grain and relies on ingest's descriptor queue lagging by at most one round, otherwise an entry can be split in two. LOG_CLOSE leaves an entry open while the log queue is full. The far stages store their merged rows as history, so a far-history double-bit error read for one item also lowers counts in later items of its beam and level, while nsp_mem logs every memory error with a span of one grain, so the entry does not cover those items (`test_far_word_double_bit`, long, a strict expected failure). A scrub find in a RAM deeper than 2,048 words gives its word address modulo 2,048, and a find in nsp_rfi's span buffers carries RAM number 0 or 1 like lanes 0 and 1. A region violation cannot be put on one beam alone, because every beam has the same layout. The full build's copy of the closing grains adds a 0.6 Mbit RAM whose timing and placement are untested.
7. The model's S/N misses the 5% target from -13.5% to +10.9%, worst at level 2 for S/N 40 and 50 (`test_snr_sweep_model`, a strict expected failure). `test_ring_fills_in_rfi_burst` runs at a seed and threshold where the model finds no window within the S/N contract's band of the threshold, because a window in that band may be reported or not and the ring's counts then have two answers.
8. Synthesis at 600 MHz still fails on these units. After one round of fixes nsp_fdmt_near fails by 144.7 ps at 3,388 endpoints (from the rows in flight through the issue decision to the history queue, and the merge's gather and add), nsp_rfi by 15.4 ps at 49 endpoints with its scrub answer output by 136.4 ps, and the full build's nsp_rfi by 30.2 ps. nsp_boxcar did not finish synthesis in 60 minutes, and of its parts nsp_boxcar_read fails by 224.1 ps (the burst clamp, credit check, grant and region add in one cycle) and nsp_boxcar_gather did not finish. `make synth` on nsp_top now synthesizes unit by unit and times the linked netlists, but its one run was stopped after 31 minutes, so the whole block has no figure. Of the full build nsp_boxcar, nsp_fdmt_near and nsp_fdmt_far were not run. nsp_fdmt_far (3.1 ps), full nsp_ctrl (4.0), full nsp_mem (6.7) and nsp_cluster (under 2) pass by margins that wires will take.
9. Mutants 6 and 51 are waived on written arguments, which no proof checks. The equivalence proofs of mutants 10, 12 and 13 start both copies from the all-zero register state, not from every equal state.
10. CI misses its CPU aim. One `.ci/run` on a fresh clone of this commit, apart from this README line, took 13.1 minutes on this otherwise idle 8-core machine, within the aim of 20, and used 84 CPU-minutes against 80 (`test` 55, `mutants` 23, `elab` 3.9 and `lint` 1.6). The top model now runs a case on about half the CPU it took before, and the cases added with fault confinement and the end-to-end tests take most of `test`. On 2 cores the same work would take at least 42 minutes by its CPU time alone. The error-limit, write-error and far double-bit cases and the long end-to-end cases run only with `pytest -m long`. The requirements aim at ten minutes.
11. The cluster verification found places where the specification is unclear: peak ties between levels at equal S/N, level progress after a flush, the fate of a cluster in an uncorrectable table word, the fields of a trigger event beyond the peak, and time wrap past 2^35.
12. The ingest accounting equations of the specification have no term for payload samples lost to an uncorrectable word. Ingest counts them as rejected.
13. The full build's open-entry log store takes about 195 register-file macros, whose placement has not been checked. Layout (`make pnr`), formal proofs and coverage are not built.
