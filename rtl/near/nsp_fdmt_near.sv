// Near transform engine

`include "nsp_assert.svh"

module nsp_fdmt_near
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
    parameter int unsigned Level0Words = NearLevel0Words,
    parameter int unsigned Level1Words = NearLevel1Words,
    parameter int unsigned Level2Words = NearLevel2Words,
    parameter int unsigned Level0Slots = NearLevel0Slots,
    parameter int unsigned Level1Slots = NearLevel1Slots,
    parameter int unsigned Level2Slots = NearLevel2Slots
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input config_t [NumEpochs-1:0] config_i,

    input  logic init_i,
    output logic init_done_o,

    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  ladder_beat_t in_data_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output row_beat_t out_data_o,

    output plan_read_t  plan_read_o,
    input  logic        plan_ready_i,
    input  logic        plan_valid_i,
    input  plan_entry_t plan_data_i,

    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,

    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned OutputDepth = 16;
  localparam int unsigned OutputLevelW = $clog2(OutputDepth + 1);
  localparam level_sizes_t LevelWords = {32'(Level2Words), 32'(Level1Words), 32'(Level0Words)};
  localparam level_sizes_t LevelSlots = {32'(Level2Slots), 32'(Level1Slots), 32'(Level0Slots)};
  localparam int unsigned HistoryDepth = level_total(LevelWords) / Banks;
  localparam int unsigned PositionDepth = level_total(LevelSlots) / 2;
  localparam int unsigned ScrubRams = 2 * Banks + 2;
  localparam int unsigned ScrubDepth = (HistoryDepth > PositionDepth) ? HistoryDepth : PositionDepth;
  localparam int unsigned ScrubAddrW = $clog2(ScrubDepth);
  localparam int unsigned HistoryAddrW = $clog2(HistoryDepth);
  localparam int unsigned PositionAddrW = $clog2(PositionDepth);
  localparam int unsigned Flight = 6;
  localparam int unsigned BeatCountW = 5;

  typedef struct packed {
    logic                   row;
    logic                   output_beat;
    logic [StageW-1:0]      stage;
    logic                   pair;
    logic [BufferAddrW-1:0] write_addr;
  } flight_t;

  logic init_done;
  logic [ScrubRams-1:0] scrub_req;
  logic [ScrubAddrW-1:0] scrub_addr;
  logic [ScrubRams-1:0] scrub_gnt;
  logic [ScrubRams-1:0] scrub_error;
  logic [ScrubRams-1:0] scrub_uncorrectable;
  logic [ScrubRams-1:0][ScrubAddrW-1:0] scrub_find_addr;
  logic [2*Banks-1:0][HistoryAddrW-1:0] history_error_addr;
  logic [1:0][PositionAddrW-1:0] position_error_addr;
  logic locate_init_done;
  logic history_init_done;
  logic init_done_d;
  logic init_done_q;

  assign init_done   = locate_init_done && history_init_done;

  // Register the end of initialization, because the done flags of every RAM otherwise reach
  // init_done_o and in_ready_o through one wide AND. The flag rises a cycle after the last walk
  // finishes and falls in the cycle after init_i, as the walks do.
  assign init_done_d = !init_i && init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_d;
    end
  end

  assign init_done_o = init_done_q;

  // Input loader
  logic loading_q;
  logic loading_d;
  logic item_pending_q;
  logic item_pending_d;
  item_header_t item_header_q;
  logic item_header_only_q;
  logic [3:0] item_channels_log2_q;
  logic item_plan_bank_q;
  logic [3:0] item_beams_log2_q;
  logic item_taken;
  logic [LevelW-1:0] load_level_q;
  logic [BlockW-1:0] load_blocks_q;
  logic [BlockW-1:0] load_block_q;
  logic [BeatCountW-1:0] load_beats_q;
  logic load_half_q;
  logic load_half_d;
  logic [1:0] half_full_q;
  logic [1:0] half_full_d;
  logic [1:0] half_release;
  logic block_end;
  logic in_ready_q;
  logic in_accept;
  logic header_accept;
  logic beat_accept;
  logic [BeatCountW-1:0] block_beats;
  // Only the beam count, channel count and plan bank of the epoch are read
  /* verilator lint_off UNUSEDSIGNAL */
  config_t item_config;
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_config = config_i[in_data_i.header.epoch];
  assign block_beats = BeatCountW'(2 * GrainSamples) >> load_level_q;
  assign in_accept = in_valid_i && in_ready_o;
  assign header_accept = in_accept && !loading_q;
  assign beat_accept = in_accept && loading_q;
  assign block_end = beat_accept && load_beats_q + 1'b1 == block_beats;

  // Step the loader's flags
  always_comb begin
    loading_d = loading_q;
    item_pending_d = item_pending_q && !item_taken;
    load_half_d = load_half_q;
    half_full_d = half_full_q & ~half_release;
    if (header_accept) begin
      item_pending_d = 1'b1;
      loading_d = !in_data_i.last;
    end
    if (block_end) begin
      half_full_d[load_half_q] = 1'b1;
      load_half_d = !load_half_q;
      if (load_block_q + 1'b1 == load_blocks_q) begin
        loading_d = 1'b0;
      end
    end
  end

  // Register in_ready_o from the loader's next flags and the next end of initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= init_done_d && (loading_d ? !half_full_d[load_half_d] : !item_pending_d);
    end
  end

  assign in_ready_o = in_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      item_pending_q <= 1'b0;
      item_header_q <= '0;
      item_header_only_q <= 1'b0;
      item_channels_log2_q <= '0;
      item_plan_bank_q <= 1'b0;
      item_beams_log2_q <= '0;
      load_level_q <= '0;
      load_blocks_q <= '0;
      load_block_q <= '0;
      load_beats_q <= '0;
      load_half_q <= 1'b0;
      half_full_q <= '0;
    end else begin
      loading_q <= loading_d;
      item_pending_q <= item_pending_d;
      load_half_q <= load_half_d;
      half_full_q <= half_full_d;
      if (header_accept) begin
        item_header_q <= in_data_i.header;
        item_header_only_q <= in_data_i.last;
        item_channels_log2_q <= item_config.channels_log2;
        item_plan_bank_q <= item_config.plan_bank;
        item_beams_log2_q <= item_config.beams_log2;
        load_level_q <= in_data_i.header.level;
        load_blocks_q <= BlockW'(1) << (item_config.channels_log2 - 4'd6);
        load_block_q <= '0;
        load_beats_q <= '0;
      end
      if (beat_accept) begin
        load_beats_q <= load_beats_q + 1'b1;
      end
      if (block_end) begin
        load_beats_q <= '0;
        load_block_q <= load_block_q + 1'b1;
      end
    end
  end

  // Stage-0 channels of two blocks
  logic [1:0][NearChannels-1:0][GrainSamples-1:0][ValueW-1:0] channel_value_q;
  logic [1:0][NearChannels-1:0][CountW-1:0] channel_count_q;

  // Decode the write enable of every channel word. Each word has its own enable so that synthesis
  // sees small registers instead of one write cell across the whole array.
  always_ff @(posedge clk_i) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned channel = 0; channel < NearChannels; channel++) begin
        int unsigned lane;
        logic selected;
        lane = channel % GroupChannels;
        selected = beat_accept && load_half_q == 1'(half)
            && in_data_i.group[0] == 1'(channel / GroupChannels);

        // Store the sample
        for (int unsigned index = 0; index < GrainSamples; index++) begin
          if (selected && in_data_i.sample == LevelSampleW'(index)) begin
            channel_value_q[half][channel][index] <= ValueW'(signed'(in_data_i.value[lane]));
          end
        end

        // Count the valid samples
        if (selected) begin
          if (in_data_i.sample == '0) begin
            channel_count_q[half][channel] <= CountW'(in_data_i.weight[lane]);
          end else begin
            channel_count_q[half][channel] <= channel_count_q[half][channel]
                + CountW'(in_data_i.weight[lane]);
          end
        end
      end
    end
  end

  // Row generator
  logic row_valid;
  logic row_ready;
  row_token_t row_token;

  nsp_fdmt_near_rows u_rows (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .item_valid_i(item_pending_q),
      .item_ready_o(item_taken),
      .item_header_i(item_header_q),
      .item_header_only_i(item_header_only_q),
      .item_channels_log2_i(item_channels_log2_q),
      .item_plan_bank_i(item_plan_bank_q),
      .item_beams_log2_i(item_beams_log2_q),
      .half_full_i(half_full_q),
      .plan_read_o(plan_read_o),
      .plan_ready_i(plan_ready_i),
      .plan_valid_i(plan_valid_i),
      .plan_data_i(plan_data_i),
      .out_valid_o(row_valid),
      .out_ready_i(row_ready),
      .out_token_o(row_token)
  );

  // History locator
  logic access_valid;
  logic access_ready;
  access_token_t access_token;

  nsp_fdmt_near_locate #(
      .LevelWords(LevelWords),
      .LevelSlots(LevelSlots)
  ) u_locate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(locate_init_done),
      .in_valid_i(row_valid),
      .in_ready_o(row_ready),
      .in_token_i(row_token),
      .out_valid_o(access_valid),
      .out_ready_i(access_ready),
      .out_token_o(access_token),
      .scrub_req_i(scrub_req[2*Banks+:2]),
      .scrub_addr_i(PositionAddrW'(scrub_addr)),
      .scrub_gnt_o(scrub_gnt[2*Banks+:2]),
      .scrub_error_o(scrub_error[2*Banks+:2]),
      .scrub_uncorrectable_o(scrub_uncorrectable[2*Banks+:2]),
      .scrub_error_addr_o(position_error_addr)
  );

  // Decide whether the head token may start. Every check is formed a cycle ahead and registered,
  // for the head that stays or for the token that replaces it, so the issue cycle holds only the
  // bank choice.
  flight_t [Flight:1] flight_q;
  logic [OutputLevelW-1:0] output_level;
  logic [3:0] rows_next;
  logic error_issue_room;
  logic issue_allowed;
  logic issue;
  logic head_valid;
  logic stage_busy_q;
  logic output_room_q;
  logic output_taken;
  // The issue stage reads the head's stage, addresses and flags only
  /* verilator lint_off UNUSEDSIGNAL */
  access_token_t head_access;
  row_token_t head;
  row_token_t next;
  /* verilator lint_on UNUSEDSIGNAL */
  flight_t head_flight;

  assign head = head_access.row;
  assign next = access_token.row;
  assign head_flight = '{
          row: !head.is_header,
          output_beat: head.is_header || head.stage == 3'(NearStages),
          stage: head.stage,
          pair: head.pair,
          write_addr: head.write_addr
      };

  // A row still in flight blocks only a token of the next stage that reads it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_flight(flight_t entry, row_token_t token);
    logic [BufferAddrW-1:0] written_addr;
    logic hit;
    hit = 1'b0;
    for (int unsigned written = 0; written < PairRows; written++) begin
      written_addr = entry.write_addr + BufferAddrW'(written);
      if ((written == 0 || entry.pair)
          && (written_addr == token.high_addr || written_addr == token.low_addr
              || (token.pair && written_addr == token.low_addr + 1'b1))) begin
        hit = 1'b1;
      end
    end
    return entry.row && entry.stage + 1'b1 == token.stage && hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic busy_stay;
  logic busy_next;
  logic [OutputLevelW:0] output_pending;
  logic [2:0] output_fits;
  logic issue_output;

  always_comb begin
    busy_stay = 1'b0;
    busy_next = head_valid && reads_flight(head_flight, next);
    output_pending = (OutputLevelW + 1)'(output_level);
    rows_next = 4'd1;
    for (int unsigned stage = 1; stage < Flight; stage++) begin
      busy_stay = busy_stay || reads_flight(flight_q[stage], head);
      busy_next = busy_next || reads_flight(flight_q[stage], next);
      rows_next = rows_next + 4'(flight_q[stage].row);
    end
    for (int unsigned stage = 1; stage <= Flight; stage++) begin
      output_pending = output_pending + (OutputLevelW + 1)'(flight_q[stage].output_beat);
    end
  end

  // Count the output beats pending next cycle: one fewer for a beat taken, one more for an issue
  assign issue_output = issue && head_flight.output_beat;

  always_comb begin
    for (int unsigned step = 0; step < 3; step++) begin
      output_fits[step] = output_pending + (OutputLevelW + 1)'(step) <= (OutputLevelW + 1)'(OutputDepth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_busy_q  <= 1'b0;
      output_room_q <= 1'b0;
    end else begin
      stage_busy_q  <= (issue || !head_valid) ? busy_next : busy_stay;
      output_room_q <= output_fits[2'(issue_output)+2'(!output_taken)];
    end
  end

  assign issue_allowed = output_room_q && error_issue_room
      && (head.is_header || head.stage == 3'd1 || !stage_busy_q);

  // History banks
  logic window_valid;
  access_token_t window_token;
  logic [WindowWords-1:0][SampleWordW-1:0] window_sample;
  logic [WindowWords-1:0][AuxW-1:0] window_aux;
  logic [WindowWords-1:0] window_poison;
  logic [WindowWords-1:0] window_corrected;
  logic write_valid;
  word_write_t [1:0] write;
  logic [1:0] write_mask;

  nsp_fdmt_near_history #(
      .LevelWords(LevelWords)
  ) u_history (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .init_done_o(history_init_done),
      .in_valid_i(access_valid),
      .in_ready_o(access_ready),
      .in_token_i(access_token),
      .issue_allowed_i(issue_allowed),
      .head_valid_o(head_valid),
      .head_token_o(head_access),
      .issue_o(issue),
      .window_valid_o(window_valid),
      .window_token_o(window_token),
      .window_sample_o(window_sample),
      .window_aux_o(window_aux),
      .window_poison_o(window_poison),
      .window_corrected_o(window_corrected),
      .write_valid_i(write_valid),
      .write_i(write),
      .write_mask_i(write_mask),
      .scrub_req_i(scrub_req[2*Banks-1:0]),
      .scrub_addr_i(HistoryAddrW'(scrub_addr)),
      .scrub_gnt_o(scrub_gnt[2*Banks-1:0]),
      .scrub_error_o(scrub_error[2*Banks-1:0]),
      .scrub_uncorrectable_o(scrub_uncorrectable[2*Banks-1:0]),
      .scrub_error_addr_o(history_error_addr)
  );

  // Track issued tokens until their result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q[1] <= head_flight;
      flight_q[1].row <= issue && head_flight.row;
      flight_q[1].output_beat <= issue_output;
      for (int unsigned stage = 2; stage <= Flight; stage++) begin
        flight_q[stage] <= flight_q[stage-1];
      end
    end
  end

  // Release a channel block once its last stage-1 row has read it
  assign half_release[0] = issue && !head.is_header && head.channel_release && !head.channel_half;
  assign half_release[1] = issue && !head.is_header && head.channel_release && head.channel_half;

  // Stage buffers. Rows alternate between two banks by address, so a pair of adjacent rows reads
  // and writes in one cycle, and the high half reads its own copy.
  localparam int unsigned BankRows = (BufferDepth + 1) / 2;
  localparam int unsigned BankRowW = $clog2(BankRows);

  logic [1:0][1:0] buffer_write;
  logic [1:0][BankRowW-1:0] buffer_write_row;
  row_entry_t [1:0] buffer_write_data;
  logic buffer_read;
  logic [1:0][BankRowW-1:0] high_read_row;
  logic [1:0][BankRowW-1:0] low_read_row;
  row_entry_t high_read_data[2][2];
  row_entry_t low_read_data[2][2];

  assign buffer_read = issue && !head.is_header && head.stage != 3'd1;

  always_comb begin
    logic [BufferAddrW:0] next_low;
    next_low = (BufferAddrW + 1)'(head.low_addr) + 1'b1;
    high_read_row[0] = BankRowW'(head.high_addr >> 1);
    high_read_row[1] = BankRowW'(head.high_addr >> 1);
    low_read_row[0] = head.low_addr[0] ? BankRowW'(next_low >> 1) : BankRowW'(head.low_addr >> 1);
    low_read_row[1] = BankRowW'(head.low_addr >> 1);
  end

  for (genvar parity = 0; parity < 2; parity++) begin : gen_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      nsp_ram_1r1w #(
          .Width($bits(row_entry_t)),
          .Depth(BankRows)
      ) u_high_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .write_i(buffer_write[parity][bank]),
          .write_addr_i(buffer_write_row[bank]),
          .write_data_i(buffer_write_data[bank]),
          .read_i(buffer_read),
          .read_addr_i(high_read_row[bank]),
          .read_data_o(high_read_data[parity][bank])
      );

      nsp_ram_1r1w #(
          .Width($bits(row_entry_t)),
          .Depth(BankRows)
      ) u_low_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .write_i(buffer_write[parity][bank]),
          .write_addr_i(buffer_write_row[bank]),
          .write_data_i(buffer_write_data[bank]),
          .read_i(buffer_read),
          .read_addr_i(low_read_row[bank]),
          .read_data_o(low_read_data[parity][bank])
      );
    end
  end

  // Read the channels of stage 1
  logic first_stage_q;
  logic source_parity_q;
  logic high_bank_q;
  logic low_bank_q;
  row_entry_t high_channel_q;
  row_entry_t low_channel_q;
  row_entry_t high_row;
  row_entry_t [PairRows-1:0] low_row;

  always_ff @(posedge clk_i) begin
    first_stage_q <= head.stage == 3'd1;
    source_parity_q <= !head.stage[0];
    high_bank_q <= head.high_addr[0];
    low_bank_q <= head.low_addr[0];
    high_channel_q.value <= channel_value_q[head.channel_half][head.high_addr[5:0]];
    high_channel_q.count <= channel_count_q[head.channel_half][head.high_addr[5:0]];
    low_channel_q.value <= channel_value_q[head.channel_half][head.low_addr[5:0]];
    low_channel_q.count <= channel_count_q[head.channel_half][head.low_addr[5:0]];
  end

  // Stage 1 reads one channel for both rows of a pair
  always_comb begin
    if (first_stage_q) begin
      high_row   = high_channel_q;
      low_row[0] = low_channel_q;
      low_row[1] = low_channel_q;
    end else begin
      high_row   = high_read_data[source_parity_q][high_bank_q];
      low_row[0] = low_read_data[source_parity_q][low_bank_q];
      low_row[1] = low_read_data[source_parity_q][!low_bank_q];
    end
  end

  // Merge datapath
  logic result_valid;
  // The result stage reads the item fields, row, stage and write address only
  /* verilator lint_off UNUSEDSIGNAL */
  row_token_t result_token;
  /* verilator lint_on UNUSEDSIGNAL */
  row_entry_t [PairRows-1:0] result_row;
  logic [PairRows-1:0] result_error;
  error_kind_e [PairRows-1:0] result_kind;

  nsp_fdmt_near_merge u_merge (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .high_row_i(high_row),
      .low_row_i(low_row),
      .window_valid_i(window_valid),
      .window_token_i(window_token),
      .window_sample_i(window_sample),
      .window_aux_i(window_aux),
      .window_poison_i(window_poison),
      .write_valid_o(write_valid),
      .write_o(write),
      .write_mask_o(write_mask),
      .result_valid_o(result_valid),
      .result_token_o(result_token),
      .result_row_o(result_row),
      .result_error_o(result_error),
      .result_kind_o(result_kind)
  );

  // Write stage results back for the next stage
  logic result_rows;
  logic result_output;
  logic result_write;
  logic [BufferAddrW:0] next_write;

  assign result_rows = result_valid && !result_token.is_header;
  assign result_output = result_valid
      && (result_token.is_header || result_token.stage == 3'(NearStages));
  assign result_write = result_rows && result_token.stage != 3'(NearStages);
  assign next_write = (BufferAddrW + 1)'(result_token.write_addr) + 1'b1;

  always_comb begin
    logic odd;
    odd = result_token.write_addr[0];
    buffer_write = '0;
    buffer_write[result_token.stage[0]][odd] = result_write;
    buffer_write[result_token.stage[0]][!odd] = result_write && result_token.pair;
    buffer_write_row[0] = odd ? BankRowW'(next_write >> 1) : BankRowW'(result_token.write_addr >> 1);
    buffer_write_row[1] = BankRowW'(result_token.write_addr >> 1);
    buffer_write_data[0] = odd ? result_row[1] : result_row[0];
    buffer_write_data[1] = odd ? result_row[0] : result_row[1];
  end

  // Output beats, two rows a token, one beat a cycle
  typedef struct packed {
    logic [PairRows-1:0]      mask;
    row_beat_t [PairRows-1:0] beat;
  } output_pair_t;

  output_pair_t output_pair;
  logic output_room;

  always_comb begin
    output_pair = '0;
    if (result_token.is_header) begin
      output_pair.mask = 2'b01;
      output_pair.beat[0].is_header = 1'b1;
      output_pair.beat[0].header = result_token.header;
      output_pair.beat[0].last = result_token.header_only;
    end else begin
      output_pair.mask = {result_token.pair, 1'b1};
      for (int unsigned row = 0; row < PairRows; row++) begin
        output_pair.beat[row].subband = PlanIndexW'(result_token.block);
        output_pair.beat[row].row = RowW'(result_token.dt + PlanRowW'(row));
        output_pair.beat[row].sample = result_row[row].value;
        output_pair.beat[row].count = result_row[row].count;
      end
      if (result_token.pair) begin
        output_pair.beat[1].last = result_token.item_last;
      end else begin
        output_pair.beat[0].last = result_token.item_last;
      end
    end
  end

  nsp_fdmt_near_output #(
      .Depth(OutputDepth)
  ) u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (result_output),
      .in_ready_o  (output_room),
      .in_mask_i   (output_pair.mask),
      .in_beat_i   (output_pair.beat),
      .level_o     (output_level),
      .pair_taken_o(output_taken),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_data_o  (out_data_o)
  );

  // Walk every word of the history and pointer RAMs
  logic scrub_room;
  scrub_answer_t scrub_answer;

  nsp_scrub_walk #(
      .NumRams(ScrubRams),
      .Depth  (ScrubDepth),
      .Spacing(4),
      .Depths ({32'(PositionDepth), 32'(PositionDepth), {(2 * Banks) {32'(HistoryDepth)}}})
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && !scrub_answer_o.gnt && init_done && scrub_room),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge, because the walk's grant depends on the
  // functional requests of the same cycle. The request is masked in the cycle of a registered
  // grant, which nsp_ctrl still holds, so every request is granted once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  always_comb begin
    for (int unsigned ram = 0; ram < ScrubRams; ram++) begin
      scrub_find_addr[ram] = (ram < 2 * Banks) ? ScrubAddrW'(history_error_addr[ram])
          : ScrubAddrW'(position_error_addr[ram-2*Banks]);
    end
  end

  // Report zeroed windows, corrected words and scrub finds
  nsp_fdmt_near_errors #(
      .ScrubRams (ScrubRams),
      .ScrubAddrW(ScrubAddrW)
  ) u_errors (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rows_next_i(rows_next),
      .issue_room_o(error_issue_room),
      .result_valid_i(result_rows),
      .result_pair_i(result_token.pair),
      .result_error_i(result_error),
      .result_kind_i(result_kind),
      .result_header_i(result_token.header),
      .window_valid_i(window_valid && !window_token.row.is_header),
      .window_corrected_i((|window_corrected) || window_token.position_corrected),
      .window_header_i(window_token.row.header),
      .scrub_error_i(scrub_error),
      .scrub_uncorrectable_i(scrub_uncorrectable),
      .scrub_addr_i(scrub_find_addr),
      .scrub_room_o(scrub_room),
      .error_valid_o(error_valid_o),
      .error_ready_i(error_ready_i),
      .error_o(error_o)
  );

  // Every near error covers the grain of its item
  assign error_span_o = '0;

`ifndef SYNTHESIS
  // Recheck the stage hazard of an issued token against every row in flight
  logic head_hazard;

  always_comb begin
    head_hazard = 1'b0;
    for (int unsigned stage = 1; stage <= Flight; stage++) begin
      head_hazard = head_hazard || reads_flight(flight_q[stage], head);
    end
  end

  `NSP_ASSERT(IssueClearOfFlight, issue && !head.is_header && head.stage != 3'd1 |-> !head_hazard)
`endif

  `NSP_ASSERT(InputBeatAfterHeader, beat_accept |-> !in_data_i.is_header)
  `NSP_ASSERT(InputHeaderFirst, header_accept |-> in_data_i.is_header)
  `NSP_ASSERT(OutputHasRoom, result_output |-> output_room)
  `NSP_ASSERT(ResultFollowsIssue, result_valid |-> $past(issue, Flight))
  `NSP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(OutputKnown, out_valid_o |-> !$isunknown(out_data_o))
  `NSP_ASSERT_KNOWN(OutputValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(InputReadyKnown, in_ready_o)
  `NSP_ASSERT(InitDoneAfterWalks, init_done_o |-> init_done)
  `NSP_ASSERT(
      InputReadyMatchesLoader,
      in_ready_o == (init_done_o && (loading_q ? !half_full_q[load_half_q] : !item_pending_q)))

endmodule
