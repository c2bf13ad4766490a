// Far row routing

`include "nsp_assert.svh"

module nsp_fdmt_far_route
  import nsp_pkg::*;
  import nsp_far_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          restart_i,
    // Input rows of the first far stage
    input  logic                                                          input_phase_i,
    input  logic                                                          input_buffer_i,
    input  logic                                                          in_valid_i,
    input  logic                                                          in_take_i,
    input  row_beat_t                                                     in_data_i,
    input  logic                                                          new_block_i,
    input  logic            [       RowW-1:0]                             high_max_i,
    input  history_target_t                                               input_target_i,
    // Routes of the merges in flight
    input  logic                                                          route_valid_i,
    output logic                                                          route_ready_o,
    input  route_t                                                        route_i,
    output logic                                                          busy_o,
    output logic                                                          stage_rows_routed_o,
    input  logic                                                          final_hold_i,
    // Merge unit
    input  logic                                                          merge_ram_req_i,
    input  logic                                                          merge_ram_source_i,
    input  logic            [BufferAddrW-1:0]                             merge_high_addr_i,
    input  logic            [BufferAddrW-1:0]                             merge_low_addr_i,
    input  logic                                                          merge_out_valid_i,
    output logic                                                          merge_out_ready_o,
    input  row_result_t                                                   merge_out_i,
    output logic                                                          merge_take_o,
    // Destinations
    input  logic                                                          out_room_i,
    output logic                                                          final_stage_o,
    output logic                                                          last_subband_o,
    output logic                                                          item_o,
    output logic            [      BeamW-1:0]                             beam_o,
    output history_target_t                                               history_target_o,
    output logic                                                          history_valid_o,
    input  logic                                                          history_ready_i,
    output row_word_t                                                     history_row_o,
    output logic                                                          history_last_o,
    // Previous item of each stored row of an odd level-2 item
    input  logic                                                          attach_i,
    input  previous_t                                                     previous_i,
    // Stage buffer ports
    output logic            [    Buffers-1:0][Banks-1:0]                  ram_req_o,
    output logic            [    Buffers-1:0][Banks-1:0]                  ram_write_o,
    output logic            [    Buffers-1:0][Banks-1:0][BufferAddrW-1:0] ram_addr_o,
    output row_word_t       [    Buffers-1:0][Banks-1:0]                  ram_wdata_o
);

  localparam int unsigned RouteDepth = 16;
  localparam int unsigned RouteLevelW = $clog2(RouteDepth + 1);

  route_t route_head;
  logic route_pop;
  logic merge_take;
  logic [Banks-1:0][BufferAddrW-1:0] write_pointer_q;
  logic [Banks-1:0][BufferAddrW-1:0] input_pointer_q;
  logic unused_fields;

  // Drop the fields that the sequencer and the output queue use
  assign unused_fields = ^{in_data_i.is_header, in_data_i.header, in_data_i.subband[SubbandW-1:1],
                           merge_out_i.row, merge_out_i.saturated, merge_out_i.item};

  // Hold one route per merge in merge order
  nsp_fifo_sync #(
      .Width($bits(route_t)),
      .Depth(RouteDepth)
  ) u_routes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (route_valid_i),
      .in_ready_o (route_ready_o),
      .in_data_i  (route_i),
      .out_valid_o(busy_o),
      .out_ready_i(route_pop),
      .out_data_o (route_head),
      .level_o    ()
  );

  assign merge_out_ready_o = busy_o && (route_head.final_stage ? out_room_i && !final_hold_i
      : (!route_head.target.enable || history_ready_i));
  assign merge_take = merge_out_valid_i && merge_out_ready_o;
  assign merge_take_o = merge_take;
  assign route_pop = merge_take && merge_out_i.last;
  assign final_stage_o = route_head.final_stage;
  assign last_subband_o = route_head.last_subband;
  assign item_o = route_head.item;
  assign beam_o = route_head.beam;

  // Count the routes of merges before the final stage, whose rows feed the stage buffers
  logic [RouteLevelW-1:0] stage_routes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_routes_q <= '0;
    end else begin
      stage_routes_q <= stage_routes_q
          + RouteLevelW'(route_valid_i && route_ready_o && !route_i.final_stage)
          - RouteLevelW'(route_pop && !route_head.final_stage);
    end
  end

  assign stage_rows_routed_o = stage_routes_q == '0;

  // Advance the write pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      input_pointer_q <= '0;
    end else begin
      if (restart_i || (route_pop && route_head.last_subband)) begin
        write_pointer_q <= '0;
      end else if (merge_take && !route_head.final_stage) begin
        write_pointer_q[route_head.bank] <= write_pointer_q[route_head.bank] + 1'b1;
      end

      // Start the first far stage's output at the bottom of its buffer
      if (input_phase_i && in_take_i && in_data_i.last) begin
        write_pointer_q <= '0;
      end

      if (restart_i) begin
        input_pointer_q <= '0;
      end else if (input_phase_i && in_take_i) begin
        input_pointer_q[in_data_i.subband[0]] <= input_pointer_q[in_data_i.subband[0]] + 1'b1;
      end
    end
  end

  // Send rows to the history writer
  assign history_target_o = input_phase_i ? input_target_i : route_head.target;

  row_word_t stored_row;

  always_comb begin
    history_valid_o = 1'b0;
    stored_row.sample = in_data_i.sample;
    stored_row.count = in_data_i.count;
    history_last_o = in_data_i.row == high_max_i;
    if (input_phase_i) begin
      history_valid_o = in_valid_i && !new_block_i && input_target_i.enable;
    end else begin
      history_valid_o = merge_out_valid_i && busy_o && route_head.target.enable
          && !route_head.final_stage;
      stored_row.sample = merge_out_i.sample;
      stored_row.count = merge_out_i.count;
      history_last_o = merge_out_i.last;
    end
    history_row_o = attach_i ? with_previous(stored_row, previous_i) : stored_row;
  end

  // Select the stage buffer write
  logic write_valid;
  logic write_buffer;
  logic write_bank;
  logic [BufferAddrW-1:0] write_addr;
  row_word_t write_data;
  logic write_valid_q;
  logic write_buffer_q;
  logic write_bank_q;
  logic [BufferAddrW-1:0] write_addr_q;
  row_word_t write_data_q;

  always_comb begin
    write_valid = 1'b0;
    write_buffer = !route_head.source;
    write_bank = route_head.bank;
    write_addr = write_pointer_q[route_head.bank];
    write_data.sample = merge_out_i.sample;
    write_data.count = merge_out_i.count;

    // Write a merged row into the buffer its stage does not read
    if (merge_take && !route_head.final_stage) begin
      write_valid = 1'b1;
      if (route_head.target.enable) begin
        write_data = history_row_o;
      end
    end

    // Write the next item's input into the buffer that the final stage leaves free
    if (input_phase_i && in_take_i) begin
      write_valid = 1'b1;
      write_buffer = input_buffer_i;
      write_bank = in_data_i.subband[0];
      write_addr = input_pointer_q[in_data_i.subband[0]];
      write_data.sample = in_data_i.sample;
      write_data.count = in_data_i.count;
      if (input_target_i.enable) begin
        write_data = history_row_o;
      end
    end
  end

  // Register the write, so that the check-bit encoders and the macro pins start at a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= 1'b0;
      write_buffer_q <= 1'b0;
      write_bank_q   <= 1'b0;
      write_addr_q   <= '0;
    end else begin
      write_valid_q <= write_valid;
      if (write_valid) begin
        write_buffer_q <= write_buffer;
        write_bank_q   <= write_bank;
        write_addr_q   <= write_addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid) begin
      write_data_q <= write_data;
    end
  end

  // Register the merge reads as well, so that every stage buffer port starts at a flop and the
  // reads keep their order against the writes
  logic read_req_q;
  logic read_source_q;
  logic [BufferAddrW-1:0] read_high_addr_q;
  logic [BufferAddrW-1:0] read_low_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_req_q <= 1'b0;
      read_source_q <= 1'b0;
      read_high_addr_q <= '0;
      read_low_addr_q <= '0;
    end else begin
      read_req_q <= merge_ram_req_i;
      if (merge_ram_req_i) begin
        read_source_q <= merge_ram_source_i;
        read_high_addr_q <= merge_high_addr_i;
        read_low_addr_q <= merge_low_addr_i;
      end
    end
  end

  // Drive the stage buffer ports
  always_comb begin
    ram_req_o = '0;
    ram_write_o = '0;
    ram_addr_o = '0;

    // Give every port the registered data, which only the written port takes
    ram_wdata_o = {(Buffers * Banks) {write_data_q}};

    // Read both banks for the merges
    ram_req_o[read_source_q][0] = read_req_q;
    ram_req_o[read_source_q][1] = read_req_q;
    ram_addr_o[read_source_q][0] = read_high_addr_q;
    ram_addr_o[read_source_q][1] = read_low_addr_q;

    // Write the registered row
    if (write_valid_q) begin
      ram_req_o[write_buffer_q][write_bank_q]   = 1'b1;
      ram_write_o[write_buffer_q][write_bank_q] = 1'b1;
      ram_addr_o[write_buffer_q][write_bank_q]  = write_addr_q;
    end
  end

  `NSP_ASSERT(
      InputClearOfMerges,
      input_phase_i && in_take_i |-> !(merge_ram_req_i && merge_ram_source_i == input_buffer_i) && !(merge_take && !route_head.final_stage))
  `NSP_ASSERT(RouteForEveryRow, merge_out_valid_i |-> busy_o)
  `NSP_ASSERT(AttachOnlyAtLevel2, attach_i && history_valid_o |-> history_target_o.level == 2'd2)
  `NSP_ASSERT(RowOfTheRouteItem, merge_out_valid_i |-> merge_out_i.item == route_head.item)
  `NSP_ASSERT(StageRoutesCounted, 32'(stage_routes_q) <= RouteDepth)
  `NSP_ASSERT(
      NoReadWriteClash,
      merge_ram_req_i && merge_take && !route_head.final_stage |-> merge_ram_source_i == route_head.source)
  `NSP_ASSERT(NoRegisteredClash, write_valid_q |-> !(read_req_q && read_source_q == write_buffer_q))

endmodule
