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

  localparam int unsigned WindowSpan = WindowWords * WordSamples;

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
    high4_q   <= high_align_q[AlignStages-1];
    low4_q    <= low_align_q[AlignStages-1];
    sample4_q <= window_sample_i;
    aux4_q    <= window_aux_i;
    poison4_q <= window_poison_i;
  end

  // Gather the high half along each row's lag
  row_token_t row4;
  logic [1:0] samples_log2;
  logic [3:0] samples;
  logic [WindowSpan-1:0][ValueW-1:0] slot_value;
  logic [WindowSpan-1:0] slot_poison;
  logic [WindowSpan-1:0][TailCountW-1:0] slot_count;
  logic [PairRows-1:0][GrainSamples-1:0][ValueW-1:0] high_value;
  logic [PairRows-1:0][CountW-1:0] high_count;
  logic [PairRows-1:0] window_poisoned;
  logic [PairRows-1:0] window_zero;

  assign row4 = token4_q.row;
  assign samples_log2 = 2'(3 - row4.header.level);
  assign samples = 4'(GrainSamples >> row4.header.level);

  always_comb begin
    for (int unsigned slot = 0; slot < WindowSpan; slot++) begin
      logic [1:0] word;
      word = token4_q.window_source[slot/WordSamples];
      slot_value[slot] = sample4_q[word][(slot%WordSamples)*ValueW+:ValueW];
      slot_poison[slot] = poison4_q[word];
      slot_count[slot] = (row4.header.level == 2'd2 && slot % WordSamples >= 2)
          ? aux4_q[word][TailCountW+:TailCountW] : aux4_q[word][0+:TailCountW];
    end
  end

  // The window starts at the deeper row's lag, so the first row of a pair starts one slot later
  always_comb begin
    for (int unsigned row = 0; row < PairRows; row++) begin
      logic [PlanRowW-1:0] lag;
      logic [PlanRowW-1:0] distance;
      logic [PlanRowW-1:0] items_back;
      logic [PlanRowW-1:0] item_lag;
      logic [PlanRowW-1:0] item_lag_ceiling;
      logic [3:0] start;
      logic [3:0] window_slot;
      logic [3:0] count_slot;
      lag = row4.dt_low + PlanRowW'(row);
      start = 4'(token4_q.window_offset) + ((row == 0 && row4.pair) ? 4'd1 : 4'd0);
      item_lag = ((lag << 1) + PlanRowW'(samples)) >> (3'(samples_log2) + 3'd1);
      item_lag_ceiling = (lag + PlanRowW'(samples) - 1'b1) >> samples_log2;
      window_poisoned[row] = token4_q.position_poison && lag != '0;
      for (int unsigned k = 0; k < GrainSamples; k++) begin
        distance = lag - PlanRowW'(k);
        items_back = (distance + PlanRowW'(samples) - 1'b1) >> samples_log2;
        window_slot = start + 4'(k);
        high_value[row][k] = '0;
        if (PlanRowW'(k) < lag) begin
          if ((AgeW + 1)'(items_back) <= (AgeW + 1)'(token4_q.history_age)
              && !token4_q.history_absent) begin
            high_value[row][k] = slot_value[window_slot];
            if (k < 32'(samples) && slot_poison[window_slot]) begin
              window_poisoned[row] = 1'b1;
            end
          end
        end else begin
          high_value[row][k] = high4_q.value[3'(PlanRowW'(k)-lag)];
        end
      end

      // Take the count of the item nearest the lag
      count_slot = start + ((item_lag == item_lag_ceiling) ? 4'd0 : samples - 4'd1);
      if (item_lag == '0) begin
        high_count[row] = high4_q.count;
      end else if ((AgeW + 1)'(item_lag) > (AgeW + 1)'(token4_q.history_age)
          || token4_q.history_absent) begin
        high_count[row] = '0;
      end else begin
        high_count[row] = CountW'(slot_count[count_slot]);
        if (slot_poison[count_slot]) begin
          window_poisoned[row] = 1'b1;
        end
      end
      window_zero[row] = window_poisoned[row] || (token4_q.region_error && lag != '0);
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
      sum5_q[row].count <= low4_q[row].count + (window_zero[row] ? '0 : high_count[row]);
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

endmodule
