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
 ---->| nsp_ctrl: registers, epochs, plan banks, host mask, memory initialization, error queue, interrupts   |--> irq_o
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
| `syn/` | Lint waivers and the Yosys elaboration checks |
| `sw/nsp_regs.h` | C register header |

## Build and test

CI runs `bash .ci/run`, which installs the missing system packages (among them ccache and GNU
time), checks the tools and calls the test command:

```
make lint elab test mutants
```

Make runs independent targets in parallel, one job per core, and starts the mutants once the tests
have passed. When the run ends, `.ci/run` prints the wall and CPU time of every target.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra` on the full and the reduced build, waivers in `syn/lint_waivers.vlt` and the Makefile with their reasons |
| `elab` | Yosys with `read_slang` on both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `test` | The model's self-checks, every unit test and the top-level tests, on the reduced build from random initial state with assertions on |
| `mutants` | The committed one-line RTL faults, each against its unit test, and an equivalence proof for every row that the table marks as proved |

Each Verilator model is built once per configuration and shared by every test that uses it. A
model's folder in `build/sim` is named by a digest of its top level, parameters, defines and
source files, and a file lock keeps parallel pytest workers from building the same model twice.
The C++ is compiled at `-O1`, and the one-time set-up code at `-O0`, through ccache with its cache
in `build/ccache`.

The mutant runner applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs the
row's test on it with pytest's `-x`. The same test also runs to the end on an unmutated copy, and
a mutant counts as killed only where a test case fails on the mutant and passes on that copy. A
build error or a wall-clock time-out is never a kill. A copy reads the models that the tests
built, so a mutant recompiles only the C++ that its fault changes. A row whose `proof` column
names `sby` must also be proved equal to the product. SymbiYosys then checks a miter of the
mutated module against the product's on the full and the reduced build, both copies starting
from the same register state, and the row fails if the proof does not close. A line that has
moved is followed within its file and then within the other files of its unit.

The tools are those of the machine (Verilator 5.052, slang 11, Yosys 0.69, SymbiYosys). Python
packages are pinned in the Makefile and installed into `build/venv`.

## Status

The table below says what each unit does today. A unit counts as tested when its own unit test
compares it with the reference model or an independent Python model written from the
specification.

| Unit | What it does today | Unit test |
|---|---|---|
| nsp_ingest | CRC-32 and header checks, the 16-slot reorder window with gaps, duplicates, late packets, sequence jumps and the flush timer, tiles in global order, per-beam counters | 16 cases against a Python model of the window |
| nsp_rfi | Running mean and deviation per channel, normalization, excision, host and automatic masks, zero-DM, counters | Bit-exact against the reference model |
| nsp_ladder | Levels 1 and 2 as exact sums, items of 8, 4 and 2 samples in work order | Against a Python model |
| nsp_fdmt_near | Stages 1 to 6 at every level with the weight plane and SECDED history | Bit-exact against the reference model, but far too slow (see known issues) |
| nsp_fdmt_far | Far stages with stage buffers, external history, the barrier, stale and poisoned reads | Bit-exact against the reference model, below its throughput target |
| nsp_mem | AXI4 master with 64 reads outstanding, read reorder, inline SECDED, region checks, error reports | Against a Python AXI4 slave model |
| nsp_boxcar | Nine widths, S/N with reciprocal square roots, noise estimate, eligibility, lost-prefix restart | Against the reference model |
| nsp_cluster | Friends-of-friends grouping at one hit a cycle, peaks, forced and flushed closes, triggers | Against a sequential model written with the unit |
| nsp_cand | Descriptor ring with retries and fault, overflow accounting, trigger port with hold-off | Against a Python model of the ring |
| nsp_ctrl | Registers, shadow copies and epochs, plan banks, host mask, initialization, raw error queue, interrupts | Against an independent register table |

Every unit is instantiated in `nsp_top`. The top-level tests cover register access, initialization,
reset in mid-traffic and the first cycle after reset and after initialization. The first end-to-end
test, which compares the far-to-boxcar stream with the model, matches the first beam-grain at all
three levels and then stalls, so the end-to-end path does not work yet (known issue 7).

## Measured results

Figures come from the logs of the named target on the reduced build. None comes from synthesis,
timing or layout, which have not been run.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Cleaned samples against the model | 1,800 channel grains and four spans of 64 to 1,024 channels bit-exact | Bit-exact | `test` |
| Ladder output at full rate | 1,353 beats in 1,366 cycles | One beat a cycle | `test` |
| Near engine, 1,024 channels, D = 1,024, level 0 | 172,950 cycles per item | About 3,600 (16 row-samples a cycle) | `test` |
| Far engine rows per cycle | 0.12 to 0.16 | 1 | `test` |
| Boxcar cycles per row-sample at 300-cycle latency | 1.04 | 1 | `test` |
| Cluster hits per cycle | 1.000 without merges, 0.992 with merges and forced closes | 1 | `test` |
| Memory master at a 50% throttle | 0.500 beats a cycle, 64 reads outstanding reached | 64 outstanding | `test` |
| Model S/N against the floating-point reference | Within 5% at levels 0, 1 and 2 with MEAN_SHIFT and SPREAD_SHIFT of 8 | 5% | `test` |
| Mutants | 25 killed, 3 proved equivalent, 2 waived with a reason, of 30 | Every survivor killed or proved | `mutants` |

## Known issues

Each line is a missed target, a failing or missing check, or a feature not yet built.

1. nsp_fdmt_near processes one row at a time, about 24 cycles a row, where 16 row-samples a cycle are specified. It misses every mode's cycle budget and is the kind of one-request-at-a-time engine the style rules forbid where throughput is specified.
2. nsp_fdmt_near allocates a power-of-two history share per beam and keeps count and position words beside the samples, about 800 Mbit in the full build against the specification's 331 Mbit, and per-row rounding alone already exceeds the 1.25 bound (Budgets section of the specification).
3. nsp_fdmt_far computes 0.12 to 0.16 rows a cycle against 1, one subband and one item at a time, so the top-size mode cannot be sustained.
4. nsp_boxcar has one reciprocal-square-root unit per width where the budget assumes two, keeps its tail and count banks in flops, starts an item's reads only at its header, and assumes the plan's low row D/2 at levels 1 and 2.
5. The specification's own estimate puts the top-size memory traffic at 141% of the 50% port allowance and the read transactions at 62% of the tag pool. The top-size throughput run has not been built.
6. The specification estimates the top-size trigger latency at 20.5 input intervals when a grain's packets arrive together at the end of the next period (target 16). Latency has not been measured.
7. End to end, `test_top_datapath` is a strict expected failure in both cases. With 64 channels and D = 64 the first three items (beam 0, grain 0, levels 0 to 2) match the model bit for bit on the far-to-boxcar stream, and then no further item arrives although every packet was taken. With 256 channels and D = 128 the near engine's InputBeatAfterHeader assertion stops the simulation after the first header.
8. `test_commit_frame` sends packets with the block's reset plan and is a strict expected failure: the boxcar's RowMatchesItem assertion stops the simulation on the first rows.
9. nsp_ctrl lacks the beam state machine (quarantine, rejoin, stall detection), the coalescing error log (LOG_WORD0..3 show raw events from a 16-entry queue) and the patrol scrub. Every SECDED RAM's scrub port is tied off.
10. The cluster's unit test compares against a sequential model written with the unit, not by an independent verifier, and the reference model's cluster is not yet compared with the RTL.
11. Mutants 6 and 24 are waived on written arguments, which no proof checks. The equivalence proofs of mutants 10, 12 and 13 start both copies from the all-zero register state, not from every equal state.
12. Timing at 600 MHz is judged from the code only. Synthesis (`make synth`), layout (`make pnr`), formal proofs and coverage are not built.
13. The design review has no row for the change to beam-major work order made after the review.
14. The ingest accounting equations of the specification have no term for payload samples lost to an uncorrectable word. Ingest counts them as rejected.
15. CI is still far above its aim of ten minutes. One `.ci/run` on a shared 8-core machine under a load average of 15 to 48 took over an hour, so its wall times say little. Its targets used 3 CPU-minutes in `lint`, 20 in `elab` and 52 in `test`. `make mutants` reruns every mutant's unit test to the end on an unmutated copy, which repeats simulations that `test` has already run. The top-level simulation ran at about 1,300 cycles a second in `test_top_datapath` (`test`).
