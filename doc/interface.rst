Interface
=========

You integrate the block through the ports of ``nsp_top`` and control it
through the registers at the end of this page. Widths are those of the full
build, and names in capitals are register fields.

Ports
*****

.. list-table:: Ports of nsp_top
   :header-rows: 1
   :widths: 24 7 7 40 22

   * - Name
     - Dir
     - Width
     - Meaning
     - Protocol
   * - ``clk_i``
     - in
     - 1
     - Clock, 600 MHz
     -
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously
     - See `Reset and initialization`_
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Packet beat valid
     - AXI4-Stream
   * - ``s_axis_tready_o``
     - out
     - 1
     - Packet beat accepted
     - AXI4-Stream
   * - ``s_axis_tdata_i``
     - in
     - 256
     - Packet beat
     - AXI4-Stream
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of a packet (the trailer)
     - AXI4-Stream
   * - ``psel_i``
     - in
     - 1
     - Select
     - APB4
   * - ``penable_i``
     - in
     - 1
     - Access phase
     - APB4
   * - ``pwrite_i``
     - in
     - 1
     - Write access
     - APB4
   * - ``paddr_i``
     - in
     - 16
     - Byte address
     - APB4
   * - ``pwdata_i``
     - in
     - 32
     - Write data
     - APB4
   * - ``pstrb_i``
     - in
     - 4
     - Write strobes
     - APB4
   * - ``pprot_i``
     - in
     - 3
     - Protection, ignored
     - APB4
   * - ``pready_o``
     - out
     - 1
     - Transfer done
     - APB4
   * - ``prdata_o``
     - out
     - 32
     - Read data
     - APB4
   * - ``pslverr_o``
     - out
     - 1
     - Transfer failed
     - APB4
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1, 1
     - Write address handshake
     - AXI4
   * - ``m_axi_awid_o``
     - out
     - 6
     - Write ID, the client (0 far, 1 boxcar, 2 cand)
     - AXI4
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Byte address, 64-byte aligned
     - AXI4
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, 0 to 15
     - AXI4
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 6 (64 bytes)
     - AXI4
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR (1)
     - AXI4
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1, 1
     - Write data handshake
     - AXI4
   * - ``m_axi_wdata_o``
     - out
     - 512
     - Write beat
     - AXI4
   * - ``m_axi_wstrb_o``
     - out
     - 64
     - Always all ones
     - AXI4
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
     - AXI4
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1, 1
     - Write response handshake
     - AXI4
   * - ``m_axi_bid_i``
     - in
     - 6
     - Write response ID
     - AXI4
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
     - AXI4
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1, 1
     - Read address handshake
     - AXI4
   * - ``m_axi_arid_o``
     - out
     - 6
     - Read tag, 0 to 63
     - AXI4
   * - ``m_axi_araddr_o``
     - out
     - 40
     - Byte address, 64-byte aligned
     - AXI4
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, 0 to 15
     - AXI4
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 6
     - AXI4
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always INCR
     - AXI4
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1, 1
     - Read data handshake
     - AXI4
   * - ``m_axi_rid_i``
     - in
     - 6
     - Read data ID
     - AXI4
   * - ``m_axi_rdata_i``
     - in
     - 512
     - Read beat
     - AXI4
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response
     - AXI4
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst
     - AXI4
   * - ``trig_valid_o``, ``trig_ready_i``
     - out, in
     - 1, 1
     - Trigger record handshake
     - Valid/ready
   * - ``trig_data_o``
     - out
     - ``TriggerW``
     - Trigger record, ``trigger_t``
     - Valid/ready
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level
     -

Packet input
************

A beat transfers on a rising clock edge when ``s_axis_tvalid_i`` and
``s_axis_tready_o`` are both high. The sender holds a beat stable until it
transfers. There are no ``tkeep``, ``tstrb``, ``tid`` or ``tuser`` signals, so
every beat carries 32 bytes. The packet format and the rules for order,
timing, errors and accounting are in *Packet input*. Ingest holds ``tready``
low only while its window and output buffer are full, and from the packet that
confirms a sequence jump until the slots that the jump releases have left the
window and the beam states have taken the jump, for at most the time that
*Packet input*, Flow control gives.

Register port
*************

The register port is an APB4 completer with 32-bit data and a 16-bit byte
address. A transfer completes in the access phase when ``pready_o`` is high,
and the block may insert wait states. ``pslverr_o`` is valid with
``pready_o`` and marks a failed transfer, which changes no state. ``pprot_i``
is ignored. The cases that fail are listed with the registers.

Memory port
***********

The memory port is an AXI4 master. It issues INCR bursts of 1 to 16 beats of
64 bytes inside one 4 KB page, with ``wstrb`` all ones and no narrow
transfers. Write IDs name the client, so each client's writes complete in
order. Read IDs are tags from a pool of 64, and the memory may answer them
in any order and interleave them. ``m_axi_rready_o`` and ``m_axi_bready_o``
are high from the second cycle after reset ends, because read space is
reserved at issue. Clients never issue a burst that crosses a 4 KB page, and
``DATA_BASE`` and ``BEAM_STRIDE`` must be multiples of 4 KB. The port has no cache, protection,
lock, QoS, region or user signals, and the integrator ties those of the
interconnect. The use of the memory is in *External memory*.

Trigger port
************

A record transfers when ``trig_valid_o`` and ``trig_ready_i`` are both high.
The block holds a record stable until it transfers. Records leave in the
order their events were made, and the queue behind the port counts what it
cannot take (see *Search*). ``trig_data_o`` is ``trigger_t``, packed as the
Trigger record table of *Search* gives it.

Interrupt
*********

``irq_o`` is high while any interrupt status bit that is enabled is set.
Status bits are written with one to clear.

Observation point
*****************

The testbench observes the row stream at the input of nsp_boxcar through
three signals of ``nsp_top``, and the same stream at the output of
nsp_fdmt_far, before the item buffer, through three more. They are not
ports.

.. list-table:: Far-to-boxcar stream
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Width
     - Meaning
   * - ``far_to_boxcar_valid``
     - 1
     - Beat valid
   * - ``far_to_boxcar_ready``
     - 1
     - Beat accepted by nsp_boxcar
   * - ``far_to_boxcar_data``
     - ``$bits(row_beat_t)``
     - Beat, ``row_beat_t``
   * - ``far_to_boxcar_in_valid``
     - 1
     - Beat valid at the far engine's output
   * - ``far_to_boxcar_in_ready``
     - 1
     - Beat accepted by the item buffer
   * - ``far_to_boxcar_in_data``
     - ``$bits(row_beat_t)``
     - Beat, ``row_beat_t``

A beat moves on a clock edge with valid and ready both high. The beat
sequence and every field are defined in *Transform*, and both points carry
the same beats in the same order.

Requests that meet
******************

.. list-table:: Outcome where requests meet
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Scrub or correction write-back and a functional write to one SRAM
       word
     - The functional write wins. A write-back queued for that word is
       cancelled, so old data are never restored.
   * - Far, boxcar and ring requests at the memory port
     - Weighted round robin with weights 4, 3 and 1. The order between the
       clients is free. After a ring request of n beats is granted, the
       next ring request waits at least 256 n cycles.
   * - A read after a write of the same beat
     - nsp_mem does not order them. They are ordered only by the client's
       barrier, which delays history reads of an item until the previous
       item's writes of the same beam and level have their responses.
   * - A write after a write of the same beat by one client
     - In order, because the client uses one write ID.
   * - An access of one client under a new memory layout and a write of
       the other client under the old layout to the same beat
     - Ordered. The first item of an epoch that changes the channel count,
       D, the plan bank, the data base or the beam stride waits at the far
       engine's input until every write of the old layout has its response
       (see *External memory*, Order and barriers).
   * - A corrected external word and a client's rewrite of it
     - No conflict. nsp_mem never writes a corrected word back.
   * - COMMIT while items are in flight
     - The new settings apply at the next frame boundary. Items in flight
       finish under the epoch they started with.
   * - A second COMMIT, or a shadow register write, while a commit is
       pending
     - The second COMMIT has no effect. The shadow write returns PSLVERR
       and changes nothing, so the pending commit applies as it was given.
   * - An APB write to a plan bank that a live epoch uses
     - PSLVERR, and the bank is unchanged.
   * - COMMIT with enabled beams and a plan bank whose final or extent entry
       does not suit the shadow MODE
     - PSLVERR, and nothing becomes pending. The extent entry must fit one
       beam's share of the near history (see *Registers*, commit and
       epochs).
   * - A ring clear (a one written to ``RING_STATUS``) while ring writes are
       outstanding
     - No new slot is issued until every outstanding write has its
       response. Acknowledged head slots retire, and the rest are given up
       and counted (see *Search*).
   * - Host ring read index and nsp_cand's writes
     - nsp_cand reads the index when it issues a slot. A newer value is
       seen at the next issue. The block never writes the read index.
   * - Two packets for one window slot
     - The first good one is kept and the second is a duplicate.
   * - A patrol scrub read and a functional access to one SRAM
     - The functional access takes the port. The scrub read waits for a
       cycle without one, so it never delays the access.
   * - Two error events of one beam in consecutive cycles
     - Both count toward the beam's ``ERR_LIMIT``, in the order they were
       taken.
   * - A commit that primes or turns off a beam, and a quarantine or release
       of that beam in the same cycle
     - The commit wins. The beam is in PRIME or OFF afterwards.
   * - A host quarantine or release command and a fault reaction of one beam
     - They apply in the order nsp_ctrl takes them. A span report goes
       first, then the command, then error events.
   * - A log entry closed while the log queue is full
     - An entry pushed by a new event is lost and its events are added to
       ``LOG_OVERFLOW``. An entry closed by the scan or by ``LOG_CLOSE``
       stays open until the queue has room for four entries, except an aged
       entry (see *Errors, beam states and configuration*, Error log), which
       the scan drops and adds to ``LOG_OVERFLOW``.
   * - An error event and the closing scan on one log key
     - The event goes first. The scan skips a key that the event pipeline
       is updating or has written since the scan read its copy, and the
       event pushes the entry itself if the retired grain has closed it.
   * - A push from the scan and a push from an event in one cycle
     - Both are queued, the scan's entry first.
   * - ``LOG_CLOSE`` and error events of a key that it is closing
     - An event taken before the pass reaches the key joins the entry that
       the pass pushes. A later event opens a new entry.
   * - ``LOG_CLOSE`` with the log queue full
     - The command waits, ``LOG_CLOSE`` reads 1, and every open entry
       reaches the queue once you pop it. No entry is lost, except an aged
       entry that the scan drops and counts in ``LOG_OVERFLOW``.
   * - A scrub find and another scrub find of the same word
     - Each find is logged as an entry of its own.

Reset and initialization
************************

The block has one clock domain and one reset. ``rst_ni`` asserts
asynchronously and is released inside the block on a clock edge after a
two-stage synchronizer.

A reset empties every queue, window, FIFO and reorder buffer, clears every
counter, the error log and the interrupt status, returns every beam to OFF
and the epoch to its reset configuration. AXI transactions in flight are
abandoned, and their responses are not expected after the reset. **You must
reset the memory and interconnect together with the block**, so that no
response from before the reset reaches the port afterwards. SRAM contents are
not preserved.

No port accepts a transfer while the logic behind it is in reset or
initializing.

.. list-table:: Ports during reset and initialization
   :header-rows: 1
   :widths: 25 37 38

   * - Port
     - In reset
     - Initializing
   * - Packet input
     - ``tready`` low
     - ``tready`` low
   * - Register port
     - ``pready`` low, so an access waits until reset ends
     - Plain registers work. Table windows (plan banks, host mask) return
       PSLVERR.
   * - Memory port
     - Every valid and ready output low, and every ready output stays low in
       the first cycle after reset ends
     - No requests. ``rready`` and ``bready`` high.
   * - Trigger port
     - ``trig_valid_o`` low
     - ``trig_valid_o`` low
   * - Interrupt
     - Low
     - Only the init-done interrupt can be raised.

Initialization writes a valid codeword to every SRAM word and then sets the
init-done status bit and interrupt. An access in the first cycle after reset
ends is served normally.

Registers
*********

.. include:: registers.rst
   :start-line: 3
