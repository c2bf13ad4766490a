Implementation
==============

Synthesis flow
--------------

You synthesize the block with ``make synth``. Yosys reads the RTL with its
slang front end, keeps one module per unit of ``nsp_top`` and flattens
everything inside a unit. The RAM wrappers instantiate the ASAP7 fakeram7 and
fakeregfile macros, which synthesis reads as black boxes from the platform's
Liberty files, so the behavioral models in ``rtl/common_sim.f`` are never
synthesized. Generic synthesis maps adders to Kogge-Stone prefix trees and
skips the generic ABC pass. ABC then maps the logic to the RVT cells of the
slow corner (SS, 0.63 V, 100 C) with the platform's list of cells not to use.
Its delay target is 70% of the clock period, because ABC sees neither the flop
timing nor the port delays, and with the whole period as its target it turns
increments back into ripple chains.

Synthesis leaves single gates that drive dozens of macro pins. Before timing,
OpenROAD buffers the netlist by fanout and gain and sizes up cells on failing
paths, as the flow does before placement. OpenSTA then times the buffered
netlist at the slow corner and writes its reports beside it. The run needs
``FLOW_HOME`` to point at the OpenROAD flow scripts, whose ASAP7 platform
provides the cells and the macros.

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

The results go to ``build/synth/<build>/<top>/``.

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

A run of the whole reduced block was stopped after 45 minutes, still in
generic synthesis on the shared build machine, so every unit was synthesized
alone with
``make synth SYNTH_TOP=<module>`` on the reduced build. The figures of
nsp_ctrl and nsp_ingest were taken on the current RTL. Those of nsp_ladder,
nsp_cluster, nsp_cand and nsp_mem were taken before the latest changes to
other units, which do not touch them. The nsp_fdmt_near figure belongs to
the engine that the current pipelined near engine replaced, and the current
near engine, far engine, boxcar and cleaning unit have no figure yet. Area is the cell and
macro area before buffering. Slack is the worst setup slack at the slow
corner after buffering, and a failing endpoint is a flop or macro pin with
negative slack.

.. list-table:: Units synthesized alone, reduced build (``make synth SYNTH_TOP=<module>``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nsp_ingest
     - 44,193
     - 254.7
     - 0
   * - nsp_rfi
     - Not finished
     -
     -
   * - nsp_ladder
     - 10,224
     - 249.7
     - 0
   * - nsp_fdmt_near (replaced engine)
     - 834,199
     - -139.6
     - 567
   * - nsp_fdmt_far
     - Not finished
     -
     -
   * - nsp_boxcar
     - Not finished
     -
     -
   * - nsp_cluster
     - 11,959
     - 0.5
     - 0
   * - nsp_cand
     - 6,558
     - -164.6
     - 5
   * - nsp_mem
     - 43,499
     - -208.8
     - 11
   * - nsp_ctrl
     - 30,254
     - 5.9
     - 0

Two rounds of RTL fixes brought nsp_cand and nsp_mem to the figures above.
The paths that still fail in them start at a unit input port, where the 30%
port budget stands in for the driving unit.

.. list-table:: Failing paths of the common library, cluster, candidate and memory units (``make synth SYNTH_TOP=<module>``)
   :header-rows: 1
   :widths: 20 25 15 40

   * - Start point
     - End point
     - Slack (ps)
     - Logic between
   * - ``nsp_cand`` port ``mem_write_ready_i``
     - ``u_ring.seq_q[30]``
     - -164.6
     - Ring issue handshake, then the 32-bit increment of the descriptor
       sequence number, which ABC builds as a carry chain that starts at the
       late enable
   * - ``nsp_mem`` port ``init_busy_i``
     - ``u_request.pair_q[0][37]``
     - -208.8
     - Weighted round-robin grant, request select, beam-times-stride partial
       products and their pairwise add

.. list-table:: Worst failing path of the other units (``make synth SYNTH_TOP=<module>``)
   :header-rows: 1
   :widths: 20 25 15 40

   * - Start point
     - End point
     - Slack (ps)
     - Logic between
   * - ``nsp_fdmt_near`` (replaced engine) ``start_q[4]``
     - ``u_store.u_sample_ram.writeback_q[148]``
     - -139.6
     - History address arithmetic from the item start, then the SECDED RAM's
       write-back queue, which compares the write address with every queued
       entry to cancel it

Full build
----------

The whole full build was started once with the same script
and stopped unfinished after 30 minutes, still in coarse synthesis, when the
synthesis script changed. It was not run again, and no unit of the full build
has been synthesized.
