// Near merge datapath

`include "nsp_assert.svh"

module nsp_fdmt_near_merge
  import nsp_pkg::*;
  import nsp_fdmt_near_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input row_entry_t                high_row_i,
    input row_entry_t [PairRows-1:0] low_row_i,

    input logic                                             window_valid_i,
    input access_token_t                                    window_token_i,
    input logic          [WindowWords-1:0][SampleWordW-1:0] window_sample_i,
    input logic          [WindowWords-1:0][       AuxW-1:0] window_aux_i,
    input logic          [WindowWords-1:0]                  window_poison_i,

    output logic              write_valid_o,
    output word_write_t [1:0] write_o,
    output logic        [1:0] write_mask_o,

    output logic                       result_valid_o,
    output row_token_t                 result_token_o,
    output row_entry_t  [PairRows-1:0] result_row_o,
    output logic        [PairRows-1:0] result_error_o,
    output error_kind_e [PairRows-1:0] result_kind_o
);

  // Align the current rows with the window
  localparam int unsigned AlignStages = 3;

  row_entry_t high_align_q[AlignStages];
  row_entry_t [PairRows-1:0] low_align_q[AlignStages];

  always_ff @(posedge clk_i) begin
    high_align_q[0] <= high_row_i;
    low_align_q[0]  <= low_row_i;
    for (int unsigned stage = 1; stage < AlignStages; stage++) begin
      high_align_q[stage] <= high_align_q[stage-1];
      low_align_q[stage]  <= low_align_q[stage-1];
    end
  end

  // Resolve every row's gather, count and poison selects from the window token, so that the
  // stage after the window register holds only the gathers, the count compare and the adds.
  typedef enum logic [1:0] {
    SourceZero,
    SourceWindow,
    SourceCurrent
  } source_e;

  typedef struct packed {
    source_e [GrainSamples-1:0]        source;
    logic [GrainSamples-1:0][1:0]      word;
    logic [GrainSamples-1:0][1:0]      lane;
    logic [GrainSamples-1:0][2:0]      current;
    logic [WindowWords-1:0]            poison_words;
    logic                              position_poison;
    logic                              region;
    logic                              older_used;
    logic [1:0]                        older_word;
    logic                              older_upper;
    logic                              newer_current;
    logic                              newer_used;
    logic [1:0]                        newer_word;
    logic                              newer_upper;
  } select_t;

  select_t [PairRows-1:0] select;
  select_t [PairRows-1:0] select4_q;

  // The selects read the row's level, lag and pairing only
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    row_token_t row;
    logic [1:0] samples_log2;
    logic [3:0] window_samples;
    row = window_token_i.row;
    samples_log2 = 2'(3 - row.header.level);
    window_samples = 4'(GrainSamples >> row.header.level);
    for (int unsigned pair_row = 0; pair_row < PairRows; pair_row++) begin
      logic [PlanRowW-1:0] lag;
      logic [PlanRowW-1:0] items_back;
      logic [PlanRowW-1:0] newer_back;
      logic [3:0] start;
      logic [3:0] slot;
      logic [3:0] remainder;
      logic history_usable;
      select[pair_row] = '0;
      lag = row.dt_low + PlanRowW'(pair_row);
      start = 4'(window_token_i.window_offset) + ((pair_row == 0 && row.pair) ? 4'd1 : 4'd0);
      history_usable = !window_token_i.history_absent;
      select[pair_row].position_poison = window_token_i.position_poison && lag != '0;
      select[pair_row].region = window_token_i.region_error && lag != '0;

      // Gather sample k from the tail before the lag and from the current item after it
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        items_back = (lag - PlanRowW'(k) + PlanRowW'(window_samples) - 1'b1) >> samples_log2;
        slot = start + 4'(k);
        select[pair_row].word[k] = window_token_i.window_source[slot[3:2]];
        select[pair_row].lane[k] = slot[1:0];
        select[pair_row].current[k] = 3'(PlanRowW'(k) - lag);
        if (PlanRowW'(k) >= lag) begin
          select[pair_row].source[k] = SourceCurrent;
        end else if ((AgeW + 1)'(items_back) <= (AgeW + 1)'(window_token_i.history_age)
            && history_usable) begin
          select[pair_row].source[k] = SourceWindow;
          if (k < 32'(window_samples)) begin
            select[pair_row].poison_words[select[pair_row].word[k]] = 1'b1;
          end
        end
      end

      // Find the two items that the window reads, one item when the lag is a whole number of items
      items_back = lag >> samples_log2;
      remainder = 4'(lag) & (window_samples - 4'd1);
      newer_back = items_back + PlanRowW'(remainder != '0);
      slot = start;
      select[pair_row].older_word = window_token_i.window_source[slot[3:2]];
      select[pair_row].older_upper = row.header.level == 2'd2 && slot[1];
      select[pair_row].older_used = remainder != '0 && history_usable
          && (AgeW + 1)'(newer_back) <= (AgeW + 1)'(window_token_i.history_age);
      slot = start + remainder;
      select[pair_row].newer_word = window_token_i.window_source[slot[3:2]];
      select[pair_row].newer_upper = row.header.level == 2'd2 && slot[1];
      select[pair_row].newer_current = items_back == '0;
      select[pair_row].newer_used = items_back == '0 || (history_usable
          && (AgeW + 1)'(items_back) <= (AgeW + 1)'(window_token_i.history_age));
      if (select[pair_row].older_used) begin
        select[pair_row].poison_words[select[pair_row].older_word] = 1'b1;
      end
      if (select[pair_row].newer_used && !select[pair_row].newer_current) begin
        select[pair_row].poison_words[select[pair_row].newer_word] = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the window
  logic valid4_q;
  // The write requests are read here, the read requests were used at issue
  /* verilator lint_off UNUSEDSIGNAL */
  access_token_t token4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  row_entry_t high4_q;
  row_entry_t [PairRows-1:0] low4_q;
  logic [WindowWords-1:0][SampleWordW-1:0] sample4_q;
  logic [WindowWords-1:0][AuxW-1:0] aux4_q;
  logic [WindowWords-1:0] poison4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= window_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    token4_q  <= window_token_i;
    select4_q <= select;
    high4_q   <= high_align_q[AlignStages-1];
    low4_q    <= low_align_q[AlignStages-1];
    sample4_q <= window_sample_i;
    aux4_q    <= window_aux_i;
    poison4_q <= window_poison_i;
  end

  // Gather the high half along each row's lag
  row_token_t row4;
  logic [3:0] samples;
  logic [PairRows-1:0][GrainSamples-1:0][ValueW-1:0] high_value;
  logic [PairRows-1:0][TailCountW-1:0] high_count;
  logic [PairRows-1:0] window_poisoned;
  logic [PairRows-1:0] window_zero;

  assign row4 = token4_q.row;
  assign samples = 4'(GrainSamples >> row4.header.level);

  always_comb begin
    for (int unsigned pair_row = 0; pair_row < PairRows; pair_row++) begin
      select_t chosen;
      logic [TailCountW-1:0] older_count;
      logic [TailCountW-1:0] newer_count;
      chosen = select4_q[pair_row];
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        unique case (chosen.source[k])
          SourceWindow:
          high_value[pair_row][k] = sample4_q[chosen.word[k]][chosen.lane[k]*ValueW+:ValueW];
          SourceCurrent: high_value[pair_row][k] = high4_q.value[chosen.current[k]];
          default: high_value[pair_row][k] = '0;
        endcase
      end

      // Take the larger of the two items' counts
      older_count = chosen.older_upper ? aux4_q[chosen.older_word][TailCountW+:TailCountW]
          : aux4_q[chosen.older_word][0+:TailCountW];
      newer_count = chosen.newer_upper ? aux4_q[chosen.newer_word][TailCountW+:TailCountW]
          : aux4_q[chosen.newer_word][0+:TailCountW];
      if (chosen.newer_current) begin
        newer_count = TailCountW'(high4_q.count);
      end
      if (!chosen.older_used) begin
        older_count = '0;
      end
      if (!chosen.newer_used) begin
        newer_count = '0;
      end
      high_count[pair_row] = (older_count > newer_count) ? older_count : newer_count;

      window_poisoned[pair_row] = chosen.position_poison || |(chosen.poison_words & poison4_q);
      window_zero[pair_row] = window_poisoned[pair_row] || chosen.region;
    end
  end

  // Append the current item to the tail
  logic [SampleWordW-1:0] modify_sample;
  logic [AuxW-1:0] modify_aux;
  logic [TailCountW-1:0] stored_count;

  assign modify_sample = poison4_q[token4_q.modify_source] ? '0 : sample4_q[token4_q.modify_source];
  assign modify_aux = poison4_q[token4_q.modify_source] ? '0 : aux4_q[token4_q.modify_source];
  assign stored_count = TailCountW'(high4_q.count);

  always_comb begin
    write_o = '0;
    for (int unsigned word = 0; word < 2; word++) begin
      write_o[word].bank = token4_q.write[word].bank;
      write_o[word].addr = token4_q.write[word].addr;
      write_o[word].aux  = AuxW'(stored_count);
    end
    unique case (row4.header.level)
      2'd0: begin
        write_o[0].sample = token4_q.write_single ? high4_q.value[7:4] : high4_q.value[3:0];
        write_o[1].sample = high4_q.value[7:4];
      end
      2'd1: write_o[0].sample = high4_q.value[3:0];
      default: begin
        write_o[0].sample = modify_sample;
        write_o[0].aux = modify_aux;
        if (token4_q.write_offset[1]) begin
          write_o[0].sample[2*ValueW+:2*ValueW]  = high4_q.value[1:0];
          write_o[0].aux[TailCountW+:TailCountW] = stored_count;
        end else begin
          write_o[0].sample[0+:2*ValueW] = high4_q.value[1:0];
          write_o[0].aux[0+:TailCountW]  = stored_count;
        end
      end
    endcase
  end

  assign write_valid_o = valid4_q;
  assign write_mask_o  = {token4_q.write[1].valid, token4_q.write[0].valid};

  // Add the halves
  logic valid5_q;
  row_token_t token5_q;
  row_entry_t [PairRows-1:0] sum5_q;
  logic [PairRows-1:0] error5_q;
  error_kind_e [PairRows-1:0] kind5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    token5_q <= row4;
    for (int unsigned row = 0; row < PairRows; row++) begin
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        if (k < 32'(samples)) begin
          sum5_q[row].value[k] <= low4_q[row].value[k]
              + (window_zero[row] ? '0 : high_value[row][k]);
        end else begin
          sum5_q[row].value[k] <= '0;
        end
      end
      sum5_q[row].count <= low4_q[row].count
          + (window_zero[row] ? '0 : CountW'(high_count[row]));
      error5_q[row] <= window_zero[row] && !row4.is_header && (row == 0 || row4.pair);
      kind5_q[row] <= window_poisoned[row] ? ErrUncorrectable : ErrRegion;
    end
  end

  assign result_valid_o = valid5_q;
  assign result_token_o = token5_q;
  assign result_row_o   = sum5_q;
  assign result_error_o = error5_q;
  assign result_kind_o  = kind5_q;

  `NSP_ASSERT(StoredCountFits, valid4_q && !row4.is_header |-> high4_q.count <= CountW'(256))


  // Read before prime start and a poisoned history word
  `NSP_COVER(CoverNearBeforePrimeStart, window_valid_i && window_token_i.history_absent)
  `NSP_COVER(CoverNearPoisoned, valid4_q && window_poisoned != '0)

endmodule
