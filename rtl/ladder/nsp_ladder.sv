// Time-decimation ladder

`include "nsp_assert.svh"

module nsp_ladder
  import nsp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Buffer initialization
    input  logic init_i,
    output logic init_done_o,

    // Cleaned samples, one beam-grain per item
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  clean_beat_t in_data_i,

    // Level items in work order
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output ladder_beat_t out_data_o,

    // Buffer errors, each covering the grain of its item
    output logic                          error_valid_o,
    input  logic                          error_ready_i,
    output error_event_t                  error_o,
    output logic         [EventSpanW-1:0] error_span_o,

    // Patrol scrub of the buffers
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  // Buffer geometry
  localparam int unsigned Level1Samples = GrainSamples / 2;
  localparam int unsigned Level2Samples = GrainSamples / 4;
  localparam int unsigned Level1Depth = MaxGroups * Level1Samples;
  localparam int unsigned Level2Depth = MaxGroups * Level2Samples;
  localparam int unsigned Level1AddrW = $clog2(Level1Depth);
  localparam int unsigned Level2AddrW = $clog2(Level2Depth);
  localparam int unsigned Level1ValueW = CleanW + 1;
  localparam int unsigned Level2ValueW = CleanW + 2;
  localparam int unsigned Level1WeightW = 2;
  localparam int unsigned Level2WeightW = 3;
  localparam int unsigned Level1FieldW = Level1ValueW + Level1WeightW;
  localparam int unsigned Level2FieldW = Level2ValueW + Level2WeightW;
  localparam int unsigned Level1Granules = (GroupChannels * Level1FieldW + GranuleW - 1) / GranuleW;
  localparam int unsigned Level2Granules = (GroupChannels * Level2FieldW + GranuleW - 1) / GranuleW;
  localparam int unsigned CodeW = GranuleW + CheckW;
  localparam int unsigned OutputDepth = 8;
  localparam int unsigned OutputLevelW = $clog2(OutputDepth + 1);
  localparam int unsigned EventWaitLimit = 2;
  localparam int unsigned EventDepth = EventWaitLimit + 2;
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);
  localparam int unsigned BufferBanks = 9;
  localparam int unsigned BufferDepth = MaxBeamChannels / GroupChannels * MaxSpan / 2
      + MaxBeams * MaxSpan / GrainSamples;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned ScrubRams = 2 + BufferBanks;
  localparam int unsigned ScrubSpacing = 4;

  typedef enum logic [2:0] {
    StatePass,
    StateHeader1,
    StateDrain1,
    StateHeader2,
    StateDrain2
  } state_e;

  typedef logic [GroupChannels-1:0][Level1FieldW-1:0] level1_word_t;
  typedef logic [GroupChannels-1:0][Level2FieldW-1:0] level2_word_t;

  state_e state_q;
  state_e state_d;
  item_header_t header_q;
  logic [GroupW-1:0] last_group_q;

  // Output queue signals
  logic queue_valid;
  logic queue_ready;
  ladder_beat_t queue_data;
  logic [OutputLevelW-1:0] queue_level;

  // Drain read pipeline
  logic [GroupW-1:0] read_group_q;
  logic [1:0] read_sample_q;
  logic read_issue;
  logic read_last;
  logic read1_valid_q;
  logic read2_valid_q;
  logic decode_valid_q;
  logic [GroupW-1:0] stage_group_q;
  logic [1:0] stage_sample_q;
  logic stage_last_q;
  logic stage_level2_q;
  logic [1:0] in_flight;
  logic pipeline_busy;
  logic [OutputLevelW:0] committed;

  // Level buffer events
  logic error_push;
  logic error_push_ready;
  error_event_t error_event;
  logic [EventCountW-1:0] error_count;

  // Buffer initialization
  logic init_busy;
  logic init_done;
  logic [Level1AddrW-1:0] init_addr;
  logic [Level1AddrW-1:0] level1_row_last;
  logic [Level2AddrW-1:0] level2_row_last;
  logic init_level1;
  logic init_level2;
  logic [Level1AddrW-1:0] init_end;
  logic init_done_next;
  logic init_done_q;
  logic in_ready_q;

  // Grain buffer
  logic core_valid;
  logic core_ready;
  clean_beat_t core_data;
  logic buffer_init_done;
  logic buffer_init_done_next;
  logic buffer_in_ready;
  logic buffer_in_ready_next;
  logic buffer_error_valid;
  logic buffer_error_ready;
  error_event_t buffer_error;
  logic [BufferBanks-1:0] buffer_scrub_gnt;

  // Patrol scrub
  logic scrub_allowed;
  logic [ScrubRams-1:0] scrub_req;
  logic [ScrubRams-1:0] scrub_gnt;
  logic [BufferAddrW-1:0] scrub_addr;
  logic [1:0] scrub_read_q;
  logic [BufferAddrW-1:0] scrub_addr_q;
  logic scrub_corrected;
  logic scrub_uncorrectable;

  // Level-0 pass-through and pair sums
  logic in_accept;
  logic in_header;
  logic [2:0] in_sample;
  logic [GroupChannels-1:0][CleanW-1:0] even_value_q;
  logic [GroupChannels-1:0] even_weight_q;
  logic [GroupChannels-1:0][Level1ValueW-1:0] pair1_value_q;
  logic [GroupChannels-1:0][Level1WeightW-1:0] pair1_weight_q;
  level1_word_t level1_word;
  level2_word_t level2_word;
  logic level1_write;
  logic level2_write;
  logic [Level1AddrW-1:0] level1_write_addr;
  logic [Level2AddrW-1:0] level2_write_addr;

  // RAM ports
  logic level1_req;
  logic level2_req;
  logic [Level1AddrW-1:0] level1_addr;
  logic [Level2AddrW-1:0] level2_addr;
  logic [Level1Granules*CodeW-1:0] level1_code;
  logic [Level2Granules*CodeW-1:0] level2_code;
  logic [Level1Granules*CodeW-1:0] level1_read_code;
  logic [Level2Granules*CodeW-1:0] level2_read_code;
  logic [Level1Granules*GranuleW-1:0] level1_read_data;
  logic [Level2Granules*GranuleW-1:0] level2_read_data;
  logic [Level1Granules-1:0] level1_corrected;
  logic [Level1Granules-1:0] level1_uncorrectable;
  logic [Level2Granules-1:0] level2_corrected;
  logic [Level2Granules-1:0] level2_uncorrectable;
  logic [Level2Granules*GranuleW-1:0] decode_data_q;
  logic decode_corrected_q;
  logic decode_uncorrectable_q;

  // Hold one packet span of every beam between nsp_rfi and the ladder
  nsp_ladder_buffer #(
      .FirstRam(2)
  ) u_grain_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (init_i),
      .init_done_o     (buffer_init_done),
      .init_done_next_o(buffer_init_done_next),
      .in_valid_i      (in_valid_i && init_done_o),
      .in_ready_o      (buffer_in_ready),
      .in_ready_next_o (buffer_in_ready_next),
      .in_data_i       (in_data_i),
      .out_valid_o     (core_valid),
      .out_ready_i     (core_ready),
      .out_data_o      (core_data),
      .error_valid_o   (buffer_error_valid),
      .error_ready_i   (buffer_error_ready),
      .error_o         (buffer_error),
      .scrub_req_i     (scrub_req[ScrubRams-1:2]),
      .scrub_addr_i    (scrub_addr),
      .scrub_gnt_o     (buffer_scrub_gnt)
  );

  assign in_header = core_data.is_header;
  assign in_sample = core_data.sample[2:0];
  assign pipeline_busy = read1_valid_q || read2_valid_q || decode_valid_q;
  assign core_ready = (state_q == StatePass) && queue_ready && !pipeline_busy && init_done;
  assign in_accept = core_valid && core_ready;

  // Form the level-1 and level-2 pair sums
  always_comb begin
    for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
      logic [ Level1ValueW-1:0] sum1;
      logic [Level1WeightW-1:0] weight1;
      logic [ Level2ValueW-1:0] sum2;
      logic [Level2WeightW-1:0] weight2;
      sum1 = Level1ValueW'($signed(even_value_q[channel])) +
          Level1ValueW'($signed(core_data.value[channel]));
      weight1 = Level1WeightW'(even_weight_q[channel]) + Level1WeightW'(core_data.weight[channel]);
      sum2 = Level2ValueW'($signed(pair1_value_q[channel])) + Level2ValueW'($signed(sum1));
      weight2 = Level2WeightW'(pair1_weight_q[channel]) + Level2WeightW'(weight1);
      level1_word[channel] = {weight1, sum1};
      level2_word[channel] = {weight2, sum2};
    end
  end

  assign level1_write = in_accept && !in_header && in_sample[0];
  assign level2_write = level1_write && in_sample[1];
  assign level1_write_addr = Level1AddrW'({core_data.group, in_sample[2:1]});
  assign level2_write_addr = Level2AddrW'({core_data.group, in_sample[2]});

  // Hold the even members of each pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_value_q   <= '0;
      even_weight_q  <= '0;
      pair1_value_q  <= '0;
      pair1_weight_q <= '0;
    end else if (in_accept && !in_header) begin
      if (!in_sample[0]) begin
        even_value_q  <= core_data.value;
        even_weight_q <= core_data.weight;
      end else if (!in_sample[1]) begin
        for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
          pair1_value_q[channel]  <= level1_word[channel][Level1ValueW-1:0];
          pair1_weight_q[channel] <= level1_word[channel][Level1FieldW-1:Level1ValueW];
        end
      end
    end
  end

  // Encode buffer words
  logic [Level1Granules*GranuleW-1:0] level1_padded;
  logic [Level2Granules*GranuleW-1:0] level2_padded;
  assign level1_padded = (Level1Granules * GranuleW)'(level1_word);
  assign level2_padded = (Level2Granules * GranuleW)'(level2_word);

  for (genvar granule = 0; granule < Level1Granules; granule++) begin : gen_level1_encode
    nsp_secded_72_64_enc u_encode (
        .data_i(level1_padded[granule*GranuleW+:GranuleW]),
        .code_o(level1_code[granule*CodeW+:CodeW])
    );
  end

  for (genvar granule = 0; granule < Level2Granules; granule++) begin : gen_level2_encode
    nsp_secded_72_64_enc u_encode (
        .data_i(level2_padded[granule*GranuleW+:GranuleW]),
        .code_o(level2_code[granule*CodeW+:CodeW])
    );
  end

  // Buffer RAMs, written in the pass and read in the drains
  // Write a zero word, a valid codeword, to every buffer word after reset, so a scrub never reads
  // a word that no item has written
  assign init_level1 = init_busy && (init_addr <= level1_row_last);
  assign init_level2 = init_busy && (init_addr <= Level1AddrW'(level2_row_last));
  assign init_end = (Level1AddrW'(level2_row_last) > level1_row_last) ? Level1AddrW'(level2_row_last)
      : level1_row_last;

  nsp_init_walk #(
      .AddrW(Level1AddrW)
  ) u_init_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(init_end),
      .busy_o(init_busy),
      .done_o(init_done),
      .addr_o(init_addr)
  );

  // Register the unit's done and ready flags from the next states of both walks and the buffer fill
  assign init_done_next = init_busy ? (init_addr == init_end) : (init_done && !init_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      in_ready_q  <= 1'b0;
    end else begin
      init_done_q <= init_done_next && buffer_init_done_next;
      in_ready_q  <= init_done_next && buffer_in_ready_next;
    end
  end

  assign init_done_o = init_done_q;
  assign in_ready_o = in_ready_q;

  // A scrub read takes a buffer only while no drain read is in flight and no level buffer event
  // waits, so its report, one cycle later, never meets a drain read's report.
  assign scrub_allowed = !pipeline_busy && !read_issue && (error_count == '0) && init_done;
  assign scrub_gnt[0] = scrub_req[0] && scrub_allowed && !level1_write;
  assign scrub_gnt[1] = scrub_req[1] && scrub_allowed && !level2_write;

  assign level1_req = level1_write || (read_issue && (state_q == StateDrain1)) || scrub_gnt[0]
      || init_level1;
  assign level2_req = level2_write || (read_issue && (state_q == StateDrain2)) || scrub_gnt[1]
      || init_level2;
  assign level1_addr = init_busy ? init_addr
                     : level1_write ? level1_write_addr
                     : scrub_gnt[0] ? Level1AddrW'(scrub_addr)
                     : Level1AddrW'({read_group_q, read_sample_q});
  assign level2_addr = init_busy ? Level2AddrW'(init_addr)
                     : level2_write ? level2_write_addr
                     : scrub_gnt[1] ? Level2AddrW'(scrub_addr)
                     : Level2AddrW'({read_group_q, read_sample_q[0]});

  scrub_answer_t scrub_answer;

  assign scrub_gnt[ScrubRams-1:2] = buffer_scrub_gnt;

  // Walk both level buffers, then every bank of the grain buffer. The spacing keeps one grain
  // buffer read in flight, whose find comes three cycles after its grant.
  nsp_scrub_walk #(
      .NumRams(ScrubRams),
      .Depth  (BufferDepth),
      .Depths ({{BufferBanks{32'(BufferDepth)}}, 32'(Level2Depth), 32'(Level1Depth)}),
      .Spacing(ScrubSpacing)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && !scrub_answer_o.gnt),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge and mask the request in the cycle of a registered
  // grant, which nsp_ctrl still holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
    end else begin
      scrub_answer_o <= scrub_answer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_read_q <= '0;
      scrub_addr_q <= '0;
    end else begin
      scrub_read_q <= scrub_gnt[1:0];
      scrub_addr_q <= scrub_addr;
    end
  end

  assign scrub_corrected = scrub_read_q[0] ? |level1_corrected : |level2_corrected;
  assign scrub_uncorrectable = scrub_read_q[0] ? |level1_uncorrectable : |level2_uncorrectable;

  nsp_ram_1rw #(
      .Width(Level1Granules * CodeW),
      .Depth(Level1Depth)
  ) u_level1_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(level1_req),
      .write_i(level1_write || init_level1),
      .addr_i(level1_addr),
      .wdata_i(init_busy ? '0 : level1_code),
      .broadcast_i(init_busy),
      .row_last_o(level1_row_last),
      .rdata_o(level1_read_code)
  );

  nsp_ram_1rw #(
      .Width(Level2Granules * CodeW),
      .Depth(Level2Depth)
  ) u_level2_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(level2_req),
      .write_i(level2_write || init_level2),
      .addr_i(level2_addr),
      .wdata_i(init_busy ? '0 : level2_code),
      .broadcast_i(init_busy),
      .row_last_o(level2_row_last),
      .rdata_o(level2_read_code)
  );

  // Decode buffer words
  for (genvar granule = 0; granule < Level1Granules; granule++) begin : gen_level1_decode
    nsp_secded_72_64_dec u_decode (
        .code_i         (level1_read_code[granule*CodeW+:CodeW]),
        .data_o         (level1_read_data[granule*GranuleW+:GranuleW]),
        .syndrome_o     (),
        .corrected_o    (level1_corrected[granule]),
        .uncorrectable_o(level1_uncorrectable[granule])
    );
  end

  for (genvar granule = 0; granule < Level2Granules; granule++) begin : gen_level2_decode
    nsp_secded_72_64_dec u_decode (
        .code_i         (level2_read_code[granule*CodeW+:CodeW]),
        .data_o         (level2_read_data[granule*GranuleW+:GranuleW]),
        .syndrome_o     (),
        .corrected_o    (level2_corrected[granule]),
        .uncorrectable_o(level2_uncorrectable[granule])
    );
  end

  // Step through the drain addresses
  assign read_last = (read_group_q == last_group_q)
      && (read_sample_q == ((state_q == StateDrain1) ? 2'(Level1Samples - 1)
                                                     : 2'(Level2Samples - 1)));
  assign in_flight = 2'(read1_valid_q) + 2'(read2_valid_q) + 2'(decode_valid_q);
  assign committed = (OutputLevelW + 1)'(queue_level) + (OutputLevelW + 1)'(in_flight);
  assign read_issue = ((state_q == StateDrain1) || (state_q == StateDrain2))
      && (committed < (OutputLevelW + 1)'(OutputDepth - 1))
      && (error_count < EventCountW'(EventWaitLimit));

  // Sequence the item phases
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StatePass: begin
        if (in_accept && core_data.last && !in_header) begin
          state_d = StateHeader1;
        end
      end
      StateHeader1: begin
        if (queue_ready && !pipeline_busy) begin
          state_d = StateDrain1;
        end
      end
      StateDrain1: begin
        if (read_issue && read_last) begin
          state_d = StateHeader2;
        end
      end
      StateHeader2: begin
        if (queue_ready && !pipeline_busy) begin
          state_d = StateDrain2;
        end
      end
      StateDrain2: begin
        if (read_issue && read_last) begin
          state_d = StatePass;
        end
      end
      default: state_d = StatePass;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StatePass;
      header_q <= '0;
      last_group_q <= '0;
      read_group_q <= '0;
      read_sample_q <= '0;
    end else begin
      state_q <= state_d;
      if (in_accept && in_header) begin
        header_q <= core_data.header;
      end
      if (in_accept && !in_header) begin
        last_group_q <= core_data.group;
      end
      if ((state_q == StateHeader1) || (state_q == StateHeader2)) begin
        read_group_q  <= '0;
        read_sample_q <= '0;
      end else if (read_issue) begin
        if (read_sample_q == ((state_q == StateDrain1) ? 2'(Level1Samples - 1)
                                                       : 2'(Level2Samples - 1))) begin
          read_sample_q <= '0;
          read_group_q  <= read_group_q + 1'b1;
        end else begin
          read_sample_q <= read_sample_q + 1'b1;
        end
      end
    end
  end

  // Track reads through the RAM and the decode register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
      decode_valid_q <= 1'b0;
      stage_group_q <= '0;
      stage_sample_q <= '0;
      stage_last_q <= 1'b0;
      stage_level2_q <= 1'b0;
      decode_data_q <= '0;
      decode_corrected_q <= 1'b0;
      decode_uncorrectable_q <= 1'b0;
    end else begin
      read1_valid_q <= read_issue && (state_q == StateDrain1);
      read2_valid_q <= read_issue && (state_q == StateDrain2);
      if (read_issue) begin
        stage_group_q  <= read_group_q;
        stage_sample_q <= read_sample_q;
        stage_last_q   <= read_last;
        stage_level2_q <= (state_q == StateDrain2);
      end
      decode_valid_q <= read1_valid_q || read2_valid_q;
      if (read1_valid_q) begin
        decode_data_q <= (Level2Granules * GranuleW)'(level1_read_data);
        decode_corrected_q <= |level1_corrected;
        decode_uncorrectable_q <= |level1_uncorrectable;
      end else if (read2_valid_q) begin
        decode_data_q <= level2_read_data;
        decode_corrected_q <= |level2_corrected;
        decode_uncorrectable_q <= |level2_uncorrectable;
      end
    end
  end

  // Keep the drain beat identity beside the decode register
  logic [GroupW-1:0] decode_group_q;
  logic [1:0] decode_sample_q;
  logic decode_last_q;
  logic decode_level2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_group_q  <= '0;
      decode_sample_q <= '0;
      decode_last_q   <= 1'b0;
      decode_level2_q <= 1'b0;
    end else if (read1_valid_q || read2_valid_q) begin
      decode_group_q  <= stage_group_q;
      decode_sample_q <= stage_sample_q;
      decode_last_q   <= stage_last_q;
      decode_level2_q <= stage_level2_q;
    end
  end

  // Build the beat for the output queue; drain beats in flight go first
  always_comb begin
    queue_valid = 1'b0;
    queue_data = '0;
    queue_data.header = header_q;
    if (decode_valid_q) begin
      queue_valid = 1'b1;
      queue_data.header.level = decode_level2_q ? LevelW'(2) : LevelW'(1);
      queue_data.header.flush = 1'b0;
      queue_data.group = decode_group_q;
      queue_data.sample = LevelSampleW'(decode_sample_q);
      queue_data.last = decode_last_q;
      for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
        if (decode_uncorrectable_q) begin
          queue_data.value[channel]  = '0;
          queue_data.weight[channel] = '0;
        end else if (decode_level2_q) begin
          queue_data.value[channel] =
              LadderW'($signed(decode_data_q[channel*Level2FieldW+:Level2ValueW]));
          queue_data.weight[channel] =
              decode_data_q[channel*Level2FieldW+Level2ValueW+:Level2WeightW];
        end else begin
          queue_data.value[channel] =
              LadderW'($signed(decode_data_q[channel*Level1FieldW+:Level1ValueW]));
          queue_data.weight[channel] = LadderWeightW'(
              decode_data_q[channel*Level1FieldW+Level1ValueW+:Level1WeightW]);
        end
      end
    end else if ((state_q == StateHeader1) || (state_q == StateHeader2)) begin
      queue_valid = !pipeline_busy;
      queue_data.is_header = 1'b1;
      queue_data.header.level = (state_q == StateHeader1) ? LevelW'(1) : LevelW'(2);
      queue_data.header.flush = 1'b0;
    end else if (state_q == StatePass) begin
      queue_valid = core_valid && !pipeline_busy;
      queue_data.is_header = in_header;
      queue_data.header = core_data.header;
      queue_data.header.level = '0;
      queue_data.group = core_data.group;
      queue_data.sample = LevelSampleW'(in_sample);
      queue_data.last = core_data.last;
      for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
        queue_data.value[channel]  = LadderW'($signed(core_data.value[channel]));
        queue_data.weight[channel] = LadderWeightW'(core_data.weight[channel]);
      end
    end
  end

  // Queue the output; drain reads are issued only with room reserved
  nsp_fifo_sync #(
      .Width($bits(ladder_beat_t)),
      .Depth(OutputDepth)
  ) u_output_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .level_o    (queue_level)
  );

  // Report corrected and uncorrectable level buffer words. A scrub find in a level buffer is not
  // written back, because every level buffer word is written again by the next item before it is
  // read.
  always_comb begin
    error_push = decode_valid_q && (decode_corrected_q || decode_uncorrectable_q);
    error_event.kind = decode_uncorrectable_q ? ErrUncorrectable : ErrCorrectable;
    error_event.unit = UnitLadder;
    error_event.beam = header_q.beam;
    error_event.grain = header_q.grain;
    error_event.detail = DetailW'(decode_group_q);
    if (|scrub_read_q) begin
      error_push = scrub_corrected || scrub_uncorrectable;
      error_event = scrub_find_event(scrub_uncorrectable, UnitLadder, DetailW'(scrub_read_q[1]),
                                     GrainW'(scrub_addr_q));
    end
  end

  // Merge the grain buffer's events behind the level buffers' events into the port register. A
  // drain read is issued while fewer than two level buffer events wait, and the two reads ahead of
  // it may still add theirs, so the level side holds four.
  nsp_ladder_events #(
      .LevelDepth(EventDepth)
  ) u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .level_valid_i (error_push),
      .level_ready_o (error_push_ready),
      .level_event_i (error_event),
      .level_count_o (error_count),
      .buffer_valid_i(buffer_error_valid),
      .buffer_ready_o(buffer_error_ready),
      .buffer_event_i(buffer_error),
      .error_valid_o (error_valid_o),
      .error_ready_i (error_ready_i),
      .error_o       (error_o)
  );

  assign error_span_o = '0;

  // Check the handshakes and the sample order
  logic [2:0] expected_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_sample_q <= '0;
    end else if (in_accept && !in_header) begin
      expected_sample_q <= in_sample + 1'b1;
    end
  end

  `NSP_ASSERT(OutputHoldsWhileStalled, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                       (out_data_o))
  `NSP_ASSERT(DrainBeatsAlwaysFit, decode_valid_q |-> queue_ready)
  `NSP_ASSERT(ErrorsAlwaysFit, error_push |-> error_push_ready)
  `NSP_ASSERT(NoInputDuringInit, init_busy |-> !in_accept && !read_issue)
  `NSP_ASSERT(ScrubAlone, |scrub_read_q |-> !decode_valid_q && $onehot(scrub_read_q))
  `NSP_ASSERT(InputOnlyInPass, in_accept |-> state_q == StatePass)
  `NSP_ASSERT(LastBeatEndsGroups,
              in_accept && !in_header && core_data.last |-> core_data.last_group)
  `NSP_ASSERT(SamplesInOrder, in_accept && !in_header |-> in_sample == expected_sample_q)
  `NSP_ASSERT(InputHoldsWhileStalled, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i
                                                                                             ))
  `NSP_ASSERT(ErrorHoldsWhileStalled, error_valid_o && !error_ready_i |=> error_valid_o && $stable
                                      (error_o))
  `NSP_ASSERT(NoInputBeforeInit, !init_done_o |-> !in_ready_o)
  `NSP_ASSERT(InitDoneAhead, init_done_o == (init_done && buffer_init_done))
  `NSP_ASSERT(InputReadyAhead, in_ready_o == (buffer_in_ready && init_done && buffer_init_done))

endmodule
