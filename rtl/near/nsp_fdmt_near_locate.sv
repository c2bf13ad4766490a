// Near history locator

`include "nsp_assert.svh"

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_fdmt_near_locate
  import nsp_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
    parameter  level_sizes_t LevelWords    = {32'(3 << 11), 32'(3 << 11), 32'(1 << 13)},
    parameter  level_sizes_t LevelSlots    = {32'(3 << 10), 32'(3 << 10), 32'(1 << 12)},
    localparam int unsigned  PositionDepth = level_total(LevelSlots) / 2,
    localparam int unsigned  PositionAddrW = $clog2(PositionDepth)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  row_token_t in_token_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output access_token_t out_token_o,

    // Patrol scrub of the pointer RAMs
    input  logic [              1:0]                    scrub_req_i,
    input  logic [PositionAddrW-1:0]                    scrub_addr_i,
    output logic [              1:0]                    scrub_gnt_o,
    output logic [              1:0]                    scrub_error_o,
    output logic [              1:0]                    scrub_uncorrectable_o,
    output logic [              1:0][PositionAddrW-1:0] scrub_error_addr_o
);

  localparam int unsigned Delay = 6;
  localparam int unsigned QueueDepth = 10;
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);
  localparam int unsigned FullPositionW = PositionW + 1;

  // Pipeline of tokens and their visit context
  logic [Delay:1] valid_q;
  row_token_t token_q[1:Delay];
  position_word_t context_q;
  logic context_poison_q;

  // Output queue with room reserved for the tokens in flight
  logic queue_ready;
  logic [QueueLevelW-1:0] queue_level;
  logic [QueueLevelW:0] in_flight;
  logic pop;
  logic position_read;
  logic bank_blocked;

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 1; stage <= Delay; stage++) begin
      in_flight = in_flight + (QueueLevelW + 1)'(valid_q[stage]);
    end
  end

  // Read the write pointer at the first row of every visit
  logic position_write;
  logic position_write_bank;
  logic [PositionAddrW-1:0] position_write_addr;
  position_word_t position_write_data;
  logic [PositionAddrW-1:0] position_read_addr;
  logic [1:0] position_init_done;
  logic [1:0] position_rvalid;
  position_word_t position_rdata[2];
  logic [1:0] position_rpoison;
  logic [1:0] position_corrected;

  // Each level's share of a bank follows the share of the level below
  localparam level_sizes_t SlotStarts = level_starts(LevelSlots, 2);
  localparam level_sizes_t WordStarts = level_starts(LevelWords, Banks);

  // The address uses the token's level, beam, slot and beam count only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PositionAddrW-1:0] slot_address(row_token_t token);
    logic [PlanBaseW-1:0] spread;
    spread = ((token.slot >> 1) << token.beams_log2) | PlanBaseW'(token.header.beam);
    return PositionAddrW'(SlotStarts[token.header.level]) + PositionAddrW'(spread);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold pointer writes until their bank is free of reads. Consecutive visits read alternate
  // banks, so a held write waits at most one cycle.
  localparam int unsigned WriteDepth = 8;
  localparam int unsigned WriteIndexW = $clog2(WriteDepth);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);

  position_write_t write_queue_q[WriteDepth];
  logic [WriteIndexW-1:0] write_head_q;
  logic [WriteIndexW-1:0] write_tail_q;
  logic [WriteCountW-1:0] write_count_q;
  logic write_push;
  position_write_t write_entry;

  assign position_read = in_token_i.visit_first && !in_token_i.is_header;
  assign position_read_addr = slot_address(in_token_i);
  assign bank_blocked = write_count_q > WriteCountW'(2);
  assign in_ready_o = init_done_o && !bank_blocked
      && ((QueueLevelW + 1)'(queue_level) + in_flight < (QueueLevelW + 1)'(QueueDepth));
  assign pop = in_valid_i && in_ready_o;
  assign position_write_bank = write_queue_q[write_head_q].bank;
  assign position_write_addr = PositionAddrW'(write_queue_q[write_head_q].addr);
  assign position_write_data = write_queue_q[write_head_q].data;
  assign position_write = write_count_q != '0
      && !(pop && position_read && in_token_i.slot[0] == position_write_bank);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
    end else begin
      write_head_q  <= write_head_q + WriteIndexW'(position_write);
      write_tail_q  <= write_tail_q + WriteIndexW'(write_push);
      write_count_q <= write_count_q + WriteCountW'(write_push) - WriteCountW'(position_write);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      write_queue_q[write_tail_q] <= write_entry;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_position_bank
    logic request;
    logic write;
    logic gnt;
    logic error_valid;
    logic error_uncorrectable;
    logic [PositionAddrW-1:0] error_addr;

    assign write   = position_write && position_write_bank == 1'(bank);
    assign request = write || (pop && position_read && in_token_i.slot[0] == 1'(bank));

    `NSP_ASSERT(OneUserPerBank, !(write && pop && position_read && in_token_i.slot[0] == 1'(bank)))

    nsp_ecc_ram #(
        .DataW($bits(position_word_t)),
        .Depth(PositionDepth)
    ) u_position_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(position_init_done[bank]),
        .req_i(request),
        .write_i(write),
        .addr_i(write ? position_write_addr : position_read_addr),
        .wdata_i(position_write_data),
        .gnt_o(gnt),
        .rvalid_o(position_rvalid[bank]),
        .rdata_o(position_rdata[bank]),
        .rpoison_o(position_rpoison[bank]),
        .scrub_req_i(scrub_req_i[bank]),
        .scrub_addr_i(scrub_addr_i),
        .scrub_gnt_o(scrub_gnt_o[bank]),
        .error_valid_o(error_valid),
        .error_uncorrectable_o(error_uncorrectable),
        .error_addr_o(error_addr)
    );

    // Mark a corrected pointer word, and pass on reports without read data as scrub finds
    assign position_corrected[bank] = error_valid && !error_uncorrectable;
    assign scrub_error_o[bank] = error_valid && !position_rvalid[bank];
    assign scrub_uncorrectable_o[bank] = error_uncorrectable;
    assign scrub_error_addr_o[bank] = error_addr;

    `NSP_ASSERT(PositionGranted, request |-> gnt)
  end

  // The sample banks share the initialization walk timing, so the locator reports for both
  assign init_done_o = &position_init_done;

  // Move tokens down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Delay-1:1], pop};
    end
  end

  always_ff @(posedge clk_i) begin
    token_q[1] <= in_token_i;
    for (int unsigned stage = 2; stage <= Delay; stage++) begin
      token_q[stage] <= token_q[stage-1];
    end
  end

  // Take the visit's pointer from the RAM answer
  // Each stage reads only the fields its step needs
  /* verilator lint_off UNUSEDSIGNAL */
  row_token_t token3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic answer_bank;
  position_word_t visit_context;
  logic visit_poison;
  logic visit_corrected;

  assign token3 = token_q[3];
  assign answer_bank = token3.slot[0];
  assign visit_context = (token3.visit_first && position_rvalid[answer_bank])
      ? position_rdata[answer_bank] : context_q;
  assign visit_poison = (token3.visit_first && position_rvalid[answer_bank])
      ? position_rpoison[answer_bank] : context_poison_q;
  assign visit_corrected = token3.visit_first && position_rvalid[answer_bank]
      && position_corrected[answer_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_q <= '0;
      context_poison_q <= 1'b0;
    end else if (valid_q[3] && token3.visit_first) begin
      context_q <= visit_context;
      context_poison_q <= visit_poison;
    end
  end

  // Find the window start in the tail
  logic [FullPositionW-1:0] tail_samples;
  logic [FullPositionW-1:0] start_raw;
  logic [PositionW-1:0] stored_position;
  logic [TailWordsW-1:0] stored_words;
  logic [PositionW-1:0] write_base;
  logic restart;
  logic [PlanRowW-1:0] deepest_lag;

  // Only the stored tail length is read after the window start is found
  /* verilator lint_off UNUSEDSIGNAL */
  position_word_t context4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic poison4_q;
  logic corrected4_q;
  logic [FullPositionW-1:0] start4_q;
  logic absent4_q;
  logic [PlanRowW-1:0] lag4_q;
  logic [PositionW-1:0] write_base4_q;
  logic [AgeW-1:0] history_age4_q;
  logic [AgeW-1:0] fill_next4_q;

  assign stored_words = visit_context.words;
  assign tail_samples = FullPositionW'({stored_words, 2'b00});
  assign stored_position = (FullPositionW'(visit_context.position) < tail_samples)
      ? visit_context.position : '0;
  assign deepest_lag = token3.dt_low + PlanRowW'(token3.pair);
  assign start_raw = FullPositionW'(stored_position) - FullPositionW'(deepest_lag);
  assign restart = stored_words != token3.words_new || visit_poison;
  assign write_base = restart ? '0 : stored_position;

  always_ff @(posedge clk_i) begin
    context4_q <= visit_context;
    poison4_q <= visit_poison;
    corrected4_q <= visit_corrected;
    start4_q <= start_raw[FullPositionW-1] ? start_raw + tail_samples : start_raw;
    absent4_q <= stored_words == '0 || FullPositionW'(deepest_lag) > tail_samples;
    lag4_q <= deepest_lag;
    write_base4_q <= write_base;
    history_age4_q <= (visit_context.fill < token3.age) ? visit_context.fill : token3.age;
    fill_next4_q <= restart ? AgeW'(1)
        : ((visit_context.fill == '1) ? visit_context.fill : visit_context.fill + 1'b1);
  end

  // Choose the tail words of the window and of the new item
  /* verilator lint_off UNUSEDSIGNAL */
  row_token_t token4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TailWordsW-1:0] words4;
  logic [TailWordsW-1:0] window_first;
  logic [TailWordsW-1:0] window_second;
  logic [TailWordsW-1:0] window_third;
  logic [PlanRowW-1:0] window_samples;
  logic [3:0] history_last;
  logic [3:0] window_end;
  logic [TailWordsW-1:0] write_first;
  logic [TailWordsW-1:0] write_second;
  logic [FullPositionW-1:0] next_position;
  logic [FullPositionW-1:0] new_samples;

  assign token4 = token_q[4];
  assign words4 = context4_q.words;
  assign window_first = TailWordsW'(start4_q >> 2);
  assign window_second = (window_first + 1'b1 == words4) ? '0 : window_first + 1'b1;
  assign window_third = (window_second + 1'b1 == words4) ? '0 : window_second + 1'b1;
  assign window_samples = PlanRowW'(GrainSamples >> token4.header.level) + PlanRowW'(token4.pair);
  assign history_last = (lag4_q < window_samples) ? 4'(lag4_q - 1'b1) : 4'(window_samples - 1'b1);
  assign window_end = 4'(start4_q[1:0]) + history_last;
  assign write_first = TailWordsW'(write_base4_q >> 2);
  assign write_second = (write_first + 1'b1 == token4.words_new) ? '0 : write_first + 1'b1;
  assign new_samples = FullPositionW'({token4.words_new, 2'b00});

  // The new item advances the pointer by its sample count, which is more than a one-word tail
  // holds at level 0, so the sum can pass the tail length twice.
  always_comb begin
    next_position = FullPositionW'(write_base4_q)
        + FullPositionW'(GrainSamples >> token4.header.level);
    if (next_position >= new_samples) begin
      next_position = next_position - new_samples;
    end
    if (next_position >= new_samples) begin
      next_position = next_position - new_samples;
    end
  end

  logic [WindowWords-1:0][TailWordsW-1:0] read_word5_q;
  logic [WindowWords-1:0] read_valid5_q;
  logic [WindowWords-1:0][1:0] window_source5_q;
  logic [1:0] modify_source5_q;
  logic [1:0][TailWordsW-1:0] write_word5_q;
  logic [1:0] write_valid5_q;
  logic write_single5_q;
  logic [1:0] write_offset5_q;
  logic [1:0] window_offset5_q;
  logic absent5_q;
  logic [AgeW-1:0] history_age5_q;
  logic poison5_q;
  logic corrected5_q;
  logic region_ok5_q;
  position_word_t position_next5_q;
  logic [PlanBaseW:0] span_end;
  logic [TailWordsW-1:0] span_words;

  assign span_words = (words4 > token4.words_new) ? words4 : token4.words_new;
  assign span_end   = (PlanBaseW + 1)'(token4.base) + (PlanBaseW + 1)'(span_words);

  always_ff @(posedge clk_i) begin
    logic needs_window;
    logic level2_modify;
    needs_window  = !absent4_q && lag4_q != '0 && !token4.is_header;
    level2_modify = token4.visit_last && token4.header.level == 2'd2 && token4.words_new != '0;
    read_word5_q <= {window_third, window_second, window_first};
    read_valid5_q[0] <= needs_window;
    read_valid5_q[1] <= needs_window && window_end >= 4'd4 && words4 >= 2;
    read_valid5_q[2] <= needs_window && window_end >= 4'd8 && words4 >= 3;
    window_source5_q[0] <= 2'd0;
    window_source5_q[1] <= (words4 >= 2) ? 2'd1 : 2'd0;
    window_source5_q[2] <= (words4 >= 3) ? 2'd2 : 2'd0;
    modify_source5_q <= 2'd2;
    if (level2_modify) begin
      if (needs_window && write_first == window_first) begin
        modify_source5_q <= 2'd0;
      end else if (needs_window && window_end >= 4'd4 && words4 >= 2
          && write_first == window_second) begin
        modify_source5_q <= 2'd1;
      end else begin
        read_word5_q[2]  <= write_first;
        read_valid5_q[2] <= 1'b1;
      end
    end
    write_word5_q <= {write_second, write_first};
    write_valid5_q[0] <= token4.visit_last && token4.words_new != '0 && !token4.is_header;
    write_valid5_q[1] <= token4.visit_last && token4.words_new >= 2 && !token4.is_header
        && token4.header.level == 2'd0;
    write_single5_q <= token4.words_new == 1;
    write_offset5_q <= write_base4_q[1:0];
    window_offset5_q <= start4_q[1:0];
    absent5_q <= absent4_q;
    history_age5_q <= history_age4_q;
    position_next5_q.fill <= fill_next4_q;
    poison5_q <= poison4_q;
    corrected5_q <= corrected4_q;
    region_ok5_q <= span_end <= (PlanBaseW + 1)'(LevelWords[token4.header.level] >> token4.beams_log2)
        && token4.slot < PlanBaseW'(LevelSlots[token4.header.level] >> token4.beams_log2);
    position_next5_q.words <= token4.words_new;
    position_next5_q.position <= PositionW'(next_position);
  end

  // Resolve the bank and address of every word
  row_token_t token5;
  access_token_t access;

  assign token5 = token_q[5];

  // The address uses the token's level, beam, base and beam count only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_request_t word_address(row_token_t token, logic [TailWordsW-1:0] word,
                                                 logic valid);
    logic [PlanBaseW-1:0] offset;
    logic [PlanBaseW-1:0] spread;
    word_request_t request;
    offset = token.base + PlanBaseW'(word);
    spread = ((offset >> BankSelectW) << token.beams_log2) | PlanBaseW'(token.header.beam);
    request.valid = valid;
    request.bank = offset[BankSelectW-1:0];
    request.addr = PlanBaseW'(WordStarts[token.header.level]) + spread;
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  access_token_t access6_q;

  always_comb begin
    access = '0;
    access.row = token5;
    access.position_poison = poison5_q && !token5.is_header;
    access.position_corrected = corrected5_q && !token5.is_header;
    access.region_error = !region_ok5_q && !token5.is_header;
    access.history_absent = absent5_q || !region_ok5_q;
    access.history_age = history_age5_q;
    access.window_offset = window_offset5_q;
    access.window_source = window_source5_q;
    access.modify_source = modify_source5_q;
    for (int unsigned word = 0; word < WindowWords; word++) begin
      access.read[word] =
          word_address(token5, read_word5_q[word], read_valid5_q[word] && region_ok5_q);
    end
    for (int unsigned word = 0; word < 2; word++) begin
      access.write[word] =
          word_address(token5, write_word5_q[word], write_valid5_q[word] && region_ok5_q);
    end
    access.write_single = write_single5_q;
    access.write_offset = write_offset5_q;
  end

  always_ff @(posedge clk_i) begin
    access6_q <= access;
  end

  // Queue the advanced pointer at the last row of every visit
  assign write_push = valid_q[5] && token5.visit_last && !token5.is_header && region_ok5_q;
  assign write_entry.bank = token5.slot[0];
  assign write_entry.addr = PlanBaseW'(slot_address(token5));
  assign write_entry.data = position_next5_q;

  // Queue the resolved tokens
  nsp_fifo_sync #(
      .Width($bits(access_token_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(valid_q[6]),
      .in_ready_o(queue_ready),
      .in_data_i(access6_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o(out_token_o),
      .level_o(queue_level)
  );

  `NSP_ASSERT(QueueHasRoom, valid_q[6] |-> queue_ready)
  `NSP_ASSERT(WriteQueueHasRoom, write_push |-> 32'(write_count_q) < WriteDepth)
  `NSP_ASSERT(
      PositionAnswered,
      valid_q[3] && token_q[3].visit_first && !token_q[3].is_header |-> position_rvalid[token_q[3].slot[0]])
  `NSP_ASSERT_KNOWN(InputReadyKnown, in_ready_o)

endmodule
