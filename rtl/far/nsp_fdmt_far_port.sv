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
      .out_valid_o(write_valid_o),
      .out_ready_i(write_ready_i),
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
  logic waiting_q;
  logic waiting_write_q;
  logic write_request;

  // Keep the kind of a request that waits for req_ready_i. A write beat that arrives behind an
  // offered read would otherwise replace it, and nsp_mem requires an offered request to hold.
  assign write_request = waiting_q ? waiting_write_q
      : write_queue_valid && data_room && (prefer_write_q || !read_valid_i);
  assign req_valid_o = write_request || read_valid_i;
  assign write_queue_pop = write_request && req_ready_i;
  assign read_ready_o = !write_request && req_ready_i;

  always_comb begin
    req_o = read_i;
    if (write_request) begin
      req_o = '0;
      req_o.client = ClientFar;
      req_o.write = 1'b1;
      req_o.search = 1'b1;
      req_o.beat_addr = write_queue_head.beat_addr;
      req_o.beats = BurstW'(1);
      req_o.beam = write_queue_head.beam;
      req_o.level = write_queue_head.level;
      req_o.grain = write_queue_head.grain;
      req_o.epoch = write_queue_head.epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (req_valid_o && req_ready_i) begin
      prefer_write_q <= !write_request;
    end
  end

  // Remember an offered request until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_write_q <= 1'b0;
    end else begin
      waiting_q <= req_valid_o && !req_ready_i;
      waiting_write_q <= write_request;
    end
  end

`ifndef SYNTHESIS
  // Barrier check on the request stream alone. Per beam and level it keeps the newest grain
  // written, the request count after that grain's last write and after the last write of an
  // older grain. Responses return in request order, so a read is safe once the count answered
  // reaches the writes of every older grain of its beam and level. A read of an item older than
  // the newest grain written is not checked, because that item's own writes are then counted
  // among the older ones.
  logic [MarkW-1:0] requested_q;
  logic [MarkW-1:0] responded_q;
  logic [MaxBeams-1:0][NumLevels-1:0][GrainW-1:0] check_grain_q;
  logic [MaxBeams-1:0][NumLevels-1:0][MarkW-1:0] check_newest_q;
  logic [MaxBeams-1:0][NumLevels-1:0][MarkW-1:0] check_older_q;
  logic [MarkW-1:0] check_needed;
  logic read_take;

  assign read_take = read_valid_i && read_ready_o;
  assign check_needed = check_grain_q[read_i.beam][read_i.level] == read_i.grain
      ? check_older_q[read_i.beam][read_i.level] : check_newest_q[read_i.beam][read_i.level];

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
      if (write_queue_pop) begin
        requested_q <= requested_q + 1'b1;
        check_newest_q[write_queue_head.beam][write_queue_head.level] <= requested_q + 1'b1;
        if (check_grain_q[write_queue_head.beam][write_queue_head.level] != write_queue_head.grain) begin
          check_grain_q[write_queue_head.beam][write_queue_head.level] <= write_queue_head.grain;
          check_older_q[write_queue_head.beam][write_queue_head.level]
              <= check_newest_q[write_queue_head.beam][write_queue_head.level];
        end
      end
    end
  end

  `NSP_ASSERT(
      ReadAfterOlderWritesAnswered,
      read_take && read_i.grain >= check_grain_q[read_i.beam][read_i.level] |-> requested_q - check_needed >= requested_q - responded_q)
`endif

  `NSP_ASSERT(WaitingWriteHeld, waiting_q && waiting_write_q |-> write_queue_valid && data_room)
  `NSP_ASSERT(WaitingReadHeld, waiting_q && !waiting_write_q |-> read_valid_i)
  `NSP_ASSERT(ResponsesExpected, response_valid_i |-> written_q != answered_q)
  `NSP_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))

endmodule
