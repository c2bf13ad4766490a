// Far history writes and request port

`include "nsp_assert.svh"

module nsp_fdmt_far_port
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  item_header_t                    header_i,
    input  logic                            finish_i,
    // Rows to store
    input  history_target_t                 target_i,
    input  logic                            row_valid_i,
    output logic                            row_ready_o,
    input  row_word_t                       row_i,
    input  logic                            row_last_i,
    output logic                            idle_o,
    output logic                [MarkW-1:0] item_mark_o,
    output logic                [MarkW-1:0] written_o,
    output logic                [MarkW-1:0] answered_o,
    // History reads of the merge unit
    input  logic                            read_valid_i,
    output logic                            read_ready_o,
    input  mem_request_t                    read_i,
    // Memory client
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    output mem_request_t                    req_o,
    output logic                            write_valid_o,
    input  logic                            write_ready_i,
    output mem_write_t                      write_o,
    input  logic                            response_valid_i,
    input  mem_write_response_t             response_i
);

  localparam int unsigned WriteDepth = 4;
  localparam int unsigned QueueDepth = 64;

  logic history_write_valid;
  logic history_write_ready;
  history_write_t history_write;
  logic history_idle;
  logic queue_write_valid;
  logic queue_write_ready;
  history_write_t queue_write;

  nsp_fdmt_far_history u_history (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .target_i     (target_i),
      .row_valid_i  (row_valid_i),
      .row_ready_o  (row_ready_o),
      .row_i        (row_i),
      .row_last_i   (row_last_i),
      .write_valid_o(history_write_valid),
      .write_ready_i(history_write_ready),
      .write_o      (history_write),
      .idle_o       (history_idle)
  );

  // Register each history beat before the queue. Its address is formed from the target through
  // a variable shift and two adds, which leave no time for the queue's macro pins.
  nsp_skid_buffer #(
      .Width($bits(history_write_t))
  ) u_history_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (history_write_valid),
      .in_ready_o (history_write_ready),
      .in_data_i  (history_write),
      .out_valid_o(queue_write_valid),
      .out_ready_i(queue_write_ready),
      .out_data_o (queue_write)
  );

  // Queue the beats and their data

  logic write_queue_valid;
  logic write_queue_pop;
  history_write_t write_queue_head;
  logic data_room;
  logic data_valid;

  nsp_fifo_sync #(
      .Width($bits(history_write_t)),
      .Depth(QueueDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_write_valid),
      .in_ready_o (queue_write_ready),
      .in_data_i  (queue_write),
      .out_valid_o(write_queue_valid),
      .out_ready_i(write_queue_pop),
      .out_data_o (write_queue_head),
      .level_o    ()
  );

  // Report idle once every beat of the item is queued. The queue carries each beat's own tags, so
  // the next item starts while the port still drains it.
  assign idle_o = history_idle && !history_write_valid && !queue_write_valid;

  mem_write_t write_beat;

  assign write_beat.data = AxiDataW'(write_queue_head.data);
  assign write_beat.last = 1'b1;

  // Park each beat beside its request. A beat leaves only once the port has taken its request,
  // because no write beat may reach the port ahead of its request.
  nsp_fifo_sync #(
      .Width($bits(mem_write_t)),
      .Depth(WriteDepth)
  ) u_write_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_queue_pop),
      .in_ready_o (data_room),
      .in_data_i  (write_beat),
      .out_valid_o(data_valid),
      .out_ready_i(write_valid_o && write_ready_i),
      .out_data_o (write_o),
      .level_o    ()
  );

  // Barrier marks per beam and level

  logic [MarkW-1:0] written_q;
  logic [MarkW-1:0] answered_q;
  logic [MaxBeams-1:0][NumLevels-1:0][MarkW-1:0] mark_q;
  logic [MarkW-1:0] item_mark_q;
  logic unused_response_okay;

  // Count every write response toward the barrier, failed or not. nsp_mem reports a failed write
  // and nsp_ctrl quarantines its beam, so the status needs no action here, and a second event
  // would log the error twice.
  assign unused_response_okay = response_i.okay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q   <= '0;
      answered_q  <= '0;
      item_mark_q <= '0;
      for (int unsigned beam = 0; beam < MaxBeams; beam++) begin
        mark_q[beam] <= '0;
      end
    end else begin
      written_q   <= written_q + MarkW'(history_write_valid && history_write_ready);
      answered_q  <= answered_q + MarkW'(response_valid_i);
      item_mark_q <= mark_q[header_i.beam][header_i.level];
      if (finish_i) begin
        mark_q[header_i.beam][header_i.level] <= written_q;
      end
    end
  end

  assign item_mark_o = item_mark_q;
  assign written_o   = written_q;
  assign answered_o  = answered_q;

  // Alternate reads and writes on the request port

  logic prefer_write_q;
  logic write_request;
  logic request_valid;
  logic request_ready;
  mem_request_t request;

  assign write_request = write_queue_valid && data_room && (prefer_write_q || !read_valid_i);
  assign request_valid = write_request || read_valid_i;
  assign write_queue_pop = write_request && request_ready;
  assign read_ready_o = !write_request && request_ready;

  always_comb begin
    request = read_i;
    if (write_request) begin
      request = '0;
      request.client = ClientFar;
      request.write = 1'b1;
      request.search = 1'b1;
      request.beat_addr = write_queue_head.beat_addr;
      request.beats = BurstW'(1);
      request.beam = write_queue_head.beam;
      request.level = write_queue_head.level;
      request.grain = write_queue_head.grain;
      request.epoch = write_queue_head.epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (request_valid && request_ready) begin
      prefer_write_q <= !write_request;
    end
  end

  // Register the request at the unit's edge. The skid buffer holds an offered request until
  // req_ready_i, which nsp_mem requires, and keeps the port's rate of one request a cycle.
  logic request_out_valid;

  nsp_skid_buffer #(
      .Width($bits(mem_request_t))
  ) u_request_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (request_valid),
      .in_ready_o (request_ready),
      .in_data_i  (request),
      .out_valid_o(request_out_valid),
      .out_ready_i(req_ready_i),
      .out_data_o (req_o)
  );

  // Drive req_valid_o from a copy of the skid buffer's output flag, whose own fanout enables
  // every bit of the request register. The output stays valid while it waits for req_ready_i,
  // and otherwise takes the skid register or the offered request.
  logic req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= (req_valid_q && !req_ready_i) || !request_ready || request_valid;
    end
  end

  assign req_valid_o = req_valid_q;

  // Release write beats behind their requests

  localparam int unsigned ReleaseW = $clog2(WriteDepth + 1);

  logic [ReleaseW-1:0] released_q;
  logic [ReleaseW-1:0] released_d;
  logic released_any_q;
  logic write_leave;
  logic beat_leave;

  assign write_leave = request_out_valid && req_ready_i && req_o.write;
  assign beat_leave  = write_valid_o && write_ready_i;
  assign released_d  = released_q + ReleaseW'(write_leave) - ReleaseW'(beat_leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
      released_any_q <= 1'b0;
    end else begin
      released_q <= released_d;
      released_any_q <= released_d != '0;
    end
  end

  // Offer a beat whenever a released one waits. Every released beat is already in the data queue,
  // because a write request leaves the port at the earliest a cycle after its beat was queued, so
  // the port needs no gate with the queue's valid.
  assign write_valid_o = released_any_q;

`ifndef SYNTHESIS
  // Barrier check on the requests that leave the port. Per beam and level it keeps the newest
  // grain written, the request count after that grain's last write and after the last write of
  // an older grain. Responses return in request order, so a read is safe once the count answered
  // reaches the writes of every older grain of its beam and level. A read of an item older than
  // the newest grain written is not checked, because that item's own writes are then counted
  // among the older ones.
  logic [MarkW-1:0] requested_q;
  logic [MarkW-1:0] responded_q;
  logic [MaxBeams-1:0][NumLevels-1:0][GrainW-1:0] check_grain_q;
  logic [MaxBeams-1:0][NumLevels-1:0][MarkW-1:0] check_newest_q;
  logic [MaxBeams-1:0][NumLevels-1:0][MarkW-1:0] check_older_q;
  logic [MarkW-1:0] check_needed;
  logic read_leave;

  assign read_leave = req_valid_o && req_ready_i && !req_o.write;
  assign check_needed = check_grain_q[req_o.beam][req_o.level] == req_o.grain
      ? check_older_q[req_o.beam][req_o.level] : check_newest_q[req_o.beam][req_o.level];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
      responded_q <= '0;
      for (int unsigned beam = 0; beam < MaxBeams; beam++) begin
        check_grain_q[beam]  <= '0;
        check_newest_q[beam] <= '0;
        check_older_q[beam]  <= '0;
      end
    end else begin
      responded_q <= responded_q + MarkW'(response_valid_i);
      if (write_leave) begin
        requested_q <= requested_q + 1'b1;
        check_newest_q[req_o.beam][req_o.level] <= requested_q + 1'b1;
        if (check_grain_q[req_o.beam][req_o.level] != req_o.grain) begin
          check_grain_q[req_o.beam][req_o.level] <= req_o.grain;
          check_older_q[req_o.beam][req_o.level] <= check_newest_q[req_o.beam][req_o.level];
        end
      end
    end
  end

  `NSP_ASSERT(
      ReadAfterOlderWritesAnswered,
      read_leave && req_o.grain >= check_grain_q[req_o.beam][req_o.level] |-> requested_q - check_needed >= requested_q - responded_q)
`endif

  `NSP_ASSERT(ReleasedBeatsQueued, released_any_q |-> data_valid)
  `NSP_ASSERT(RequestValidMatchesSkid, req_valid_o == request_out_valid)
  `NSP_ASSERT(ReleasedWithinQueue, released_q <= ReleaseW'(WriteDepth))
  `NSP_ASSERT(ResponsesExpected, response_valid_i |-> written_q != answered_q)
  `NSP_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(WriteBeatHeld, write_valid_o && !write_ready_i |=> write_valid_o && $stable(write_o))

endmodule
