// RFI span release with zero-DM subtraction

`include "nsp_assert.svh"

module nsp_rfi_drain
  import nsp_pkg::*;
  import nsp_rfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // Span ready in the buffer, with its zero-DM means
    input  logic                            span_valid_i,
    output logic                            span_done_o,
    input  span_t                           span_i,
    input  logic  [MaxSpan-1:0][CleanW-1:0] mean_i,

    // Span buffer reads, data one cycle later
    output logic                 read_o,
    output logic [SpanAddrW-1:0] read_addr_o,
    input  logic [SpanCodeW-1:0] read_code_i,

    // Cleaned samples, one beam-grain per item
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output clean_beat_t out_data_o,

    // Buffer errors
    output logic                      error_o,
    output logic                      error_uncorrectable_o,
    output item_header_t              error_header_o,
    output logic         [GroupW-1:0] error_group_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);

  typedef enum logic [2:0] {
    StateIdle,
    StateHeader,
    StateRead,
    StateFlush,
    StateDone
  } state_e;

  // Identity of a beat in the read pipeline
  typedef struct packed {
    logic               valid;
    logic [GroupW-1:0]  group;
    logic [1:0]         grain;
    logic [2:0] sample;
    logic               last;
  } beat_t;

  state_e state_q;
  logic [1:0] grain_q;
  logic [GroupW-1:0] group_q;
  logic [2:0] sample_q;
  beat_t read_q;
  beat_t fetch_q;
  logic [SpanCodeW-1:0] code_q;
  beat_t decode_q;
  clean_word_t decoded_q;
  logic poison_q;
  logic corrected_q;

  logic queue_valid;
  logic queue_ready;
  clean_beat_t queue_data;
  logic queue_out_valid;
  logic out_valid_q;
  logic [QueueLevelW-1:0] queue_level;
  logic [QueueLevelW:0] committed;
  logic issue;
  logic issue_last;
  item_header_t grain_header;

  assign grain_header.beam = span_i.header.beam;
  assign grain_header.grain = span_i.header.grain + GrainW'(grain_q);
  assign grain_header.level = '0;
  assign grain_header.epoch = span_i.header.epoch;
  assign grain_header.state = span_i.header.state;
  assign grain_header.prime_start = span_i.header.prime_start;
  assign grain_header.flush = span_i.header.flush && (grain_q == '0);

  // Reserve queue room for every read in flight
  assign committed = (QueueLevelW + 1)'(queue_level) + (QueueLevelW + 1)'(read_q.valid)
      + (QueueLevelW + 1)'(fetch_q.valid) + (QueueLevelW + 1)'(decode_q.valid);
  assign issue = (state_q == StateRead) && !hold_i
      && (committed < (QueueLevelW + 1)'(QueueDepth - 1));
  assign issue_last = (group_q == span_i.last_group) && (sample_q == 3'(GrainSamples - 1));

  // Walk the span grain by grain, group by group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StateIdle;
      grain_q  <= '0;
      group_q  <= '0;
      sample_q <= '0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (span_valid_i) begin
            grain_q <= '0;
            state_q <= StateHeader;
          end
        end
        StateHeader: begin
          if (queue_ready && !read_q.valid && !fetch_q.valid && !decode_q.valid) begin
            group_q  <= '0;
            sample_q <= '0;
            state_q  <= span_i.header_only ? StateDone : StateRead;
          end
        end
        StateRead: begin
          if (issue) begin
            sample_q <= sample_q + 1'b1;
            if (sample_q == 3'(GrainSamples - 1)) begin
              group_q <= group_q + 1'b1;
            end
            if (issue_last) begin
              state_q <= StateFlush;
            end
          end
        end
        StateFlush: begin
          if (!read_q.valid && !fetch_q.valid && !decode_q.valid) begin
            if (3'(grain_q) + 3'd1 == span_i.grains) begin
              state_q <= StateDone;
            end else begin
              grain_q <= grain_q + 1'b1;
              state_q <= StateHeader;
            end
          end
        end
        StateDone: begin
          state_q <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  assign span_done_o = (state_q == StateDone);
  assign read_o = issue;
  assign read_addr_o = SpanAddrW'({group_q, grain_q, sample_q});

  // Decode the buffer word
  always_ff @(posedge clk_i) begin
    if (read_q.valid) begin
      code_q <= read_code_i;
    end
  end

  logic [SpanGranules*GranuleW-1:0] word_data;
  logic [SpanGranules-1:0] granule_corrected;
  logic [SpanGranules-1:0] granule_uncorrectable;

  for (genvar granule = 0; granule < SpanGranules; granule++) begin : gen_decode
    nsp_secded_72_64_dec u_decode (
        .code_i         (code_q[granule*(GranuleW+CheckW)+:(GranuleW+CheckW)]),
        .data_o         (word_data[granule*GranuleW+:GranuleW]),
        .syndrome_o     (),
        .corrected_o    (granule_corrected[granule]),
        .uncorrectable_o(granule_uncorrectable[granule])
    );
  end

  // Move beats through the read, fetch, decode and subtract stages. The buffer word is registered
  // before its decode, because the wrapper's row select reaches every bit of it through a long
  // buffer tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      fetch_q <= '0;
      decode_q <= '0;
      decoded_q <= '0;
      poison_q <= 1'b0;
      corrected_q <= 1'b0;
    end else begin
      read_q.valid <= issue;
      read_q.group <= group_q;
      read_q.grain <= grain_q;
      read_q.sample <= sample_q;
      read_q.last <= issue_last;
      fetch_q <= read_q;
      decode_q <= fetch_q;
      if (fetch_q.valid) begin
        decoded_q <= clean_word_t'(word_data[$bits(clean_word_t)-1:0]);
        poison_q <= |granule_uncorrectable;
        corrected_q <= |granule_corrected;
      end
    end
  end

  // Subtract the zero-DM mean from every valid channel
  logic [GroupChannels-1:0][CleanW:0] difference;

  always_comb begin
    logic [CleanW-1:0] mean;
    mean = mean_i[{decode_q.grain, decode_q.sample}];
    for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
      difference[channel] = {decoded_q.value[channel][CleanW-1], decoded_q.value[channel]}
          - {mean[CleanW-1], mean};
    end
    queue_valid = 1'b0;
    queue_data = '0;
    queue_data.header = grain_header;
    if (decode_q.valid) begin
      queue_valid = 1'b1;
      queue_data.group = decode_q.group;
      queue_data.sample = SpanIndexW'({decode_q.grain, decode_q.sample});
      queue_data.last_group = (decode_q.group == span_i.last_group);
      queue_data.last = decode_q.last;
      for (int unsigned channel = 0; channel < GroupChannels; channel++) begin
        if (poison_q || !decoded_q.weight[channel]) begin
          queue_data.value[channel]  = '0;
          queue_data.weight[channel] = 1'b0;
        end else if ($signed(difference[channel]) > 9'sd127) begin
          queue_data.value[channel]  = 8'sd127;
          queue_data.weight[channel] = 1'b1;
        end else if ($signed(difference[channel]) < -9'sd128) begin
          queue_data.value[channel]  = -8'sd128;
          queue_data.weight[channel] = 1'b1;
        end else begin
          queue_data.value[channel]  = CleanW'(difference[channel]);
          queue_data.weight[channel] = 1'b1;
        end
      end
    end else if (state_q == StateHeader) begin
      queue_valid = !read_q.valid && !fetch_q.valid;
      queue_data.is_header = 1'b1;
      queue_data.group = span_i.last_group;
      queue_data.last = span_i.header_only;
    end
  end

  nsp_fifo_sync #(
      .Width($bits(clean_beat_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_data),
      .out_valid_o(queue_out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .level_o    (queue_level)
  );

  // Drive out_valid_o from a copy of the queue's valid flag, whose own fanout reaches the queue's
  // pop and every bit of its output load. The copy is set by a push and cleared when the last
  // beat leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= (queue_valid && queue_ready) || (queue_level > QueueLevelW'(1))
          || (out_valid_q && !out_ready_i);
    end
  end

  assign out_valid_o = out_valid_q;

  // Report buffer words that needed correction or were lost
  assign error_o = decode_q.valid && (poison_q || corrected_q);
  assign error_uncorrectable_o = poison_q;
  assign error_header_o = grain_header;
  assign error_group_o = decode_q.group;

  // Check the queue reservation
  `NSP_ASSERT(PaddingReadsZero,
              fetch_q.valid && !(|granule_uncorrectable) |-> word_data[SpanGranules*GranuleW-1:$bits
              (clean_word_t)] == '0)
  `NSP_ASSERT(BeatsAlwaysFit, decode_q.valid |-> queue_ready)
  `NSP_ASSERT(OutValidMatchesQueue, out_valid_o == queue_out_valid)
  `NSP_ASSERT(HeaderOnlyWhenIdlePipeline, queue_valid && queue_data.is_header |-> !decode_q.valid)

endmodule
