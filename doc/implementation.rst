Implementation
==============

Synthesis flow
--------------

You synthesize the block with ``make synth``. Yosys reads the RTL with its
slang front end and flattens everything inside a unit. The RAM wrappers
instantiate the ASAP7 fakeram7 and fakeregfile macros, which synthesis reads
as black boxes from the platform's Liberty files, so the behavioral models
in ``rtl/common_sim.f`` are never synthesized. Generic synthesis maps adders
to Kogge-Stone prefix trees and skips the generic ABC pass. ABC then maps the
logic to the RVT cells of the slow corner (SS, 0.63 V, 100 C) with the
platform's list of cells not to use. Its delay target is 70% of the clock
period, because ABC sees neither the flop timing nor the port delays, and with
the whole period as its target it turns increments back into ripple chains.

Synthesis leaves single gates that drive dozens of macro pins. Before timing,
OpenROAD buffers the netlist by fanout and gain and sizes up cells on failing
paths, as the flow does before placement. OpenSTA then times the buffered
netlist at the slow corner and writes its reports beside it. The run needs
``FLOW_HOME`` to point at the OpenROAD flow scripts, whose ASAP7 platform
provides the cells and the macros. Yosys prints the time of every pass as it
runs.

The whole block is synthesized unit by unit. Each unit of ``nsp_top`` is taken
with the parameters that it has there, then synthesized, buffered and timed
alone in its own folder, ``SYNTH_JOBS`` units at a time. Yosys then
synthesizes the top level's own logic (the reset synchronizer, the plan
arbiter, the error merge and the configuration select) around empty shells of
the units, and OpenSTA links the buffered unit netlists into it and times the
block as one netlist. Paths between units are therefore timed as they are
connected. The top level's own logic is timed as Yosys maps it, without
buffering, because OpenROAD would have to load every unit to buffer it.

Make rebuilds a unit's netlist only when the unit's own sources, the
packages, the common RTL, ``syn/synth.tcl`` or the constraints have changed,
and its buffering and timing only when the netlist or their script has
changed. A unit's own sources are the folder in ``rtl/`` named after its
instance, except for the item buffer ``u_far_items``, whose sources are
``nsp_fdmt_far_items.sv`` and the far package in ``rtl/far/``. The far
engine takes the rest of that folder. Each step of a unit can also be made
alone, for example ``make build/synth/reduced/nsp_top/u_near/summary.txt``.

.. list-table:: Make variables of ``make synth``
   :header-rows: 1
   :widths: 20 20 60

   * - Variable
     - Default
     - Meaning
   * - ``SYNTH_BUILD``
     - ``reduced``
     - ``reduced`` defines ``NSP_REDUCED``, ``full`` takes the full build.
   * - ``SYNTH_TOP``
     - ``nsp_top``
     - Module to synthesize. Give a unit's module name to synthesize that
       unit alone with the parameters of its package.
   * - ``SYNTH_JOBS``
     - ``2``
     - Units of ``nsp_top`` synthesized at the same time

The results go to ``build/synth/<build>/<top>/``, and those of a unit of
``nsp_top`` to ``build/synth/<build>/nsp_top/<instance>/``, where the unit's
module is named ``nsp_top_<instance>``. There the top level's netlist is
``nsp_top.v`` and has no buffered copy.

.. list-table:: Files written by ``make synth``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``<top>.v``
     - Netlist of ASAP7 cells and macros, one module per unit
   * - ``<top>_buffered.v``
     - The same netlist after buffering and sizing, flattened
   * - ``area.rpt``
     - Cell and macro area per unit, before buffering
   * - ``timing_worst.rpt``
     - The 50 worst endpoints of the block
   * - ``timing_<unit>.rpt``
     - The 10 worst endpoints among the flops and macros of one unit
   * - ``timing_outputs.rpt``
     - The 10 worst output ports
   * - ``summary.txt``
     - Area, worst slack and failing endpoints per unit, also printed at the
       end of the run

Constraints
-----------

The constraints of ``make synth`` are in ``syn/constraints.sdc``. The rules
that sort the ports and give them their maximum delays, drive and load are in
``syn/ports.tcl``, which the layout constraints read as well, so synthesis and
layout budget every port alike. Every port but the clock gets a maximum and a
minimum delay from one of the rules in the table below.

.. list-table:: Timing constraints
   :header-rows: 1
   :widths: 35 65

   * - Constraint
     - Value
   * - Clock ``clk_i``
     - 1,667 ps (600 MHz), ideal
   * - Block ports, maximum delay
     - 30% of the period on inputs and outputs
   * - Unit inputs, maximum delay
     - 30% of the period
   * - Unit outputs, maximum delay
     - 70% of the period
   * - Every port, minimum delay
     - 0 ps
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF
   * - ``rst_ni`` of ``nsp_top``
     - False path, because it only reaches the reset synchronizer
   * - ``rst_ni`` of a unit
     - Unit input

The block ports are every port of ``nsp_top``. They face registered
neighbours on the same die, which take 30% of the cycle for their
clock-to-output delay, their logic and the wire, and leave 70% to the block.
A unit synthesized alone keeps the block rule on its ports of that kind
(``s_axis_*``, ``m_axi_*``, the APB ports, the trigger port and ``irq_o``).

Every other port of a unit faces another unit. The driving unit gets 30% of
the cycle and the receiving unit 70%, so a path between two units fits in
one cycle whenever both units meet their own budgets. An output that feeds
another unit must therefore leave from a register or through logic that
fits in 30% of the cycle. The minimum delays are zero, because a neighbour's
register can sit at the port with no logic or wire in between, which is the
worst case for hold.

A unit's ``rst_ni`` is the output of the reset synchronizer of ``nsp_top``,
launched by its flop on ``clk_i``, so it keeps the delays of a unit input.
Its release must meet recovery and removal at every reset flop of the unit,
so that every flop of the block leaves reset on the same edge.

Only data pins are timed and repaired. Recovery and removal checks are off,
because the reset tree is built in layout, which times them. The netlist has
no wires yet and the clock is ideal, so wires and clock skew will take slack
away in layout. The fakeram Liberty files describe the macros at the typical
corner only, so macro paths mix a typical macro with slow-corner cells.

A unit takes its sizes from the packages, so its logic is the same as inside
``nsp_top``. Inside ``nsp_top`` the paths between units are timed as they are
connected, and the unit budgets do not apply.


Results
-------

Every figure below comes from ``make synth`` with the variables in its row,
run on the shared build machine. Area is the cell and macro area that Yosys
reports before buffering. Slack is the worst setup slack at the slow corner
after buffering, and a failing endpoint is a flop or macro pin with negative
slack. A run that hit its wall-clock limit is listed as not finished and has
no figure.

Whole block
~~~~~~~~~~~

``make synth`` with ``SYNTH_JOBS=3`` synthesized every unit of the reduced
``nsp_top`` and timed the linked netlists together. The run took 2 hours and
51 minutes on the shared machine, beside simulation and layout runs. It met
600 MHz with no failing endpoint, and the worst path lies inside nsp_boxcar.
The slack of a unit in the table below is that of its worst endpoint with
every other unit connected, so the paths between units are timed as wired
and the unit budgets of *Constraints* do not apply.

.. list-table:: Reduced nsp_top, ``make synth`` with ``SYNTH_JOBS=3``
   :header-rows: 1
   :widths: 30 25 25 20

   * - Part
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - Top-level logic
     - 597
     - 824.7
     - 0
   * - u_ingest
     - 44,433
     - 159.2
     - 0
   * - u_rfi
     - 89,682
     - 131.4
     - 0
   * - u_ladder
     - 10,365
     - 361.3
     - 0
   * - u_near
     - 608,112
     - 110.8
     - 0
   * - u_far
     - 97,061
     - 207.3
     - 0
   * - u_boxcar
     - 178,632
     - 59.6
     - 0
   * - u_cluster
     - 12,061
     - 76.5
     - 0
   * - u_cand
     - 6,647
     - 92.1
     - 0
   * - u_mem
     - 44,092
     - 175.0
     - 0
   * - u_ctrl
     - 37,033
     - 179.9
     - 0
   * - Block outputs
     -
     - 818.3
     - 0
   * - Whole block
     - 1,128,715
     - 59.6
     - 0

The run took the RTL before the third timing rounds of nsp_fdmt_far,
nsp_ctrl and nsp_rfi, whose figures alone are under *Control, far and RFI
rounds*, and every other unit on its current RTL. Three units stay below
the 100 ps margin. The worst path of the block runs from the boxcar core's
row result (``u_core.row_q``) to the write-data pins of the write queues'
macros, the fanout named in *Closest and failing paths of nsp_boxcar*. In
nsp_cluster it runs from the conversion stage (``u_convert.second_q``) to the
inverted copy of the fold source, and in nsp_cand through the increment of
the descriptor sequence number. The far engine's request path, which
missed the unit output budget on this RTL, ends in nsp_mem inside the block
and passes there, where the worst slack is 175.0 ps.

Units of the reduced build
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Units synthesized alone, reduced build
   :header-rows: 1
   :widths: 16 26 26 12 12 8

   * - Unit
     - Command
     - RTL
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_ingest
     - ``make synth SYNTH_TOP=nsp_ingest``
     - Before its outputs left registers
     - 44,469
     - 243.1
     - 0
   * - nsp_ingest
     - ``make synth SYNTH_TOP=nsp_ingest``
     - Current
     - 44,757
     - 187.6
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_TOP=nsp_rfi``
     - Before the overlapped collection and the settle span
     - 90,371
     - 79.9
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_TOP=nsp_rfi``
     - Current
     - 98,452
     - 40.7
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_TOP=nsp_ladder``
     - Before the grain buffer
     - 10,358
     - 186.2
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_TOP=nsp_ladder``
     - With the grain buffer, before its outputs left registers
     - 100,806
     - 184.2
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_TOP=nsp_ladder``
     - Current
     - 100,891
     - 147.3
     - 0
   * - nsp_fdmt_near
     - ``make synth SYNTH_TOP=nsp_fdmt_near``
     - Before the history was sized for the full modes
     - 608,141
     - 123.7
     - 0
   * - nsp_fdmt_near
     - ``make synth SYNTH_TOP=nsp_fdmt_near``
     - Current, but for the register copy of ``out_valid_o``
     - 608,154
     - 129.9
     - 0
   * - nsp_fdmt_near
     - ``make synth SYNTH_TOP=nsp_fdmt_near``
     - Current
     - 608,046
     - 15.4
     - 0
   * - nsp_fdmt_far
     - ``make synth SYNTH_TOP=nsp_fdmt_far``
     - Before the error output register
     - 124,785
     - 155.2
     - 0
   * - nsp_fdmt_far
     - ``make synth SYNTH_TOP=nsp_fdmt_far``
     - Current
     - 124,987
     - 77.1
     - 0
   * - nsp_fdmt_far_items
     - ``make synth SYNTH_TOP=nsp_fdmt_far_items``
     - Before its outputs left registers
     - 21,802
     - 256.9
     - 0
   * - nsp_fdmt_far_items
     - ``make synth SYNTH_TOP=nsp_fdmt_far_items``
     - Current
     - 21,802
     - 232.9
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_TOP=nsp_cluster``
     - Before the progress events and the progress reset at a flush item
     - 12,038
     - 68.5
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_TOP=nsp_cluster``
     - Before its outputs left registers
     - 12,101
     - 56.9
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_TOP=nsp_cluster``
     - Current
     - 12,053
     - 23.3
     - 0
   * - nsp_cand
     - ``make synth SYNTH_TOP=nsp_cand``
     - Current
     - 7,012
     - 164.3
     - 0
   * - nsp_mem
     - ``make synth SYNTH_TOP=nsp_mem``
     - Before the ring's share of one beat every 256 cycles
     - 44,164
     - 217.0
     - 0
   * - nsp_mem
     - ``make synth SYNTH_TOP=nsp_mem``
     - Current
     - 44,290
     - 232.5
     - 0
   * - nsp_ctrl
     - ``make synth SYNTH_TOP=nsp_ctrl``
     - Before the settle spans and the commit checks of the near history
       and record share
     - 37,009
     - 109.3
     - 0
   * - nsp_ctrl
     - ``make synth SYNTH_TOP=nsp_ctrl``
     - Current
     - 37,142
     - 147.0
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - Four root units, before the noise update and the settle spans
     - 187,870
     - 1.8
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - After the noise update and the settle spans, before the write
       unit's two fixes
     - 188,320
     - 14.4
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - Before its outputs left registers
     - 188,959
     - 18.7
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - The same RTL, a second run
     - 188,938
     - 55.4
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - Current
     - 189,010
     - 0.7
     - 0

Every row was taken under the port budgets of *Constraints*, on the RTL that
its row names. A row marked current was taken on the RTL of this tree.

Every unit output that feeds another unit now leaves a register. Most of
these registers are loaded a cycle ahead from the next state, so the port is
cycle for cycle what it was, and an assertion compares each copy with the
signal that it replaces. The initialization done flags of nsp_fdmt_far_items,
nsp_fdmt_far and nsp_fdmt_near rise one cycle later than before. Under
``make synth`` a reset flop straight at a port gives at most 386.5 ps, because
the library's only flop with an asynchronous reset has a single inverted
output, and a flop without reset about 391 ps. nsp_ctrl's plan and mask read
data still leave through the bank select behind the RAM wrappers' output
registers, at 148.1 ps, because their documented read latency leaves no
cycle for another register. The current internal figures of nsp_fdmt_far
(77.1 ps, inside the merge unit), nsp_fdmt_near (15.4 ps, from the row plan's
time step to its product) and nsp_cluster (23.3 ps, from the window compare
through two chained lowest-bit picks into the match stage) lie on paths that
the change did not touch. Each of them had more than 100 ps more
in another run of nearly the same RTL.
*Control, far and RFI rounds* gives every run of nsp_ctrl, nsp_fdmt_far and
nsp_rfi. The worst path of nsp_cluster runs from the inverted copy of the
fold source through the source select and the box merge to
``u_table.clusters_q``. Ordering times modulo 2^35 in the box and the peak
lengthened it by 92 ps. The progress events and the progress reset left
this path's logic as it was, but the two runs mapped it 11.6 ps apart, and
the fanout of the skid buffer's valid to ``hit_ready_o`` took two more
buffers. The worst path of nsp_ingest is the increment of the window's
release sequence number (``u_window.release_seq_q``). The near, far and
boxcar runs are described under their own headings below.

The nsp_fdmt_far and first nsp_boxcar rows were taken on the RTL with the
item buffer between the far engine and the boxcar, the boxcar's four root
units and the far engine's level-2 pair buffer, one run at a time while a
layout run shared the machine. The nsp_fdmt_far_items and the current
nsp_ladder rows were taken on the RTL of this tree, also beside a layout
run. The item buffer has no parameters, so ``SYNTH_TOP`` takes it alone. Its
worst path starts at the input handshake ``in_valid_i`` with the 30% input
delay of a unit port and runs through the write select and the SECDED
encoder to the write-data pins of its macros. Its worst output,
``in_ready_o``, leaves behind the initialization walk of the RAM wrappers.

nsp_boxcar meets 600 MHz but misses the 100 ps target, and no path of the
gain unit is among its 50 worst. Its worst path runs inside the
write unit, from the head of a write queue (``u_write.gen_queue``) through
the burst size and the run compare to ``u_write.run_left_q``. Next come the
core's row result to the write queues' macros at 6.4 ps, the path named in
*Closest and failing paths of nsp_boxcar*, a lane of the core at 29.4 ps and
the input beat to the item queues of the read and gather units at 29.4 ps.
A report of the paths into the gain unit on the run's buffered netlist
(``report_checks`` in OpenSTA, with the constraints of the run) gives 54.2 ps
at the worst, inside a reciprocal square root unit from its seed through the
16 x 16 multiply to ``product_q``. The gain unit's own multiply of the two
roots passes with 116.8 ps. In the earlier run of the gain unit alone, with
two root units, every path had at least 185.4 ps. The four root units changed neither
the root unit, which is shared RTL, nor the write unit, so synthesis alone
moved these paths, as it did in nsp_rfi.

The second nsp_boxcar row was taken after the noise update and the settle
spans, beside the run of the whole block and simulations, and the run took
about two hours, 55 minutes of them in ABC. It meets 600 MHz with no failing
endpoint but misses the 100 ps target. Its worst path again runs from the
head of a write queue through the burst size and the run compare to
``u_write.run_left_q``. Next come a lane of the core, from
``numerator_1_q`` to the partial product ``part_low_q``, at 25.6 ps, the
core's row result through the write unit's beat decision to the ring beat
count (``u_write.ring_group_q``) at 52.7 ps, the row result to the write
queues' macros at 72.7 ps, and a reciprocal square root unit of the gain
unit, from its seed ``y0_q`` to ``y1_q``, at 80.2 ps. The two fixes of the
write unit in *Timing fixes* address the first and the fourth of these, and
the core lane, the ring beat count and the root unit are unchanged.

The third nsp_boxcar row was taken on the RTL of this tree, with both fixes
of the write unit, again beside other runs. It meets 600 MHz with no failing
endpoint and its worst output, ``in_ready_o``, has 115.5 ps. Its worst path
is now the core's row result through the write unit's beat decision to the
ring beat count (``u_write.ring_group_q``) at 18.7 ps, one of the paths that
the fixes left. The count adds the beat flag after the first-row select, and
adding to the count's flop value and letting the flag select would shorten
it. That change was not made.

nsp_fdmt_far met 600 MHz with the pair buffer but fell below the 100 ps
target. Its worst path ran from the merge's lag through the new beat count
of level-2 items, which added a parity add and a halving after the add and
shift of the sample count, and through the segment compare to the load
queue. The fix in *Timing fixes* folds the two adds into one, and the run on
that RTL meets the target. Its worst path now runs in the history fetch,
from the registered segment (``u_merge.u_history_reads.segment_q``) through
the shift and add of the group base to ``prepared_base_q``. The walk's path
to the load queue passes with 192.5 ps. The worst output is ``error_o``,
which leaves through the select between the pair buffer's and the stage
buffer's error events in ``nsp_fdmt_far.sv``. It meets the unit output
budget but not the 100 ps target. Since the stage buffer's events carry
spans, ``error_span_o`` leaves through the same select and was the worst
output (51.9 ps). The output register in *Timing fixes* now sends the event
from flops, and no run has been made on that RTL.

.. list-table:: Worst output port under the unit budgets, reduced build
   :header-rows: 1
   :widths: 18 42 20 20

   * - Unit
     - Output
     - Slack (ps)
     - RTL
   * - nsp_ladder
     - ``in_ready_o``
     - 224.7
     - Before the grain buffer
   * - nsp_ladder
     - ``error_o``
     - 49.9
     - Current, with the grain buffer
   * - nsp_cand
     - ``mem_req_valid_o``
     - 330.3
     - Current
   * - nsp_ingest
     - ``beam_query_o``
     - 257.8
     - Current
   * - nsp_mem
     - ``write_ready_o``
     - 126.7
     - Before the ring's share of one beat every 256 cycles
   * - nsp_cluster
     - ``hit_ready_o``
     - 196.0
     - Before the progress events and the progress reset at a flush item
   * - nsp_cluster
     - ``hit_ready_o``
     - 125.5
     - Current
   * - nsp_ctrl
     - ``mask_data_o``
     - 148.1
     - Before the settle spans and the commit checks of the near history
       and record share
   * - nsp_fdmt_far
     - ``error_span_o``
     - 51.9
     - Before the error output register
   * - nsp_fdmt_far_items
     - ``in_ready_o``
     - 218.2
     - Current
   * - nsp_boxcar
     - ``in_ready_o``
     - 115.2
     - After the noise update and the settle spans, before the write unit's
       two fixes
   * - nsp_rfi
     - ``error_o``
     - 152.5
     - Before the overlapped collection and the settle span
   * - nsp_fdmt_near
     - ``out_data_o``
     - 122.5
     - Before the history was sized for the full modes

Control, far and RFI rounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

nsp_ctrl, nsp_fdmt_far and nsp_rfi aim at 100 ps of setup slack inside the
unit, and every output must meet the unit output budget. Each row below is a
``make synth SYNTH_TOP=<unit>`` run of the reduced build on the RTL named in
its row, and the changes are those of *Timing fixes*. The first row of each
unit is the run on the RTL before these rounds.

.. list-table:: Rounds of nsp_ctrl, nsp_fdmt_far and nsp_rfi, reduced build
   :header-rows: 1
   :widths: 13 33 12 12 10 12 8

   * - Unit
     - RTL
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
     - Worst output slack (ps)
     - Failing outputs
   * - nsp_ctrl
     - Before the rounds
     - 36,825
     - -161.1
     - 5
     - -503.2
     - 2
   * - nsp_ctrl
     - Registered grain, error port skid buffer, registered ring clear
     - 36,917
     - 37.4
     - 0
     - 116.5
     - 0
   * - nsp_ctrl
     - Also the registered scrub popcount and the log store's two compares
     - 37,029
     - 108.4
     - 0
     - 148.1
     - 0
   * - nsp_ctrl
     - Also the fault unit's forward flags
     - 37,012
     - 80.4
     - 0
     - 95.6
     - 0
   * - nsp_ctrl
     - Also the delayed closed flag, the host side of the plan ports formed
       from flops and the epoch port copy
     - 37,009
     - 109.3
     - 0
     - 148.1
     - 0
   * - nsp_ctrl
     - Also the age bounds of the error log entries and the retired grain,
       and the per-beam flag of the fault count
     - 37,039
     - 126.0
     - 0
     - 148.1
     - 0
   * - nsp_ctrl
     - Also entries far ahead of the retired grain left open (current)
     - 37,003
     - 110.5
     - 0
     - 148.1
     - 0
   * - nsp_fdmt_far
     - Before the rounds
     - 95,694
     - 31.9
     - 0
     - -433.0
     - 92
   * - nsp_fdmt_far
     - Registered beat indices, later count compare, plan read flag
     - 96,088
     - 76.2
     - 0
     - -425.7
     - 81
   * - nsp_fdmt_far
     - Also the input skid buffer and the registered history beat
     - 97,045
     - 150.6
     - 0
     - -172.3
     - 80
   * - nsp_fdmt_far
     - Also the request skid buffer and the plan request register
     - 97,123
     - 197.3
     - 0
     - 124.7
     - 0
   * - nsp_fdmt_far
     - Also the item sums of the saturation counts
     - 97,263
     - 226.2
     - 0
     - 123.3
     - 0
   * - nsp_fdmt_far
     - Also the level-2 pair buffer
     - 124,593
     - 22.4
     - 0
     - 79.2
     - 0
   * - nsp_fdmt_far
     - Also the walk's beat count in one add and one shift
     - 124,624
     - 144.0
     - 0
     - 79.2
     - 0
   * - nsp_fdmt_far
     - Also the spans of stage-buffer and pair-buffer words (current)
     - 124,785
     - 155.2
     - 0
     - 51.9
     - 0
   * - nsp_rfi
     - Before the rounds
     - 89,195
     - 34.1
     - 0
     - -56.0
     - 1
   * - nsp_rfi
     - Registered drain word, one-hot grain select, registered mask read
     - 89,653
     - 47.0
     - 0
     - 57.0
     - 0
   * - nsp_rfi
     - Also the registered reciprocal counts, the mantissa copies and the
       registered end of initialization
     - 90,285
     - 65.4
     - 0
     - 123.8
     - 0
   * - nsp_rfi
     - Also the mantissa copies told apart by polarity (current)
     - 90,371
     - 79.9
     - 0
     - 152.5
     - 0

nsp_ctrl meets the target in the reduced build. Its third round was made for the full build
(see *Full build*), and the reduced run with only the fault unit's forward
flags fell to 80.4 ps, although none of its changed paths was near that.
Synthesis had rebuilt the engine's plan read differently, and the path from
``plan_read_i`` through the bank compare, the port select of the plan RAM
wrappers and their check-bit encoders to the write-data pins of the plan
macros was the worst. The epoch port ``epoch_o`` missed the target by 4.4 ps
behind the fanout of the epoch. After the fixes of the last round, the worst
path again starts at the input ``issue_i`` and runs through the epoch busy
flags to the largest live base sweep (``far_delay_log2_q``), so it carries the
input's delay of 30% of the cycle. Every path that starts at a flop has at
least 148.1 ps, the closest being the one to ``mask_data_o``.

The engines' plan read takes at most 70% of the cycle in nsp_ctrl, so the
far engine and the plan arbiter of ``nsp_top`` keep their 30% of the cycle
for it. In the current run of ``make synth SYNTH_TOP=nsp_ctrl``, a report of the paths from
``plan_read_i`` on its buffered netlist (``report_checks -from`` in OpenSTA,
with the constraints of the run) gives 338.2 ps to spare, the closest ending
at a write-back slot of a plan RAM wrapper, and 368.9 ps at the write-data
pins of the plan macros. The same report on the current run of ``make synth
SYNTH_BUILD=full SYNTH_TOP=nsp_ctrl`` gives 280.0 ps, the closest ending at
the grant register of the plan's scrub walk.

nsp_fdmt_far met the target inside and at every output after its third
round, and the figures of that run follow here. The pair buffer's run is
described under *Units of the reduced build*. The second round ended the
failure of ``in_ready_o`` (-425.7 ps) and
the path from the sequencer's state through the beat address adds to the
write queue's macro pins (76.2 ps). It left ``req_o`` 172.3 ps short of the
unit output budget, on the path from the history fetch's piece register
(``u_merge.u_history_reads.fetch_piece_q``) through the credit compare and
the select between reads and writes in the port, and the ten worst of its 80
failing output bits were all bits of ``req_o``. The third round puts the
request in a skid buffer at the port, so ``req_o`` and ``req_valid_o`` leave
from registers. It also gives the two plan readers one request register, so
``plan_read_o`` leaves from flops instead of through the select between the
readers, which helps the plan read path inside ``nsp_top``, where the plan
arbiter of the top level lies between the far engine and nsp_ctrl. The worst
path inside was then a buffer chain from the merge's issue register
(``u_merge.issue_q``) to its sums (``u_merge.sum_q``). The worst output is
``in_ready_o``, whose skid flag reaches the port through the buffering of its
fanout. The saturation count fix of the full build (see *Timing fixes*)
followed, and on that RTL the worst path inside runs from the merge's lag
register (``u_merge.lag_q``) to the write pointer of its use queue. That run
took 8 minutes.

nsp_rfi had two rounds and still misses the target by 20.1 ps, although it
meets 600 MHz and every output budget. Its run before the rounds met 600 MHz
with 34.1 ps, and ``mask_read_o`` missed its budget by 56.0 ps. The first
round registered the drain's buffer word, the collector's grain select and
the mask read, and a second run on that RTL gave the same figures as the
first. The second round registered the reciprocal count ahead of each of the
lane's three multiplies by it, copied the sigma mantissa into one register
per pair of samples and registered the end of initialization ahead of
``in_ready_o``. It raised the worst slack by 18.4 ps and the worst output by
66.8 ps, and the paths that it changed now pass by 76.9 ps or more. Each
stage that the lane gains adds one cycle to the collection of a channel
group's grain.

That run kept the mantissa copies apart with a keep attribute. The attribute
also kept Yosys from merging the two halves of the miter of mutant row 10,
whose proof then ran out of time, so the copies now differ in polarity and
reset value instead. The run on that RTL (current) has a worst slack of
79.9 ps, and only its worst path is under 100 ps. It runs from the
collector's grain (``u_collect.grain_q``) through the grain add and the
prime-start compare to ``u_collect.prime_clear_q``. The next is the shared
reciprocal unit's multiply at 112.6 ps, which neither change touched and
which passed by 65.4 ps in the run before, so paths move by tens of
picoseconds between runs of nearly the same RTL.

In the run before it, three groups of paths were under 100 ps. The worst runs inside the shared
reciprocal unit, from its seed (``u_collect.u_lane.u_recip.y0_q``) through
the 16 x 16 multiply to ``product_q`` (65.4 ps). The round did not touch it,
and it passed by 105.3 ps in the run before. The next runs from the
collector's grain (``u_collect.grain_q``) through the grain add and the
prime-start compare to ``u_collect.prime_clear_q`` (68.4 ps), also untouched
and not among the ten worst before. The third is the multiply of the used deviation sum
by its registered reciprocal count (``u_collect.u_lane.update_spread_high_q``,
76.9 ps), and the seed spread's multiply follows at 90.7 ps. In every one of
them ABC maps the final add as a ripple chain, because before buffering the
path looks short against its delay target of 70% of the period. Forming the
grain index a stage ahead of its compare, and splitting the reciprocal count
into three pieces, would shorten the collector and lane paths. The reciprocal
unit also serves the zero-DM divider and the boxcar's noise update, so its
multiply is left to a change of that unit.

Timing fixes
~~~~~~~~~~~~

The paths below failed at 600 MHz, or passed with less than 100 ps of
slack, and were fixed in the RTL. The clock is unchanged, and no timing
exception was added. Where a path was timed on both builds, the slack before
is the worse of the two. The hit ready of nsp_cluster, the beam query of
nsp_ingest and the memory request of nsp_fdmt_far failed only under the unit
output budget of *Constraints*.
Six paths in four units failed at 600 MHz and were fixed in the RTL, and so
were the three failing paths and the closest path of nsp_ctrl after its error
log rework. The twenty-two rows after them bring nsp_ctrl, nsp_fdmt_far and
nsp_rfi toward 100 ps of setup slack, and their slack before comes from the
runs in *Control, far and RFI rounds* and, for nsp_ctrl, from its runs in
*Full build*. The next three rows fix the closest paths of nsp_fdmt_near and
nsp_fdmt_far on the full build, whose slack before comes from *Full build*.
The last three rows fix the closest paths of nsp_boxcar and the worst output
of nsp_fdmt_far in the reduced build, whose slack before comes from *Units of
the reduced build*. No synthesis run was made on their RTL, so their effect
is not measured.

.. list-table:: Paths fixed in the RTL
   :header-rows: 1
   :widths: 15 35 15 35

   * - Unit
     - Failing path
     - Slack before (ps)
     - Change
   * - nsp_mem
     - ``init_busy_i`` through the weighted round-robin grant and the request
       select to the first beam-times-stride partial-product add
       (``u_request.pair_q``)
     - -208.8
     - The granted request is registered before the partial products. The
       region start and end are formed side by side from a registered base
       plus stride, so the issue pipeline keeps its six stages.
   * - nsp_cand
     - ``mem_write_ready_i`` through the ring's issue handshake to the
       descriptor sequence number (``u_ring.seq_q``)
     - -164.6
     - The sequence number steps a cycle after each new slot. ABC, which sees
       no port delays, had folded the late issue enable into the increment's
       carry chain. The candidate queue also registers the lost counts that
       the ring returns and forms its lost-count sums before the late drop
       and take selects, which had become the next failing path.
   * - nsp_rfi
     - ``config_i`` through the epoch select and the shift clamp to the mean
       and spread steps of the cleaning lane (``u_collect.u_lane.spread_step_q``)
     - -96.3
     - The lane registers its configuration. The settings change only between
       channel groups, after the lane's pipeline has drained.
   * - nsp_fdmt_far
     - ``in_data_i`` through the subband compare with ``block_q``, the input
       handshake and the stage-buffer request to the scrub grant
       (``scrub_answer_o``) and to the write-data pins of the stage-buffer
       macros
     - -340.4
     - The stage-buffer write (enable, buffer, bank, address and row) and the
       merge reads are registered before the RAM wrappers, so the check-bit
       encoders, the macro pins and the scrub grant start at a flop. Reads and
       writes move by the same cycle and keep their order, and an assertion
       checks that no read meets a write to its buffer.
   * - nsp_fdmt_far
     - ``stage_q`` through the plan index arithmetic to ``plan_read_o``
     - -89.4
     - The plan index is registered in its own derive step, one cycle before
       the plan read.
   * - nsp_cand
     - ``config_i`` through the select by the event's epoch to the dump
       start subtract of the trigger unit (``u_trigger.p2_record_q``)
     - -21.9
     - The trigger unit registers the hold-off and dump settings of the
       event's epoch as it takes the event, so its adds and the subtract start
       at flops.
   * - nsp_rfi
     - ``u_collect.grain_q`` through the grain add and the prime-start
       compare to the lane's state select (``u_collect.u_lane.carry_q``)
     - -30.2
     - The collector registers the prime-start match a cycle after it takes
       the grain. The lanes are fed only after the state read, several
       cycles later.
   * - nsp_rfi
     - ``scrub_req_i`` through the scrub walk and the grant of the RAM
       wrappers to ``scrub_answer_o``
     - -136.4
     - The scrub answer is registered at the unit's edge, and the walk's
       request is masked in the cycle of a registered grant, so nsp_ctrl
       still sees one grant per request. Ingest, nsp_ladder and nsp_cluster
       register their answers the same way.
   * - nsp_cluster
     - ``u_match.target_q`` through its fanout to every slot's box, the
       target select and the merge to ``u_table.clusters_q``
     - 1.6
     - A second, inverted copy of the target selects the target's box, and
       the first steers the updates, so each copy drives half of the loads.
       The copy is inverted so that synthesis does not merge the two.
   * - nsp_cluster
     - ``u_match.pending_q`` through the lowest-pending select and its fanout
       to every slot's box, the source select and the merge to
       ``u_table.clusters_q``
     - 56.8
     - The match stage registers the lowest pending slot as the next fold
       source with each advance and fold, with an inverted copy for the box
       select, like the target.
   * - nsp_cluster
     - ``u_match.pending_q`` through the table's advance and the hit
       conversion to ``hit_ready_o``
     - -371.5
     - Hits enter through a skid buffer, so the ready to the boxcar leaves
       from a register. The settings of each header's epoch travel with it.
   * - nsp_mem
     - ``u_request.data_base_q`` through the region end add to
       ``u_request.base_end_q``, and the adds of the beam-times-stride
       partial products (``u_request.quad_q``)
     - 6.7
     - Every wide add of the region check is split over two stages, low half
       first. The partial products and the region base are first summed
       without carries, so the region bounds finish in the same stage as
       the request's address, and the compares take the last two stages.
       The issue pipeline keeps its six stages.
   * - nsp_ingest
     - ``u_release.tile_q`` through the span's first grain to
       ``beam_query_o``
     - 5.9
     - The span's first grain is registered when the tile is taken.
   * - nsp_ctrl
     - ``grain_i`` through the decrement and the compare of the idle retired
       grain to ``u_retire.retire_grain_q``
     - -435.6
     - The candidate for the idle retired grain, from ingest's oldest held
       item or its grain counter, is registered before the compare. The
       retired grain only moves a cycle later.
   * - nsp_ctrl
     - ``error_i`` through the held-event select and the span widening to the
       span end and span limit adds of the log store (``u_log.u_store.in_q``)
     - -25.6
     - The store registers the event with its span and forms the span end and
       span limit in the next stage.
   * - nsp_ctrl
     - The log store's forward select through the entry compare and the push
       decision to ``u_log.u_store.w_q``
     - 2.6
     - The older writes and the read entry are selected a stage early, so the
       decision stage selects only between that and the latest update.
   * - nsp_ctrl
     - ``grain_i`` into the decrement of the idle retired grain
       (``u_retire.idle_grain_q``)
     - -161.1
     - Ingest's grain is registered before the decrement. The grain only
       counts up, so a grain a cycle old can only hold the retired grain
       back.
   * - nsp_ctrl
     - ``issue_i`` and ``error_i`` through the fault unit's ready and the
       jump check to ``error_ready_o``
     - -503.2
     - Events pass straight through while a skid buffer behind the port is
       empty and wait in it otherwise, so ``error_ready_o`` leaves from a
       register. An event that nothing holds up keeps its cycle.
   * - nsp_ctrl
     - The APB address register through the register decode to
       ``ring_clear_o``
     - -246.9
     - The ring clear is registered and leaves a cycle after the write.
   * - nsp_ctrl
     - The scrub grants (``u_scrub.granted_q``) through their popcount and
       the add to the scrubbed word count (``u_scrub.words_q``)
     - 37.4
     - The popcount is registered before the add.
   * - nsp_ctrl
     - The log store's forward flag (``u_log.u_store.forward_q``) through
       the entry select, the grain compares and the push decision to
       ``u_log.u_store.w_q``
     - 95.7
     - The compares are made for both candidates, the latest update and the
       older write or read entry, and the forward flag selects their
       outcomes.
   * - nsp_ctrl
     - The fault unit's second stage (``u_fault.s2_q``) through the beam
       compares of the forwarding from the three later stages, the record
       select and the stall compare to the stall event
       (``u_fault.stall_event_o``), full build
     - 87.2
     - The beam is compared a stage early with the requests that will be
       ahead of it, and the outcomes are registered as three forward flags,
       so the decision stage selects the record from flops. The flag of the
       stage just ahead also marks the quarantine or rejoin that is on its
       way to the beam flags.
   * - nsp_ctrl
     - The log store's retired grain (``u_log.u_store.retire_before_q``)
       through the scan's push decision and its fanout to the 8,194 closed
       flags (``u_log.u_store.closed_q``), full build
     - 116.5
     - The flag is set a cycle after the push, from a registered key. Both
       reads of the flags take the pending set, and no write-back of the key
       can meet it, because the scan pushes no key that the event pipeline
       holds.
   * - nsp_ctrl
     - ``plan_read_i`` through the bank compare, the port select of the plan
       RAM wrappers and the check-bit encoders to the write-data pins of the
       plan macros
     - 80.4
     - The host's side of each bank port is formed from flops, and the
       engine read only gates it. The read data returns with the same
       latency.
   * - nsp_ctrl
     - The epoch register (``u_epoch.epoch_q``) through its fanout to
       ``epoch_o``
     - 95.6
     - The port leaves from a copy of the epoch, kept inverted so that
       synthesis does not merge it with the epoch.
   * - nsp_fdmt_far
     - The head of the far merge's row queue through the beat index and its
       fanout to the history beat pick into ``u_merge.issue_q``
     - 31.9
     - The beat indices, the load buffer and the row's position are
       registered at the issue, and the pick follows a cycle later from
       those flops. The count compare of the count rule moves one stage
       further. The fetch frees a load buffer no earlier than the first row
       of the next segment and refills it a cycle after that, so the buffer
       is intact when the pick reads it. The rate and the beats per item are
       unchanged (see *Far engine* in *Transform*).
   * - nsp_fdmt_far
     - The sequencer's state through the plan reader's run condition and
       the select between the two plan readers to ``plan_read_o``
     - -433.0
     - Each plan reader keeps its read request in a flop of its own, so
       ``plan_read_o`` leaves from flops through the select between the two
       readers.
   * - nsp_fdmt_far
     - ``in_data_i`` through the block compare and the input handshake to
       ``in_ready_o``
     - -425.7
     - The input passes through a skid buffer, so ``in_ready_o`` leaves from
       a register and the block compare starts at a flop.
   * - nsp_fdmt_far
     - The sequencer's state through the history target, the variable shift
       and the two adds of the beat address to the write-data pins of the
       write queue's macros (``u_port.u_write_queue``)
     - 76.2
     - Each history beat is registered in a skid buffer before the queue.
   * - nsp_fdmt_far
     - The history fetch's piece register through the credit compare and the
       select between reads and writes to ``req_o`` and ``req_valid_o``
     - -172.3
     - The selected request passes through a skid buffer at the port, which
       holds it for ``req_ready_i`` and still takes one request a cycle. A
       write beat enters the data queue as its request enters the skid buffer
       and leaves only after the port has taken the request, so no beat
       reaches nsp_mem ahead of its request.
   * - nsp_rfi
     - The row register of a span buffer wrapper through the word select and
       the SECDED decode to the drain's poison flag (``u_drain.poison_q``)
     - 34.1
     - The drain registers the buffer word before it decodes it, one more
       stage in its read pipeline.
   * - nsp_rfi
     - The collector's grain (``u_collect.grain_q``) through its fanout to
       the zero-DM sum select and the add into ``u_collect.sum_q``
     - 55.1
     - Each grain's sums are added under a one-hot grain select of their
       own.
   * - nsp_rfi
     - The collector's phase through the state RAM grant to
       ``mask_read_o``
     - -56.0
     - The mask read is registered. Its answer is awaited on its own, so
       the extra cycle only delays the feed when the mask answers last.
   * - nsp_rfi
     - The lane's present count (``u_collect.u_lane.present_count_q``)
       through the reciprocal count table to the multiply of the seed spread
       (``u_collect.u_lane.seed_spread_high_q``)
     - 47.0
     - The reciprocal count is looked up a stage early and registered
       beside the sum that it multiplies. The lane keeps its latency.
   * - nsp_rfi
     - The used count (``u_collect.u_lane.used_count_2_q``) through the
       reciprocal count table to the multiplies of the update
       (``u_collect.u_lane.update_spread_high_q``)
     - 73.4
     - As for the seed spread, and likewise for the seed mean.
   * - nsp_rfi
     - The reciprocal's mantissa (``u_collect.u_lane.u_recip.mant_q``)
       through a chain of nine buffers to the sixteen multiplies of the
       scaling stage (``u_collect.u_lane.scaled_high_q``)
     - 58.7
     - The mantissa is copied into one register per pair of samples. The
       copies differ in polarity and reset value, so synthesis keeps all
       four. The lane gains one stage.
   * - nsp_rfi
     - The done flags of the RAM initialization walks through their AND to
       ``in_ready_o``
     - 57.0
     - The end of initialization is registered. It rises a cycle after the
       last walk finishes and falls in the cycle after ``init_i``, as the
       walks' own flags do.
   * - nsp_fdmt_far
     - The merge's lag (``u_merge.lag_q``) through the beat count of the
       level-2 pair buffer and the segment compare to the load queue
       (``u_merge.u_use``)
     - 22.4
     - The walk counts level-2 items back in beats with one add and one
       shift, whose addend and shift are decoded when the merge is taken.
       The result is the same as the add, shift, parity add and halving
       before it.
   * - nsp_fdmt_near
     - ``plan_ready_i`` through the step of the issue position and the
       table index adds to the plan read index (``u_rows.u_plan.index_q``),
       full build
     - -47.9
     - The index that follows an issue is formed from the position's flops
       every cycle, and ``plan_ready_i`` only selects it. The start index is
       the block times 32, because stage 1 starts at the block's first entry.
   * - nsp_fdmt_near
     - The error queue's valid (``u_errors.u_error_fifo``) through the
       source select of the three event queues to ``error_o``, full build
     - 20.7
     - Events leave through a skid buffer, so ``error_o`` and
       ``error_valid_o`` leave from registers. An event reaches the port a
       cycle later.
   * - nsp_fdmt_far
     - The route queue's head (``u_route.u_routes``) through the select of
       the beam's saturation count among 256 beams and its increment to
       ``u_output.saturated_q``, full build
     - 0.0
     - Each item's saturations are added in a register of their own, one for
       each of the two items in flight. A cycle after the item's last final
       row the beam's count is read into a register, and a cycle later the
       sum is added and written back. Items of one beam end far more than two
       cycles apart, and an assertion checks that no read meets a pending
       write of its beam.
   * - nsp_boxcar
     - The head of a write queue (``u_write.gen_queue``) through the burst
       size and the run compare to the run counter (``u_write.run_left_q``)
     - 14.4
     - The burst's cap of 16 beats and the page end is formed from the head's
       address alone, and the run left after the cap is subtracted beside the
       compare with it. The run counter then only selects the result.
   * - nsp_boxcar
     - The core's row result (``u_core.row_q``) through the fanout of its
       level to the entry positions of the beats and to the write-data pins
       of the write queues' macros (``u_write.gen_queue``)
     - 72.7
     - Each beat is registered before its queue, so the macro pins start at a
       flop. The credit level that the boxcar checks before it admits a row
       counts a registered beat, and the burst size counts only the beats in
       the queue. A beat reaches its queue a cycle later.
   * - nsp_fdmt_far
     - The stage buffers' error queue through the bank and scrub select and
       the select between the pair buffer's and the stage buffers' events to
       ``error_o``
     - 79.2
     - The merged event waits in an output register, so ``error_o``,
       ``error_span_o`` and ``error_valid_o`` leave from flops. The stage
       buffers' events keep their priority, and an event reaches nsp_ctrl a
       cycle later.

Near engine
~~~~~~~~~~~

Yosys did not finish nsp_fdmt_near in 40 minutes, because the engine wrote
its two stage-0 channel buffers with the block half and the sample as indices
into the whole array. Each of the 32 lanes then became a write cell across
all 16,384 sample bits, and the optimization passes, whose time grows with the
square of a cell's width, did not finish. Every channel word now has its own
decoded write enable, which is the same logic, and Yosys takes 20 minutes for
the engine, half of them in ABC.

The run on the engine's first netlist was stopped during setup repair, so it
has no figure, but fanout buffering had already shown where it failed. Its
worst paths ran from the head of the locate queue through the issue decision,
the write-queue select, the RAM wrapper's port select and the SECDED encoder
to the write-data and address pins of the history macros. The history now
registers its bank requests, so reads and writes reach the banks one cycle
after the decision. The cost is one more pipeline stage, which the *Near
engine* section of the transform page accounts for.

After this change the engine still failed by 144.7 ps at 3,388 endpoints in
the ``u_near`` unit of a ``make synth`` run (``SYNTH_TOP=nsp_top``, reduced
build). The two groups of paths below were then fixed in the RTL. The rate of the engine on the RTL of this tree is in *Near engine* in
*Transform*.

.. list-table:: Paths of the near engine fixed in the RTL
   :header-rows: 1
   :widths: 20 22 13 45

   * - Start point
     - End point
     - Slack before (ps)
     - Change
   * - ``flight_q`` of the rows in flight
     - ``u_history.queue_count_q``, the bank request flops and the locate
       queue
     - -144.7
     - The history holds the head token in an issue register of its own.
       The stage hazard and the room in the output, error and write queues
       are formed a cycle ahead from flops and registered, for the head that
       stays or for the token that replaces it, so the issue cycle holds
       only the bank choice.
   * - ``u_merge.token4_q``
     - ``u_merge.sum5_q``
     - -144.3
     - The merge forms every row's gather, count and poison selects from the
       window token before the window register, so the stage holds only the
       gathers, the count compare and the adds.

The engine then met 600 MHz with 76.5 ps to spare, short of the target of
100 ps. A second round gave the second
row's dt in the row generator a register of its own, so that its multiply no
longer follows an increment. That run's worst path moved to the plan cache
index at 5.8 ps, so the change was taken back and the committed RTL is the
one of the first run. Synthesis alone moves these paths by tens of
picoseconds between runs, as the unchanged scrub path shows, so a fix must
leave more margin than the target.

.. list-table:: Near engine alone, reduced build (``make synth SYNTH_TOP=nsp_fdmt_near``)
   :header-rows: 1

   * - RTL
     - Area (um2)
     - Worst slack into flops (ps)
     - Worst slack at outputs (ps)
     - Failing endpoints
   * - Both fixes above
     - 608,090
     - 76.5
     - 30.5
     - 0
   * - Both fixes and the dt register
     - 608,102
     - 5.8
     - 7.1
     - 0
   * - Both fixes, the plan index formed from flops and the error skid
       buffer (committed)
     - 608,141
     - 123.7
     - 122.5
     - 0

The first two rows were taken under the earlier constraints, which gave
every port 30% of the cycle outside, and the third under the port budgets of
*Constraints* after the full build's fixes in *Timing fixes*. That run took
18 minutes and meets the target inside the engine and at every output. Its
worst path is still the dt increment and multiply of the row generator, the
plan cache select follows at 125.2 ps, and the worst output is
``out_data_o`` from the output pair select (``output_second_q``). The near
unit test (``make test``) measures the same cycles per item as before the
fixes, and its results stay bit-exact.

The area fell from 715,363 um2 because levels 1 and 2 of the history now
take three quarters of level 0's words, which leaves 160 history macros
where there were 192.

.. list-table:: Closest paths of the near engine
   :header-rows: 1
   :widths: 20 20 15 45

   * - Start point
     - End point
     - Slack (ps)
     - Logic between and proposed fix
   * - Port ``scrub_req_i``
     - Port ``scrub_answer_o[0]``
     - 30.5
     - The scrub walk's request, the RAM wrapper's port select and the grant
       select of the walk, as in the far engine. The path lies in the common
       scrub walk and RAM wrapper.
   * - ``u_rows.dt_q``
     - ``u_rows.product_q``
     - 76.5
     - The increment of the second row's dt and the multiply by the ratio.
       Give that dt a register of its own, together with the fix below.
   * - ``u_rows.stage_q``
     - ``u_rows.merge_q``
     - 5.8 in the second run, over 100 in the first
     - The next merge's stage and subband, the cache index add and the
       buffer tree of the plan cache select. Count the cache indices in
       registers instead. The merges of a block take consecutive entries,
       and from stage 2 on their halves take consecutive pairs.
   * - Port ``scrub_req_i``
     - Pins of the history macros
     - 102.5
     - The scrub walk's request and the RAM wrapper's port select.

On the full build the engine failed at three bits of the plan read index,
on the path from ``plan_ready_i``, and ``error_o`` met its output budget with
little to spare. Both paths are fixed in the RTL (see *Timing fixes*), and
the run is described under *Full build*.

Far engine
~~~~~~~~~~

The far engine meets 600 MHz with the 100 ps margin inside the unit, and
every output meets the unit output budget, after the three rounds in
*Control, far and RFI rounds*. The streaming engine
registers the wrap limit of the history fetch at its address step, which
removed the closest path of the engine before it. Before the rounds the worst
path ran from the merge's row queue through the beat index, whose fanout to
every bit of both load buffers the buffering builds as a chain of about 30
buffers, and through the pick of the two history beats into the issue
register (``u_merge.issue_q``). The count compare of the count rule sat on
the same path.

On the current RTL the merge registers the beat indices at the issue, picks
the beats a cycle later and compares the counts a stage after the pick. The
issue pipeline has the same four stages as the stage buffer read, so the
merge keeps its rate. The far unit test (``make test``) measures the rates of
*Far engine* in *Transform* and the beats per item of the estimator at every
level.

.. list-table:: Closest paths of the far engine after its third round (``make synth SYNTH_TOP=nsp_fdmt_far``)
   :header-rows: 1
   :widths: 25 25 15 35

   * - Start point
     - End point
     - Slack (ps)
     - Logic between
   * - Issue register of the merge (``u_merge.issue_q``)
     - Sums of the merge (``u_merge.sum_q``)
     - 197.3
     - The fanout of one issue bit, which the buffering builds as a chain of
       30 buffers, and the select and add of the sum
   * - Skid flag of the input (``u_in_skid.skid_valid_q``)
     - Port ``in_ready_o``
     - 124.7
     - The buffering of the flag's fanout and the gate with
       ``init_done_o``

Boxcar
~~~~~~

An earlier ``make synth SYNTH_TOP=nsp_boxcar`` run did not finish in 60
minutes. It held 1.34 million generic cells after the technology map, the
optimization after the map ran 21 rounds of about a minute each, and
nsp_boxcar_gather alone did not finish in 30 minutes. Two constructs were
rewritten with the same function, and the gather's output was registered.

* The gather cut each tail entry out of a 448-bit history beat at a bit
  offset computed as the entry number times the entry width of the level.
  Yosys built a 32-bit product and a 448-bit shifter with a 32-bit shift
  amount for every field of every read kind. The write unit placed the
  entries of its beats the same way. Both now decode the level and the entry
  counter and take fixed slices, so each pick is a mux over at most 16
  positions.
* The core chose the tail and ring lane of each width with modulo operators
  on an expression of the item's level, which Yosys maps as dividers. It now
  compares the level with each of the three levels and takes constant lanes.
* The gather handed its row context to the gain unit without a register. It
  now registers the context and the item marker.

The read unit's request path ran in one cycle through the burst clamp of
every read kind, its credit check, the grant, the address select and the
add of the region base, and ``req_o`` left through all of it. It now runs in
three registered stages. The first sizes each kind's next burst to the run,
16 beats and the page, the second checks the burst against the kind's buffer
credit, and the third grants the lowest kind that passes into the request
register. The region base is added to each kind's address when the item's
runs are placed, so the grant only selects. A grant changes the address, run
and credit of its kind, and the first two stages see the change two cycles
later, so the next grant waits two cycles. A read request can therefore
leave every third cycle. At the top size the boxcar needs one read request
per 113, 86 and 97 of its cycles at levels 0, 1 and 2 (from the request
counts of ``make budget``), and ``test_boxcar[sustained_level0]`` still
measures 1.0020 cycles per row-sample (``make test``).

The boxcar's input handshake, its memory request and its error events now
pass through skid buffers, so ``mem_req_o`` and ``error_o`` leave from
registers and ``in_ready_o`` from a register gated by ``init_done_o``. The request register holds a write request for a cycle
or more before the port takes it, and no write beat may reach the port ahead
of its request, so the write unit sends a burst's beats only after the port
has taken the request. The write unit adds the region base to each item's
write runs when it places them, so its requests carry the full address
without an add.

After these changes the boxcar and each of its parts finish ``make synth``
within 20 minutes. The whole boxcar holds about 0.36 million generic cells
after the technology map, a quarter of the earlier count, and Yosys takes
13 minutes for it, of which fine synthesis takes 6 and ABC 5. The time in the
table is the wall-clock time of the whole ``make synth`` run, with buffering
and timing.

.. list-table:: Boxcar and its parts, reduced build
   :header-rows: 1
   :widths: 18 30 11 11 10 10 10

   * - Module
     - Command
     - Time (min)
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
     - Worst output slack (ps)
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - 40.0
     - 178,483
     - -118.4
     - 127
     - 130.6
   * - nsp_boxcar_read
     - ``make synth SYNTH_TOP=nsp_boxcar_read``
     - 2.1
     - 20,839
     - 341.9
     - 0
     - 703.0
   * - nsp_boxcar_gather
     - ``make synth SYNTH_TOP=nsp_boxcar_gather``
     - 1.7
     - 2,596
     - 509.4
     - 0
     - 165.5
   * - nsp_boxcar_core
     - ``make synth SYNTH_TOP=nsp_boxcar_core``
     - 6.4
     - 14,713
     - 114.8
     - 0
     - 465.8
   * - nsp_boxcar_gain
     - ``make synth SYNTH_TOP=nsp_boxcar_gain``
     - 3.0
     - 11,121
     - 185.4
     - 0
     - 564.4
   * - nsp_boxcar_write
     - ``make synth SYNTH_TOP=nsp_boxcar_write``
     - 1.6
     - 6,303
     - -96.9
     - 7
     - 0.4
   * - nsp_boxcar_record
     - ``make synth SYNTH_TOP=nsp_boxcar_record``
     - 1.2
     - 117,327
     - 287.6
     - 0
     - -108.2

The read unit now passes where it failed by 224.1 ps, and its worst path is
the product of the slot and the run length when an item's runs are placed.
Its ``req_o`` leaves from the request register. The gather's worst output is ``beat_pop_o``, which pops the read
unit's beat buffers in the cycle that a row is taken. The worst path of the
core is the multiply of the count reciprocal in the noise update, and that of
the gain unit a multiply of the two roots. The write unit fails alone from
its ``result_i`` port, through the decision to close a beat, to the beat
counters (``tail_group_q``). Inside the boxcar that path starts at the
core's result stage without the port's input delay and passes, so the
figure is an estimate. Its ``req_o`` passes narrowly, because the request
leaves the write unit through the burst size of the queue heads and goes to
the boxcar's request register. The record unit
fails only at ``scrub_answer_o``, the path in the first row of the table
below.

The nsp_boxcar row was taken after the noise update's clip (see *Noise
estimate* in *Search*) was added, under the current constraints, while other
synthesis and simulation runs shared the machine, so Yosys took 28 of its
40 minutes. The clip adds the bound 5 v, a compare of nu with it and a
select before the average's shift, each beside the existing logic of stages
17 to 19, after the count reciprocal's multiply.
The 50 worst paths of the run, the ones that its timing report lists, all
run from the port ``config_i`` to the item queues of the read and gather
units, which passed by 0.4 ps in the earlier run, and every output passes.
The clip is not on those paths. The other
rows of the parts table and the table below come from the earlier run, and
the scrub answer has since been registered. Three groups of paths remained
in that run.

.. list-table:: Closest and failing paths of nsp_boxcar
   :header-rows: 1
   :widths: 22 22 12 44

   * - Start point
     - End point
     - Slack (ps)
     - Logic between and proposed fix
   * - Port ``scrub_req_i``
     - Port ``scrub_answer_o[0]``
     - -97.2
     - The scrub walk's request, the record SRAM's hold-back in cycles with
       a functional access and the grants of every lane of the SECDED RAM
       wrappers. The path runs from port to port, as in nsp_rfi. Register the
       scrub answer, which moves the grant a cycle later for every unit that
       uses the scrub walk.
   * - Port ``config_i``
     - Item queues of the read and gather units (``u_read_items``,
       ``u_gather_items``)
     - 0.4, and -118.4 in the latest run
     - The select of the header's epoch in the configuration and the
       multiply of the beam by the beam stride that gives the item's region
       base. Register the boxcar's fields of every epoch's configuration, as
       nsp_rfi and nsp_cand do, so the path starts at a flop.
   * - Result stage of the core (``u_core.row_q``)
     - Write-data pins of the write queues' macros (``u_write.gen_queue``)
     - 5.3
     - The level of the row result fans out to every entry position of the
       tail and ring beats, and before placement the buffering builds that
       fanout as a chain of 30 buffers. Register the row result in the write
       unit together with the decoded entry position.

Full build
----------

The full build was synthesized unit by unit, smallest unit first, each run
with a 40-minute limit, and nsp_ctrl, nsp_fdmt_far and nsp_fdmt_near
without one.

.. list-table:: Units synthesized alone, full build
   :header-rows: 1
   :widths: 16 28 26 12 10 8

   * - Unit
     - Command
     - RTL
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_cand
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_cand``
     - Current
     - 9,343
     - 114.0
     - 0
   * - nsp_mem
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_mem``
     - Earlier constraints, before the split region adds and the ring's
       share of one beat every 256 cycles
     - 45,658
     - 6.7
     - 0
   * - nsp_mem
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_mem``
     - Current
     - 45,730
     - 194.5
     - 0
   * - nsp_ingest
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ingest``
     - Before scrub finds were reported in full
     - 52,464
     - 144.1
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_cluster``
     - Before times were ordered modulo 2^35
     - 63,598
     - 203.9
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ladder``
     - Before the grain buffer
     - 67,768
     - 117.7
     - 0
   * - nsp_ctrl
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ctrl``
     - Before the log store's closed-flag changes, the commit checks and
       the settle spans
     - 354,936
     - 66.5
     - 0
   * - nsp_fdmt_far
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_fdmt_far``
     - Before the item buffer, the pair buffer and the error output
       register
     - 238,171
     - 124.4
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_rfi``
     - Before the mantissa copies were told apart by polarity, the
       overlapped collection and the settle span
     - 1,433,206
     - 0.9
     - 0
   * - nsp_fdmt_far_items
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_fdmt_far_items``
     - Current
     - 69,624
     - 293.9
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_rfi``
     - Current
     - 1,441,299
     - 21.6
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ladder``
     - Current, with the grain buffer
     - 4,004,518
     - 73.0
     - 0
   * - nsp_fdmt_near
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_fdmt_near``
     - Before the plan index and error output fixes and the history
       sizing
     - 34,549,371
     - -47.9
     - 3

Every row but the first of nsp_mem was taken under the port budgets of
*Constraints*. The second nsp_mem row, on the RTL of this
tree, was taken beside a CI run, and its worst output is ``write_ready_o``
at 126.7 ps. The worst output of nsp_fdmt_far_items on the full build is at
183.7 ps. The full build's nsp_ladder area is almost all macros, 1,182 of
2,048 x 39 for the grain buffer and 8 of 256 x 256, and its worst output,
``error_o`` behind the error wait register, has 39.4 ps, which meets the
unit output budget but not the 100 ps target. The worst path of the full
build's nsp_rfi on the RTL of this tree starts at the input ``config_i`` and
ends at the address pins of a channel-state macro, as in its earlier run.
These four runs on the RTL of this tree ran beside a CI run, one core
each. The reduced nsp_ladder with its grain buffer, taken the same way, has
184.2 ps inside, but its ``error_o`` leaves with 49.9 ps from the error wait
register through the select of the level buffers' and the grain buffer's
events, which meets the unit output budget but not the 100 ps target. The worst output of nsp_ingest is at 270.6 ps. The worst
path of nsp_cluster runs from the inverted copy of the fold source through
the source select and the merge to the cluster table, and its worst output
is ``hit_ready_o`` from the skid buffer at 125.1 ps. The worst path of
nsp_ladder runs from a level-2 buffer read to its error queue, and its worst
output is ``in_ready_o`` at 209.6 ps. The worst path of the full build's
nsp_cand is the increment of the candidate ring's 32-bit sequence number
(``u_ring.seq_q``), as in the reduced build, and its worst output is
``mem_req_valid_o`` at 330.3 ps. The first nsp_mem row
includes the lookups by epoch. The worst path of nsp_mem was
then an add of two partial products of beam times stride
(``u_request.quad_q``), 49 bits wide on the full build.

The nsp_rfi run took 73 minutes.
Its earlier run on the full build had failed at the collector's prime-start
compare (-30.2 ps at 50 endpoints) and at ``scrub_answer_o``, which missed
its output budget by 75.6 ps. Both are registered now. Every output meets
its budget, the closest at 126.9 ps (``error_o``). The unit meets 600 MHz
but misses the target of 100 ps. The 50 worst paths of its report all start
at the input ``config_i`` and run through the select of the item's epoch and
the shift by the channel count that forms the state address, to the
write-back compare of the state RAMs' SECDED wrappers (``writeback_q``,
0.9 ps). The full build has eight macros per state RAM, so the address
reaches more loads than in the reduced build. The collector could register
the state address, whose terms are settled several cycles before the state
read.

The nsp_ctrl row was taken under the port budgets of *Constraints*, and the
run took 63 minutes on the shared machine. It meets 600 MHz but misses the
target of 100 ps by 33.5 ps. Every output meets its budget, the closest
(``mask_data_o``) at 148.1 ps. The worst path starts at the input
``issue_i`` and runs through the epoch busy flags and the chain of compares
that finds the largest live base sweep to ``far_delay_log2_q``. Its RTL did
not change in the third round, and a report of the paths into
``far_delay_log2_q`` (``report_checks`` in OpenSTA) on the netlist of the
run before the round gave 137.5 ps, so synthesis alone moved it. The next
paths run inside the log store, from the registered event
(``u_log.u_store.in_q``) through the span end and span limit adds to
``u_log.u_store.p1_q`` at 110.3 ps, and into the decision stage
(``u_log.u_store.w_q``) at 131.9 ps. A fourth round would find the largest
base sweep of the epochs with items in flight from their counters alone, and
let the epoch of an item being issued join it only in a last compare, which
gives the same maximum with the input one compare from its flop.

The run before the third round, on the RTL of the third nsp_ctrl row of
*Control, far and RFI rounds*, gave 355,995 um2 and 87.2 ps. Its worst path
ran from the fault unit's second stage (``u_fault.s2_q``) through the beam
compares of the forwarding, the record select and the stall compare to the
stall event (``u_fault.stall_event_o``). It is longer than in the reduced
build because the full build compares 8-bit beams and holds 256 beam
records. The next were ``epoch_o`` at 112.5 ps and the log store's closed
flags at 116.5 ps. A report of every endpoint under 200 ps on the current
run's netlist finds none of these three.

The nsp_fdmt_far row was taken under the port budgets of *Constraints*,
after the saturation count fix in *Timing fixes*, and the run took 21
minutes beside a layout run and simulations. The unit meets the target, and
no path needed setup repair after buffering. Every output meets its budget,
the closest being ``in_ready_o`` at 144.8 ps. The worst path runs from the
merge's lag register (``u_merge.lag_q``) to the level of the history fetch
queue (``u_merge.u_fetch.level_q``), and no path to the saturation counts is
among the ten worst. The run before the fix (237,705 um2) took about 80
minutes and ended at 0.0 ps on its 50 worst paths, where the buffering's
setup repair stopped. They ran from the route queue's head through the
select of the beam's saturation count among the 256 beams of the full build
and its increment. The reduced build holds 4 beams, so the path is short
there.

The nsp_fdmt_near row was taken at ``SYNTH_JOBS=1`` on the RTL before the
two near engine fixes in *Timing fixes*, beside a layout run and
simulations, and took 71 minutes. Yosys took 40 of them, 16 in ABC, and left
851,053 cells, of which 10,240 are fakeram7_2048x39 history macros. The
fanout buffering added 369,200 buffers. By samples of their resident size
Yosys held 2.5 GB during ABC and OpenROAD 5.5 GB during buffering. The
three failing endpoints are bits of the plan read index
(``u_rows.u_plan.index_q``), reached from ``plan_ready_i`` through the step
of the issue position and the table index adds. The closest output was
``error_o``, through the select among the three event queues. Of the other
paths, the closest run from ``scrub_req_i`` to the scrub walk's address
(99.8 ps) and from the locate stage's valid flags to the position macros
(126.7 ps).

Not run
-------

The following runs have no figure:

* The whole reduced block on the current RTL. Its last run predates the
  grain buffer, the item buffer, the four root units, the pair buffer, the
  noise update and the third rounds of nsp_fdmt_far, nsp_ctrl and nsp_rfi.
* nsp_boxcar and nsp_fdmt_far alone on the current RTL, with the fixes of
  the last three rows of *Timing fixes*.
* nsp_ingest, nsp_rfi, nsp_fdmt_near, nsp_mem and nsp_ctrl alone on the
  current RTL, in either build, and the parts of nsp_boxcar alone.
* nsp_boxcar and nsp_fdmt_far_items of the full build, every other unit of
  the full build on the current RTL, and the whole full build.

Layout
------

You lay out units with ``make pnr``. It runs the OpenROAD flow scripts as
they are shipped, on the ASAP7 platform, one unit after another, each from
the same flow configuration (``syn/pnr/config.mk``) and the same constraints
(``syn/pnr/constraints.sdc``). The flow reads the RTL with the slang front
end, skips the generic ABC pass and the platform's adder map, as
``make synth`` does, and places the fakeram macros behind the RAM wrappers
with a 2 um halo. It reads the LEF and Liberty views of the macros from the
platform, and the project's behavioral models of the macros are only used in
simulation. The flow optimizes at the slow corner (WC), and the final timing
covers the slow and the fast corner (BC). Every unit is synthesized alone with
the parameters of its package, as with ``make synth SYNTH_TOP=<unit>``.

The whole block has about 1.8 million cells after synthesis even in the
reduced build, so it is laid out unit by unit, and every unit at its reduced
size. ``make pnr`` takes each of the eleven units of ``nsp_top`` in turn. The
reduced build is also the size that the unit tests run at, so a routed netlist
can be simulated with them. The top level's own logic (the reset
synchronizer, the plan arbiter, the error merge and the configuration select)
lies outside every unit and is not laid out.

The flow refuses any array of more than 4,096 bits, so that a large memory
does not end up in flops by mistake. The arrays past that size that are not
behind a RAM wrapper are registers by design: the boxcar core's 16,640-bit
result stage, the near engine's plan cache pair and 16-deep row queue, and a
constant layout table of the boxcar. ``SYNTH_MEMORY_MAX_BITS`` is set to the
largest of them, so any larger array still stops the flow.

Port delays
~~~~~~~~~~~

The clock is 1,667 ps (600 MHz) on ``clk_i``. The layout constraints
(``syn/pnr/constraints.sdc``) read ``syn/ports.tcl``, so every port gets the
maximum delay, input drive and output load of *Constraints* above, and a
unit output that feeds another unit must settle within 30% of the cycle in
layout as in synthesis. Port delays count from the ideal clock edge, so in
layout a register behind an output also spends the unit's clock insertion
delay out of that 30%, and the neighbour's input gains it back. The minimum
delays are set for the hold, removal and output checks.

.. list-table:: Minimum port delays in layout
   :header-rows: 1
   :widths: 30 20 50

   * - Delay
     - Value
     - Reason
   * - Minimum input delay in the flow, nsp_cluster_store
     - 111.6 ps
     - The clock insertion delay at the fast corner, as the sign-off of a
       routed run of the unit with a flow value of 152 ps measured it. The
       neighbour's flops hang on the same clock tree, so their earliest
       launch follows the tree's insertion delay.
   * - Minimum input delay in the flow, nsp_fdmt_far_items
     - 304.6 ps
     - The same, from the unit's clock tree before repair and routing, at
       ``CORE_UTILIZATION=30``
   * - Minimum input delay in the flow, other units
     - 111.6 ps
     - The shortest of the measured insertion delays
   * - Minimum input delay in the sign-off
     - Measured
     - The insertion delay that the sign-off measures at each corner
   * - Minimum output delay
     - -50.0 ps
     - An output must hold for 3% of the period after the edge to cover the
       neighbour's hold time.

The insertion delay is the earliest clock arrival at a register, as
``report_clock_latency`` gives it. The flow repairs both corners against one
set of constraints, so it takes the fast corner's insertion delay, which is
the shorter. At the slow corner that run of nsp_cluster_store measured 180.0
ps, so there the flow repairs input paths for about 68 ps more hold than the
tree needs. Each unit takes the value of its own tree, because the trees
differ by hundreds of picoseconds. The 56 macros of nsp_fdmt_far_items
spread its tree over a die of 275 um a side, and with the 111.6 ps of
nsp_cluster_store its hold repair in clock tree synthesis reached the flow's
buffer limit after 5,253 buffers. The sign-off then sets the minimum input
delay of each corner to the insertion delay that it measures there on the
routed unit. A neighbour's tree can still be shorter than the unit's own, so
hold at the ports between units is only an estimate until the block is laid
out as one.

A unit's ``rst_ni`` has the delays of a unit input, launched by the reset
synchronizer's flop on ``clk_i``, and no timing exception. The flow
therefore buffers and repairs the reset net for recovery and removal at
every asynchronous reset pin, and the sign-off reports both checks at each
corner.

Running the flow
~~~~~~~~~~~~~~~~

``make pnr`` needs ``FLOW_HOME`` to point at the flow scripts. Each run has
its own folder, ``build/pnr/<build>/<unit>``, which holds the flow's
``results``, ``reports`` and ``logs`` folders, ``flow.log`` and
``signoff.log``. Make lays out a unit again only when the RTL, the flow
configuration or the constraints have changed.

After the flow has finished, ``syn/pnr/signoff.tcl`` loads the routed design
with its extracted parasitics. For each corner it measures the clock
insertion delay, sets it as the minimum input delay and writes the worst
setup, hold, recovery and removal slack to ``6_signoff.rpt``, with the number
of signal nets without a wire. Recovery and removal are the checks of the
asynchronous reset pins against the release of ``rst_ni``.
``syn/pnr/report.py`` then prints one row per unit from that report and from
the flow's metrics, among them the total power that the flow's final step
reports. The report fails when a report or a figure is missing, when a line
cannot be parsed, when a check has no path at a corner, and when a unit has
negative setup, hold, recovery or removal slack, a DRC violation left by the
detailed router or an unrouted net. You can print the table again with
``make pnr-report``.

.. list-table:: Make variables of ``make pnr``
   :header-rows: 1
   :widths: 20 35 45

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNITS``
     - Every unit of ``nsp_top``, reduced build
     - Units to lay out, each as module and build
   * - ``PNR_CORES``
     - The machine's cores (``nproc``)
     - Threads of each flow step
   * - ``PNR_LIMIT``
     - ``240m``
     - Wall-clock limit of each flow run

``make pnr`` lays out the units one after another, smallest first, and goes
on to the next unit when one fails. The report then reads every unit and
fails the target when any unit has no finished layout or misses a check. A
unit without a finished layout is named with the first report or figure that
it lacks.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make pnr-check`` simulates a gate-level netlist of nsp_cand (reduced
build) in Icarus Verilog. By default it takes the netlist that the flow's
synthesis writes (``1_2_yosys.v``) and runs only that step of the flow when
the netlist is missing. With
``PNR_CHECK_NETLIST=build/pnr/reduced/nsp_cand/results/asap7/nsp_cand_reduced/base/6_final.v``
it takes the routed netlist of ``make pnr`` instead. The simulation reads the
platform's RVT cell models and its empty physical cells in place from
``FLOW_HOME``, and the project's behavioral models of the macros. Two checks
run.

* Every case of the nsp_cand unit test runs on the netlist, with the same
  testbench and reference model as on the RTL.
* The netlist starts from unknown values with every input held at 0. The
  check first requires that some control output is unknown, so that the start
  state is known to be X. It then asserts ``rst_ni`` for four cycles, releases
  it and requires every control output to be known in each of the 32 cycles
  that follow. The control outputs are the valid and ready signals,
  ``init_done_o``, ``ring_write_index_o``, ``ring_fault_o``,
  ``cand_overflow_o`` and ``error_lost_o``. Data outputs may stay unknown until their valid
  signal is set.

These checks run outside CI, because they need the flow and take several
minutes. ``PNR_CHECK_NETLIST`` takes a path inside the repository, because
the target puts the repository's folder in front of it. To check a netlist
from another folder, copy it into ``build/`` first.

Layout results
~~~~~~~~~~~~~~

The table gives the size of every unit after the flow's synthesis and how far
its layout has come. Each unit other than nsp_cand was run in the flow with
the configuration of ``make pnr``, one unit at a time, up to the step that its
row names, on 2 to 4 threads beside other runs. Only nsp_cand meets every
check. The sizes come from the
flow's synthesis report of each unit on the RTL before its outputs were
retimed, which changes a unit's count by a few hundred cells at most.

.. list-table:: Units of the reduced build in the flow
   :header-rows: 1
   :widths: 20 14 10 56

   * - Unit
     - Standard cells
     - Macros
     - Furthest step and result
   * - nsp_fdmt_far_items
     - 18,879
     - 56
     - Clock tree synthesis at 30% utilization, on the RTL before its outputs left registers. Worst setup slack -407.8 ps at the slow corner, at ``in_ready_o``, and every failing endpoint an output. Its registers see the clock 597.5 ps after the edge
   * - nsp_cand
     - 52,099
     - 0
     - Routed, meets every check (below)
   * - nsp_cluster
     - 71,489
     - 8
     - Detailed routing, not finished, on the RTL of this tree, at 60% utilization with its clock pin at the middle of an edge. The router's first iteration took 54 minutes on 4 threads and left 43,492 violations, at a peak of 21.3 GB. After clock tree synthesis the clock reached registers and macros 275.5 to 380.4 ps after the edge at the slow corner, and the worst setup slack was -67.4 ps at ``init_done_o`` at the slow corner, with 13 output bits failing and every path into a register or macro passing. At 40% with the flow's pin placement the clock took 402.9 to 518.1 ps and the worst output missed by 176.0 ps
   * - nsp_ingest
     - 82,458
     - 96
     - Clock tree synthesis, on the RTL before its outputs left registers. The clock reaches registers and macros 562.0 to 1,248.9 ps after the edge at the slow corner. Worst setup slack -554.2 ps at ``tile_o`` at the slow corner, worst hold slack -520.1 ps at the slow corner and -549.4 ps at the fast corner
   * - nsp_ladder
     - 92,070
     - 252
     - Macro placement, stopped after 1 hour 52 minutes without a result, on a die of 510.5 um a side
   * - nsp_ctrl
     - 129,671
     - 60
     - Clock tree synthesis, on the RTL before its outputs left registers. The clock reaches registers and macros 511.1 to 842.0 ps after the edge at the slow corner. Worst setup slack -685.5 ps at ``plan_data_o`` at the slow corner, worst hold slack -551.1 ps at the slow corner and -384.8 ps at the fast corner
   * - nsp_mem
     - 162,143
     - 108
     - Clock tree synthesis failed, on the RTL before its outputs left registers, on a die of 342.1 um a side. Hold repair found 13,315 endpoints with hold violations and inserted 24,396 buffers without repairing them all, and detailed placement then found no site for 7 of them
   * - nsp_fdmt_far
     - 224,336
     - 75
     - Synthesis only
   * - nsp_fdmt_near
     - 311,843
     - 291
     - Synthesis only
   * - nsp_rfi
     - 312,610
     - 160
     - Synthesis only
   * - nsp_boxcar
     - 332,183
     - 196
     - Synthesis only

Every unit but nsp_cand that reached clock tree synthesis failed there at
its outputs, and the cause is its clock tree. An output must settle within
500 ps of the ideal edge, and a register's clock arrives only after the
unit's insertion delay. nsp_cand's registers fit in a region of 98 um a side
and see their clock after 225 ps at the slow corner. The macros of the other
units spread their registers and macro clock pins over 100 to 500 um, and the
clock tree then takes 380 to 1,250 ps at the slow corner, so even a register
straight at a port misses. nsp_cluster's floorplan takes 60% utilization and
a clock pin at the middle of its bottom edge (``syn/pnr/io.tcl``), which
brought its latest register clock from 518.1 to 380.4 ps. On
nsp_fdmt_far_items the clock reached its registers after 597.5 ps with the
flow's settings, after 589.2 ps with macro clusters of two within 20 um and
balanced levels, and after 597.9 ps without the macros' insertion delay.
Floorplans of it with 40%, 50% or 60% utilization failed in placement, the
first at a clock buffer and the last at three registers that found no site
in the channels between its 56 macros, and the second, with 5 um halos,
because the macros left the cells too little room. The unit budgets do not
credit the receiving unit's own insertion delay, and they stay as they are,
so these units miss until their trees shrink.

Detailed routing takes more memory than any other step. The complete run of
nsp_cand below peaked at 16.4 GB, and a second run of it beside other jobs was
ended by the kernel at 13.3 GB, at 40% of its first iteration, when the
machine ran out of memory. nsp_cluster's router reached 21.3 GB in its first
iteration, near all of the machine's 24 GB. Units larger than nsp_cluster
have not reached the router on this machine.

nsp_cand was laid out with
``make pnr PNR_UNITS=nsp_cand:reduced PNR_CORES=3 PNR_LIMIT=180m`` on the RTL
of this tree, with the constraints of *Port delays*, beside a few unit and
top-level simulations and no other layout. Since that run only the flow's
limit on register arrays has changed in the flow configuration, and no array
of nsp_cand comes near it. The flow took 89 minutes. Global
routing took 9 minutes, and the detailed router took 60 minutes at a peak of
16.4 GB and closed its last violations in its fourth iteration. The table
gives the report of ``syn/pnr/report.py``.

.. list-table:: nsp_cand, routed (``make pnr``, reduced build)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Clock insertion delay, measured
     - 225.5 ps
     - 135.9 ps
   * - Worst setup slack
     - 27.0 ps
     - 238.4 ps
   * - Worst hold slack
     - 46.2 ps
     - 19.9 ps
   * - Worst recovery slack
     - 772.8 ps
     - 1,005.4 ps
   * - Worst removal slack
     - 255.6 ps
     - 114.6 ps

It has 58,838 cells and no macro on 8,104.6 um2 at 43.9% utilization, no
DRC violation and none of its 56,643 signal nets unrouted, and the flow's
final step reports 23.53 mW. The worst setup path leaves the candidate
ring's issue register through two gates and the output buffer to
``mem_write_valid_o``. Its clock arrives 242.2 ps after the edge, and the
output must settle within 30% of the cycle counted from the ideal edge, so
the path meets its budget by 27.0 ps. The trigger unit drives
``trigger_ready_o`` from a flop, because a run on the RTL before that change,
where the ready left through an inverter, an AND of four inputs and two
buffers, missed setup there by 6.7 ps at the slow corner.

The gate-level checks below ran on the netlists of the RTL of this tree,
named with ``PNR_CHECK_NETLIST``. The routed netlist is simulated without
delays, so the checks cover its logic after the flow's buffering, resizing and
repair, not its timing. Each run took 4 to 7 minutes.

.. list-table:: Gate-level checks (``make pnr-check``)
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Synthesized netlist (``1_2_yosys.v``, 52,099 cells)
     - Routed netlist (``6_final.v``)
   * - Control outputs unknown before reset
     - 11 of 11
     - 11 of 11
   * - Control outputs known in the 32 cycles after reset
     - 11 of 11, passed
     - 11 of 11, passed
   * - nsp_cand unit cases on the netlist
     - 22 of 22 passed
     - 22 of 22 passed

