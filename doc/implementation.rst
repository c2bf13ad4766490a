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

Make rebuilds a unit's netlist only when the unit's own folder in ``rtl/``,
the packages, the common RTL, ``syn/synth.tcl`` or the constraints have
changed, and its buffering and timing only when the netlist or their script
has changed. Each step of a unit can also be made alone, for example
``make build/synth/reduced/nsp_top/u_near/summary.txt``.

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

The constraints are in ``syn/constraints.sdc``. Every port faces a registered
neighbour on the same die, so 30% of the cycle is left outside the block and
70% inside.

.. list-table:: Timing constraints
   :header-rows: 1
   :widths: 35 65

   * - Constraint
     - Value
   * - Clock ``clk_i``
     - 1,667 ps (600 MHz), ideal
   * - Input delay, every input but ``clk_i``
     - 30% of the period
   * - Output delay, every output
     - 30% of the period
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF
   * - ``rst_ni``
     - False path, because it only reaches the reset synchronizer

Only data pins are timed. Recovery and removal checks are off, because the
reset tree is built in layout. The netlist has no wires yet and the clock is
ideal, so wires and clock skew will take slack away in layout. The fakeram
Liberty files describe the macros at the typical corner only, so macro paths
mix a typical macro with slow-corner cells.

When you synthesize a unit alone, its ports get the same 30% budget. A unit
takes its sizes from the packages, so its logic is the same as inside
``nsp_top``, but a path that starts or ends at a unit port is only an
estimate until the whole block is timed.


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

The whole reduced block has no figure yet. A ``make synth`` run
(``SYNTH_TOP=nsp_top``, reduced build, ``SYNTH_JOBS=2``) was started with a
100-minute limit and stopped after 31 minutes, because its nsp_boxcar unit was
still in the generic optimization of fine synthesis and the run could not end
before the results were due. By then nsp_fdmt_near and nsp_fdmt_far had been
synthesized and nsp_rfi had been timed.

The nsp_rfi unit of that run fails by 15.4 ps at 49 endpoints, on the
collector path from ``grain_q`` to the lane's ``carry_q`` that the unit's row
below passes narrowly. Its output ``scrub_answer_o`` fails by 136.4 ps from the
input ``scrub_req_i``, a path through the patrol scrub walk that only the
whole block times with its real neighbour.

Units of the reduced build
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Units synthesized alone, reduced build
   :header-rows: 1
   :widths: 18 37 15 15 15

   * - Unit
     - Command
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_ingest
     - ``make synth SYNTH_TOP=nsp_ingest``
     - 44,193
     - 254.7
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_TOP=nsp_rfi``
     - 88,290
     - 1.1
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_TOP=nsp_ladder``
     - 10,224
     - 249.7
     - 0
   * - nsp_fdmt_near
     - ``make synth``, unit ``u_near``
     - 715,363
     - -144.7
     - 3,388
   * - nsp_fdmt_far
     - ``make synth SYNTH_TOP=nsp_fdmt_far``
     - 94,589
     - 3.1
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_TOP=nsp_cluster``
     - 11,959
     - 0.5
     - 0
   * - nsp_cand
     - ``make synth SYNTH_TOP=nsp_cand``
     - 6,651
     - 139.1
     - 0
   * - nsp_mem
     - ``make synth SYNTH_TOP=nsp_mem``
     - 44,009
     - 32.0
     - 0
   * - nsp_ctrl
     - ``make synth SYNTH_TOP=nsp_ctrl``
     - 30,254
     - 5.9
     - 0
   * - nsp_boxcar
     - ``make synth SYNTH_TOP=nsp_boxcar``
     - Not finished
     - 
     - 

The nsp_mem, nsp_cand, nsp_rfi, nsp_ctrl, nsp_fdmt_near, nsp_fdmt_far and
nsp_boxcar rows were taken on the current RTL, the nsp_fdmt_near row as
described under *Near engine* below. The nsp_mem and nsp_cand rows include
their lookups of the configuration by epoch. nsp_ctrl met 600 MHz after its
open-entry store moved to a key-indexed SRAM and its scrub word count took the
grants a cycle late. The nsp_ingest, nsp_ladder and nsp_cluster rows were
taken before the RAM wrappers took over the scrub walk and were not run
again. The boxcar run is described under *Boxcar* below.
The nsp_rfi figure before its fix comes from the netlist of an earlier
``make synth SYNTH_TOP=nsp_rfi`` run whose 40-minute limit ended during setup
repair. Its buffering and timing were then run on that netlist with the two
commands of the ``synth`` recipe.

Timing fixes
~~~~~~~~~~~~

Six paths in four units failed at 600 MHz and were fixed in the RTL. The
clock and the port budgets are unchanged, and no timing exception was added.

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

After this change the engine still fails, as its row in the table above
shows, while its outputs meet timing. The row comes from the ``u_near`` unit
of a ``make synth`` run (``SYNTH_TOP=nsp_top``, reduced build), whose folder was
finished with ``make build/synth/reduced/nsp_top/u_near/summary.txt`` after
the whole-block run had been stopped. The unit's logic and constraints are
the same as with ``SYNTH_TOP=nsp_fdmt_near``. Two groups of paths remain, and
neither has been changed yet.

.. list-table:: Failing paths of the near engine
   :header-rows: 1
   :widths: 20 25 15 40

   * - Start point
     - End point
     - Slack (ps)
     - Logic between and proposed fix
   * - ``flight_q`` of the rows in flight
     - ``u_history.queue_count_q``, the bank request flops and the locate
       queue
     - -144.7
     - The stage hazard compare of the head token, the start check of the
       history, the bank choice of its three reads and of two queued writes,
       and the queue pop. Compare the rows in flight with the token behind
       the head one cycle early and register the result, so the issue cycle
       holds only the bank choice.
   * - ``u_merge.token4_q``
     - ``u_merge.sum5_q``
     - -144.3
     - The lag and slot arithmetic of each row, the gather of the high half
       from the window and the add to the low half. Form the lags and slot
       selects from the window token before it is registered, so the stage
       holds only the gather and the add.

The far engine meets 600 MHz. Before the fixes above, ``make synth
SYNTH_TOP=nsp_fdmt_far`` gave 1,536 failing endpoints and 5 failing output
ports. Its closest paths after the fixes are listed below. Register the wrap
limit of the history fetch at its address step before layout, because wires
and clock skew will take more than the slack of the first path.

.. list-table:: Closest paths of the far engine (``make synth SYNTH_TOP=nsp_fdmt_far``)
   :header-rows: 1
   :widths: 25 25 15 35

   * - Start point
     - End point
     - Slack (ps)
     - Logic between
   * - Segment depth of the history fetch
       (``u_history_reads.fetch_segment_q``)
     - Burst length of the next read (``u_history_reads.fetch_piece_q``)
     - 3.1
     - The depth shift, the wrap limit subtract and the three compares that
       pick the smallest limit
   * - Port ``scrub_req_i``
     - Port ``scrub_answer_o[0]``
     - 28.5
     - The scrub walk's request, the RAM wrapper's port select and the grant
       select of the walk
   * - Row lag (``u_merge.lag_q``)
     - Segment load queue (``u_merge.u_use``)
     - 113.2
     - The rounded-up lag, the run-length compare and the queue's write enable

Boxcar
~~~~~~

The boxcar run (``make synth SYNTH_TOP=nsp_boxcar``) was stopped by its
60-minute limit while ABC was mapping cells, so the unit has no area or
slack yet. After the technology map of fine synthesis the unit held 1.34
million generic cells. The optimization that follows the map then ran 21
rounds of about a minute each, because after the first every round found
only one or a few flops whose input had just become constant. Fine synthesis ended about 37
minutes into the run, and ABC started at about 50 minutes.

Its parts were therefore synthesized alone. nsp_boxcar_core, the search
pipeline with the nine S/N lanes and the noise update, holds 0.66 million of
the generic cells and needed only four rounds of that optimization.

.. list-table:: Parts of the boxcar synthesized alone, reduced build
   :header-rows: 1
   :widths: 18 37 15 15 15

   * - Module
     - Command
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_boxcar_core
     - ``make synth SYNTH_TOP=nsp_boxcar_core``
     - 14,749
     - 141.6
     - 0
   * - nsp_boxcar_gain
     - ``make synth SYNTH_TOP=nsp_boxcar_gain``
     - 11,077
     - 108.8
     - 0
   * - nsp_boxcar_read
     - ``make synth SYNTH_TOP=nsp_boxcar_read``
     - 20,439
     - -224.1
     - 279
   * - nsp_boxcar_gather
     - ``make synth SYNTH_TOP=nsp_boxcar_gather``
     - Not finished
     - 
     - 
   * - nsp_rsqrt
     - ``make synth SYNTH_TOP=nsp_rsqrt``
     - 678
     - 263.2
     - 0

The worst path of nsp_boxcar_core is a 16 by 16 multiply of the count
reciprocal in the noise update, and the S/N lanes' partial products follow
within 11 ps of it. In nsp_boxcar_gain the worst path is the multiply of the
normalized operand by the squared seed in one of the two reciprocal square
root units, which has less slack there than in nsp_rsqrt alone.

The boxcar's two reciprocal square root units take about 1,410 um2, which is
estimated from the cell report of the nsp_rsqrt run. One unit synthesized
alone with its default 8-bit tag takes 678 um2, of which its 451 flops take
165 um2. The boxcar gives each unit a 15-bit tag, which adds 70 flops of
0.36 um2 to each.

nsp_boxcar_read fails. In one cycle, the remaining beats of every read kind
(``remaining_q``) are clamped to the burst limit and the page, added to the
kind's buffer level and outstanding count and compared with its buffer depth.
The lowest kind that passes is granted. Its kind is written to the order
queue (``u_order.gen_flops.mem_q``), and it selects the burst and the address
that is added to the region base for ``req_o``. The path to ``req_o`` also
misses the output budget, by about 1 ns. Register each kind's burst
size and its credit check, so that the grant starts from flops, and register
the request behind the grant.

The nsp_boxcar_gather run was stopped by its 30-minute limit in setup repair.
Before repair its worst endpoint was the port ``out_row_o``, the row
context, which the gather assembles from the history beats and the record
without a register. Inside the boxcar that port reaches the gain unit's
queue and first stage, so the path is only an estimate until the boxcar is
timed whole.

The boxcar's own top level and its write and record units are not timed in
these runs. Among their paths, the region base of an item is a multiply of
the beam by the beam stride behind the select of the item's epoch in the
configuration, which leaves the full build, with 8-bit beams, less room than
the reduced build.

Full build
----------

The full build was synthesized unit by unit, smallest unit first, each run
with a 40-minute limit.

.. list-table:: Units synthesized alone, full build
   :header-rows: 1
   :widths: 18 37 15 15 15

   * - Unit
     - Command
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_cand
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_cand``
     - 8,949
     - 107.4
     - 0
   * - nsp_mem
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_mem``
     - 45,658
     - 6.7
     - 0
   * - nsp_ingest
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ingest``
     - 52,228
     - 251.8
     - 0
   * - nsp_cluster
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_cluster``
     - 63,353
     - 0.2
     - 0
   * - nsp_ladder
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ladder``
     - 67,635
     - 224.7
     - 0
   * - nsp_ctrl
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_ctrl``
     - 286,697
     - 4.0
     - 0
   * - nsp_rfi
     - ``make synth SYNTH_BUILD=full SYNTH_TOP=nsp_rfi``
     - 1,431,148
     - -30.2
     - 50

The nsp_cand row includes the trigger fix above, and the nsp_mem row the
lookups by epoch. The worst path of nsp_mem is now an add of two partial
products of beam times stride (``u_request.quad_q``), which is about 100 bits
wide on the full build. The nsp_rfi run reached its
40-minute limit during timing, after buffering had written its netlist. Its
timing was then run on that netlist with the last command of the ``synth``
recipe, ``sta -no_splash -exit syn/timing.tcl`` with ``NSP_BUILD=full``,
``NSP_TOP=nsp_rfi`` and ``NSP_OUT=build/synth/full/nsp_rfi``.

nsp_rfi fails on the full build at two places. The first is the path that
passes narrowly on the reduced build. The collector's grain index
(``u_collect.grain_q``) goes through an add that ABC mapped as a ripple chain,
then through the prime-start compare, and the result selects the state that
enters the lane (``u_collect.u_lane.carry_q``). Register the prime-start match
in the collector. The second is the port ``scrub_req_i``, which reaches
``scrub_answer_o`` through logic alone and misses the output budget by 75.6
ps. Register the scrub answer.

nsp_cluster meets timing on both builds by less than 2 ps, and nsp_ctrl on
the full build by less than 5 ps, where ``frame_tick_i`` enables the frame
counter of the fault unit (``u_fault.frame_q``). Wires and clock skew in layout will turn
these paths and that of nsp_rfi on the reduced build into failures.

Not run
-------

The following runs have no figure:

* The whole reduced block, stopped after 31 minutes as described above. Its
  stitched timing of the linked unit netlists has therefore not run yet.
* nsp_fdmt_far as a unit of ``nsp_top``, synthesized by that run but not
  buffered or timed.
* nsp_boxcar on the reduced build, stopped by its 60-minute limit as
  described above.
* The whole full build, and nsp_boxcar, nsp_fdmt_near and nsp_fdmt_far of the
  full build. The full nsp_boxcar was not started, because the reduced run
  did not finish in 60 minutes.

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

A unit past about 30,000 cells is laid out at its reduced size, because a run
of that size takes hours on two threads. The reduced build is also the size
that the unit tests run at, so the routed netlist can be simulated with them.

Port delays
~~~~~~~~~~~

The clock is 1,667 ps (600 MHz) on ``clk_i``. The maximum port delays reuse
the rule of *Constraints* above, which leaves 30% of the cycle to the
registered neighbour of every port. The minimum delays are added for the hold
checks.

.. list-table:: Port delays in layout
   :header-rows: 1
   :widths: 30 20 50

   * - Delay
     - Value
     - Reason
   * - Maximum input and output delay
     - 500.1 ps
     - 30% of the period, as in ``make synth``
   * - Minimum input delay
     - 333.4 ps
     - 20% of the period. The neighbour's flops hang on the same clock
       tree, so its earliest launch follows the tree's insertion delay.
   * - Minimum output delay
     - -50.0 ps
     - An output must hold for 3% of the period after the edge to cover the
       neighbour's hold time.

The first layout of nsp_cand had a minimum input delay of 0 ps. After clock
tree synthesis 6,486 endpoints failed hold by up to 303.5 ps, because the
inputs were launched at the ideal clock edge while the unit's flops see the
clock only after its tree's insertion delay. That run was stopped during hold
repair. The constraints cannot follow the neighbour's tree from corner to
corner, so hold at the ports between units is only an estimate until the
block is laid out as one.

Input drive, output load and the false path from ``rst_ni`` are the same as
in ``make synth``. Inside the block a unit's reset comes from the reset
synchronizer of ``nsp_top`` and reaches only asynchronous reset pins, so a
unit run does not time its release.

Running the flow
~~~~~~~~~~~~~~~~

``make pnr`` needs ``FLOW_HOME`` to point at the flow scripts. Each run has
its own folder, ``build/pnr/<build>/<unit>``, which holds the flow's
``results``, ``reports`` and ``logs`` folders, ``flow.log`` and
``signoff.log``. Make lays out a unit again only when the RTL, the flow
configuration or the constraints have changed.

After the flow has finished, ``syn/pnr/signoff.tcl`` loads the routed design
with its extracted parasitics. It writes the worst setup and hold slack of
each corner and the number of signal nets without a wire to
``6_signoff.rpt``. ``syn/pnr/report.py`` then prints one row per unit from that
report and from the flow's metrics. The report fails when a report or a
figure is missing, when a line cannot be parsed, and when a unit has negative
slack, a DRC violation left by the detailed router or an unrouted net. You
can print the table again with ``make pnr-report``.

.. list-table:: Make variables of ``make pnr``
   :header-rows: 1
   :widths: 20 35 45

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNITS``
     - ``nsp_cand:reduced nsp_ladder:reduced nsp_ingest:reduced``
     - Units to lay out, each as module and build
   * - ``PNR_CORES``
     - ``2``
     - Threads of each flow step
   * - ``PNR_LIMIT``
     - ``150m``
     - Wall-clock limit of each flow run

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
  ``init_done_o``, ``ring_write_index_o``, ``ring_fault_o`` and
  ``cand_overflow_o``. Data outputs may stay unknown until their valid
  signal is set.

These checks run outside CI, because they need the flow and take several
minutes.

Layout results
~~~~~~~~~~~~~~

No unit has been routed yet. Two ``make pnr`` runs of nsp_cand (reduced
build) were made. The first was stopped during clock tree synthesis, as
described under *Port delays* above. The second took the new minimum input
delay and continued from the first run's placement, because synthesis and
placement do not read the minimum delays. It finished clock tree synthesis
and was stopped after 20 minutes of pin access analysis at the start of
global routing, because no run time was left for routing. All
figures come from the flow's reports in ``build/pnr/reduced/nsp_cand``. Slack
is the worst over both corners, with wires estimated from placement.

.. list-table:: nsp_cand before routing (``make pnr``, reduced build)
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Figure
     - Value
   * - Synthesis
     - Cells
     - 48,643
   * - Synthesis
     - Cell area
     - 6,981 um2
   * - Detailed placement
     - Worst setup slack
     - 206.9 ps
   * - Clock tree synthesis
     - Hold endpoints repaired
     - 138
   * - Clock tree synthesis
     - Cells, with clock and hold buffers
     - 50,505
   * - Clock tree synthesis
     - Cell area
     - 7,269 um2
   * - Clock tree synthesis
     - Utilization
     - 41.8%
   * - Clock tree synthesis
     - Worst setup slack
     - 268.0 ps
   * - Clock tree synthesis
     - Worst hold slack
     - 0.5 ps
   * - Clock tree synthesis
     - Clock skew (setup, hold)
     - 43.3 ps, 52.9 ps

.. list-table:: Gate-level checks (``make pnr-check``, synthesized netlist)
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Result
   * - Control outputs unknown before reset
     - 10 of 10
   * - Control outputs known in the 32 cycles after reset
     - 10 of 10, passed
   * - nsp_cand unit cases on the netlist
     - 8 of 8 passed

Not laid out
~~~~~~~~~~~~

nsp_ladder and nsp_ingest have not been laid out yet, because no run time
was left after nsp_cand. They follow nsp_cand in ``PNR_UNITS``.
