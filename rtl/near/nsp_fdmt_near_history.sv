// Near history banks

`include "nsp_assert.svh"

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_fdmt_near_history
  import nsp_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
    parameter  level_sizes_t LevelWords = {32'(3 << 11), 32'(3 << 11), 32'(1 << 13)},
    localparam int unsigned  BankDepth  = level_total(LevelWords) / Banks,
    localparam int unsigned  BankAddrW  = $clog2(BankDepth)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  access_token_t in_token_i,
    input  logic          issue_allowed_i,

    output logic                                             head_valid_o,
    output access_token_t                                    head_token_o,
    output logic                                             issue_o,
    output logic                                             window_valid_o,
    output access_token_t                                    window_token_o,
    output logic          [WindowWords-1:0][SampleWordW-1:0] window_sample_o,
    output logic          [WindowWords-1:0][       AuxW-1:0] window_aux_o,
    output logic          [WindowWords-1:0]                  window_poison_o,
    output logic          [WindowWords-1:0]                  window_corrected_o,

    input logic              write_valid_i,
    input word_write_t [1:0] write_i,
    input logic        [1:0] write_mask_i,

    // Patrol scrub, the sample and count RAM of each bank in turn
    input  logic [  2*Banks-1:0]                scrub_req_i,
    input  logic [BankAddrW-1:0]                scrub_addr_i,
    output logic [  2*Banks-1:0]                scrub_gnt_o,
    output logic [  2*Banks-1:0]                scrub_error_o,
    output logic [  2*Banks-1:0]                scrub_uncorrectable_o,
    output logic [  2*Banks-1:0][BankAddrW-1:0] scrub_error_addr_o
);

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QueueIndexW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned WriteStages = 5;

  // Write queue of single words
  word_write_t queue_q[QueueDepth];
  logic [QueueIndexW-1:0] queue_head_q;
  logic [QueueIndexW-1:0] queue_tail_q;
  logic [QueueCountW-1:0] queue_count_q;

  word_write_t head_write[2];
  logic [1:0] head_present;
  logic [1:0] write_issue;
  logic [QueueCountW-1:0] write_pops;
  logic [QueueCountW-1:0] write_pushes;

  assign head_write[0]   = queue_q[queue_head_q];
  assign head_write[1]   = queue_q[queue_head_q+1'b1];
  assign head_present[0] = queue_count_q != '0;
  assign head_present[1] = queue_count_q > QueueCountW'(1);

  // Hold the head token in a register of its own, so that its start checks can be formed a cycle
  // ahead from the token behind it
  logic head_valid_q;
  access_token_t head_q;
  logic head_load;
  logic head_done;

  assign head_load = !head_valid_q || head_done;
  assign in_ready_o = head_load;
  assign head_valid_o = head_valid_q;
  assign head_token_o = head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= in_token_i;
    end
  end

  // Issue state of the head token
  logic partial_q;
  logic [WindowWords-1:0] issued_q;
  logic [WindowWords-1:0][1:0] age_q;

  // Bank use of the cycle
  logic [Banks-1:0] write_banks;
  logic [Banks-1:0] read_banks;
  logic [WindowWords-1:0] read_now;
  logic head_start_ok;
  logic write_room_q;
  logic [QueueCountW:0] pending_writes;

  // Issue the head's reads in order while their banks are free
  always_comb begin
    logic blocked;
    read_banks = '0;
    read_now = '0;
    blocked = !head_valid_q || (!partial_q && !head_start_ok);
    for (int unsigned word = 0; word < WindowWords; word++) begin
      if (head_q.read[word].valid && !issued_q[word]) begin
        if (blocked || read_banks[head_q.read[word].bank]) begin
          blocked = 1'b1;
        end else begin
          read_now[word] = 1'b1;
          read_banks[head_q.read[word].bank] = 1'b1;
        end
      end
    end
  end

  // Write queued words in order to the banks that the reads leave free. A full queue stops new
  // tokens, so the writes then take every bank.
  always_comb begin
    write_banks = '0;
    write_issue = '0;
    if (head_present[0] && !read_banks[head_write[0].bank]) begin
      write_issue[0] = 1'b1;
      write_banks[head_write[0].bank] = 1'b1;
      if (head_present[1] && head_write[1].bank != head_write[0].bank
          && !read_banks[head_write[1].bank]) begin
        write_issue[1] = 1'b1;
        write_banks[head_write[1].bank] = 1'b1;
      end
    end
  end

  // Reserve queue room for every word write that tokens in flight will push. The check for the
  // next head is registered: the words pending next cycle are those pending now, less the writes
  // issued now, plus the head's writes if it issues now.
  logic [WriteStages:1][1:0] flight_writes_q;
  logic [1:0] head_writes;
  logic [1:0] next_writes;
  logic [1:0] next_pops;
  logic [2:0][2:0] write_fits;

  assign head_writes = {head_q.write[1].valid, head_q.write[0].valid};
  assign next_writes = {in_token_i.write[1].valid, in_token_i.write[0].valid};
  assign next_pops = 2'(write_issue[0]) + 2'(write_issue[1]);

  always_comb begin
    logic [QueueCountW:0] head_need;
    logic [QueueCountW:0] next_need;
    logic [QueueCountW:0] both_need;
    pending_writes = (QueueCountW + 1)'(queue_count_q);
    for (int unsigned stage = 1; stage <= WriteStages; stage++) begin
      pending_writes = pending_writes + (QueueCountW + 1)'(flight_writes_q[stage][0])
          + (QueueCountW + 1)'(flight_writes_q[stage][1]);
    end
    head_need = pending_writes + (QueueCountW + 1)'(head_writes[0])
        + (QueueCountW + 1)'(head_writes[1]);
    next_need = pending_writes + (QueueCountW + 1)'(next_writes[0])
        + (QueueCountW + 1)'(next_writes[1]);
    both_need = head_need + (QueueCountW + 1)'(next_writes[0])
        + (QueueCountW + 1)'(next_writes[1]);
    for (int unsigned popped = 0; popped < 3; popped++) begin
      write_fits[0][popped] = head_need <= (QueueCountW + 1)'(QueueDepth + popped);
      write_fits[1][popped] = next_need <= (QueueCountW + 1)'(QueueDepth + popped);
      write_fits[2][popped] = both_need <= (QueueCountW + 1)'(QueueDepth + popped);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_room_q <= 1'b0;
    end else if (head_done) begin
      write_room_q <= write_fits[2][next_pops];
    end else if (head_valid_q) begin
      write_room_q <= write_fits[0][next_pops];
    end else begin
      write_room_q <= write_fits[1][next_pops];
    end
  end

  assign head_start_ok = issue_allowed_i && init_done_o && write_room_q;
  assign head_done = head_valid_q && (partial_q || head_start_ok)
      && ((read_now | issued_q) == {head_q.read[2].valid, head_q.read[1].valid,
                                    head_q.read[0].valid});
  assign issue_o = head_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
      issued_q <= '0;
      age_q <= '0;
    end else if (head_done) begin
      partial_q <= 1'b0;
      issued_q <= '0;
      age_q <= '0;
    end else if (|read_now) begin
      partial_q <= 1'b1;
      issued_q  <= issued_q | read_now;
      for (int unsigned word = 0; word < WindowWords; word++) begin
        if (issued_q[word]) begin
          age_q[word] <= age_q[word] + 1'b1;
        end
      end
    end
  end

  // Sample and count banks
  logic [Banks-1:0] bank_req;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][BankAddrW-1:0] bank_addr;
  logic [Banks-1:0][SampleWordW-1:0] bank_wsample;
  logic [Banks-1:0][AuxW-1:0] bank_waux;
  logic [Banks-1:0] bank_req_q;
  logic [Banks-1:0] bank_write_q;
  logic [Banks-1:0][BankAddrW-1:0] bank_addr_q;
  logic [Banks-1:0][SampleWordW-1:0] bank_wsample_q;
  logic [Banks-1:0][AuxW-1:0] bank_waux_q;
  logic [Banks-1:0][SampleWordW-1:0] bank_rsample;
  logic [Banks-1:0][AuxW-1:0] bank_raux;
  logic [Banks-1:0] bank_rpoison;
  logic [Banks-1:0] bank_corrected;
  logic [Banks-1:0] bank_rvalid;
  logic [2*Banks-1:0] bank_init_done;

  always_comb begin
    bank_req = '0;
    bank_write = '0;
    bank_addr = '0;
    bank_wsample = '0;
    bank_waux = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (write_issue[slot]) begin
        bank_req[head_write[slot].bank] = 1'b1;
        bank_write[head_write[slot].bank] = 1'b1;
        bank_addr[head_write[slot].bank] = BankAddrW'(head_write[slot].addr);
        bank_wsample[head_write[slot].bank] = head_write[slot].sample;
        bank_waux[head_write[slot].bank] = head_write[slot].aux;
      end
    end
    for (int unsigned word = 0; word < WindowWords; word++) begin
      if (read_now[word]) begin
        bank_req[head_q.read[word].bank]  = 1'b1;
        bank_addr[head_q.read[word].bank] = BankAddrW'(head_q.read[word].addr);
      end
    end
  end

  // Register the bank requests. The issue decision and the write select take most of a cycle, so
  // the SECDED encoders and the macro pins start at these flops, and every read and write reaches
  // its bank one cycle after the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_req_q   <= '0;
      bank_write_q <= '0;
    end else begin
      bank_req_q   <= bank_req;
      bank_write_q <= bank_write;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_addr_q <= bank_addr;
    bank_wsample_q <= bank_wsample;
    bank_waux_q <= bank_waux;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic sample_poison;
    logic aux_poison;
    logic aux_rvalid;
    // The RAMs answer every request once initialized, so the grants are unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] gnt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] error_valid;
    logic [1:0] error_uncorrectable;
    logic [BankAddrW-1:0] sample_error_addr;
    logic [BankAddrW-1:0] aux_error_addr;

    nsp_ecc_ram #(
        .DataW(SampleWordW),
        .Depth(BankDepth)
    ) u_sample_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(bank_init_done[2*bank]),
        .req_i(bank_req_q[bank]),
        .write_i(bank_write_q[bank]),
        .addr_i(bank_addr_q[bank]),
        .wdata_i(bank_wsample_q[bank]),
        .gnt_o(gnt[0]),
        .rvalid_o(bank_rvalid[bank]),
        .rdata_o(bank_rsample[bank]),
        .rpoison_o(sample_poison),
        .scrub_req_i(scrub_req_i[2*bank]),
        .scrub_addr_i(scrub_addr_i),
        .scrub_gnt_o(scrub_gnt_o[2*bank]),
        .error_valid_o(error_valid[0]),
        .error_uncorrectable_o(error_uncorrectable[0]),
        .error_addr_o(sample_error_addr)
    );

    nsp_ecc_ram #(
        .DataW(AuxW),
        .Depth(BankDepth)
    ) u_count_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(bank_init_done[2*bank+1]),
        .req_i(bank_req_q[bank]),
        .write_i(bank_write_q[bank]),
        .addr_i(bank_addr_q[bank]),
        .wdata_i(bank_waux_q[bank]),
        .gnt_o(gnt[1]),
        .rvalid_o(aux_rvalid),
        .rdata_o(bank_raux[bank]),
        .rpoison_o(aux_poison),
        .scrub_req_i(scrub_req_i[2*bank+1]),
        .scrub_addr_i(scrub_addr_i),
        .scrub_gnt_o(scrub_gnt_o[2*bank+1]),
        .error_valid_o(error_valid[1]),
        .error_uncorrectable_o(error_uncorrectable[1]),
        .error_addr_o(aux_error_addr)
    );

    assign bank_rpoison[bank] = sample_poison || aux_poison;

    // Mark corrected words of a read, and pass on reports without read data as scrub finds
    assign bank_corrected[bank] = bank_rvalid[bank] && |(error_valid & ~error_uncorrectable);
    assign scrub_error_o[2*bank] = error_valid[0] && !bank_rvalid[bank];
    assign scrub_error_o[2*bank+1] = error_valid[1] && !aux_rvalid;
    assign scrub_uncorrectable_o[2*bank] = error_uncorrectable[0];
    assign scrub_uncorrectable_o[2*bank+1] = error_uncorrectable[1];
    assign scrub_error_addr_o[2*bank] = sample_error_addr;
    assign scrub_error_addr_o[2*bank+1] = aux_error_addr;

    `NSP_ASSERT(BankGranted, bank_req_q[bank] |-> &gnt)
    `NSP_ASSERT(CountAnswersWithSample, aux_rvalid == bank_rvalid[bank])
  end

  assign init_done_o = &bank_init_done;

  // Capture every word when its bank answers. A word issued d cycles before its token left the
  // issue stage answers d cycles early.
  logic [4:1] capture_valid_q;
  access_token_t capture_token_q[1:4];
  logic [WindowWords-1:0][1:0] capture_age_q[1:4];
  logic [WindowWords-1:0][SampleWordW-1:0] capture_sample_q[2:4];
  logic [WindowWords-1:0][AuxW-1:0] capture_aux_q[2:4];
  logic [WindowWords-1:0] capture_poison_q[2:4];
  logic [WindowWords-1:0] capture_corrected_q[2:4];
  logic [WindowWords-1:0][1:0] final_age;

  always_comb begin
    for (int unsigned word = 0; word < WindowWords; word++) begin
      final_age[word] = issued_q[word] ? age_q[word] + 1'b1 : 2'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= '0;
    end else begin
      capture_valid_q <= {capture_valid_q[3:1], head_done};
    end
  end

  always_ff @(posedge clk_i) begin
    capture_token_q[1] <= head_q;
    capture_age_q[1] <= final_age;
    capture_sample_q[2] <= '0;
    capture_aux_q[2] <= '0;
    capture_poison_q[2] <= '0;
    capture_corrected_q[2] <= '0;
    for (int unsigned stage = 2; stage <= 4; stage++) begin
      capture_token_q[stage] <= capture_token_q[stage-1];
      capture_age_q[stage]   <= capture_age_q[stage-1];
    end
    for (int unsigned stage = 3; stage <= 4; stage++) begin
      capture_sample_q[stage] <= capture_sample_q[stage-1];
      capture_aux_q[stage] <= capture_aux_q[stage-1];
      capture_poison_q[stage] <= capture_poison_q[stage-1];
      capture_corrected_q[stage] <= capture_corrected_q[stage-1];
    end

    // Words issued two cycles early answer while their token is in stage 2
    for (int unsigned word = 0; word < WindowWords; word++) begin
      if (capture_age_q[2][word] == 2'd2) begin
        capture_sample_q[3][word] <= bank_rsample[capture_token_q[2].read[word].bank];
        capture_aux_q[3][word] <= bank_raux[capture_token_q[2].read[word].bank];
        capture_poison_q[3][word] <= bank_rpoison[capture_token_q[2].read[word].bank];
        capture_corrected_q[3][word] <= bank_corrected[capture_token_q[2].read[word].bank];
      end
      if (capture_age_q[3][word] == 2'd1) begin
        capture_sample_q[4][word] <= bank_rsample[capture_token_q[3].read[word].bank];
        capture_aux_q[4][word] <= bank_raux[capture_token_q[3].read[word].bank];
        capture_poison_q[4][word] <= bank_rpoison[capture_token_q[3].read[word].bank];
        capture_corrected_q[4][word] <= bank_corrected[capture_token_q[3].read[word].bank];
      end
    end
  end

  // Words issued with the token answer in stage 4
  assign window_valid_o = capture_valid_q[4];
  assign window_token_o = capture_token_q[4];

  always_comb begin
    for (int unsigned word = 0; word < WindowWords; word++) begin
      if (capture_age_q[4][word] == 2'd0) begin
        window_sample_o[word] = bank_rsample[capture_token_q[4].read[word].bank];
        window_aux_o[word] = bank_raux[capture_token_q[4].read[word].bank];
        window_poison_o[word] = capture_token_q[4].read[word].valid
            && bank_rpoison[capture_token_q[4].read[word].bank];
        window_corrected_o[word] = capture_token_q[4].read[word].valid
            && bank_corrected[capture_token_q[4].read[word].bank];
      end else begin
        window_sample_o[word] = capture_sample_q[4][word];
        window_aux_o[word] = capture_aux_q[4][word];
        window_poison_o[word] = capture_poison_q[4][word];
        window_corrected_o[word] = capture_corrected_q[4][word];
      end
    end
  end

  // Track the word writes of tokens in flight until they reach the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_writes_q <= '0;
    end else begin
      flight_writes_q[1] <= head_done ? head_writes : 2'b00;
      for (int unsigned stage = 2; stage <= WriteStages; stage++) begin
        flight_writes_q[stage] <= flight_writes_q[stage-1];
      end
    end
  end

  // Push and pop the write queue
  assign write_pops = QueueCountW'(write_issue[0]) + QueueCountW'(write_issue[1]);
  assign write_pushes = write_valid_i
      ? QueueCountW'(write_mask_i[0]) + QueueCountW'(write_mask_i[1]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q  <= queue_head_q + QueueIndexW'(write_pops);
      queue_tail_q  <= queue_tail_q + QueueIndexW'(write_pushes);
      queue_count_q <= queue_count_q + write_pushes - write_pops;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      if (write_mask_i[0]) begin
        queue_q[queue_tail_q] <= write_i[0];
      end
      if (write_mask_i[1]) begin
        queue_q[queue_tail_q+QueueIndexW'(write_mask_i[0])] <= write_i[1];
      end
    end
  end

  `NSP_ASSERT(WriteRoomHeld, head_done && !partial_q |-> pending_writes
                                + (QueueCountW + 1)'(head_writes[0])
                                + (QueueCountW + 1)'(head_writes[1])
                                <= (QueueCountW + 1)'(QueueDepth))
  `NSP_ASSERT(QueueNeverOverflows,
              32'(queue_count_q) + 32'(write_pushes) - 32'(write_pops) <= QueueDepth)
  `NSP_ASSERT(WriteMatchesFlight, write_valid_i |-> write_mask_i == flight_writes_q[WriteStages])
  `NSP_ASSERT(PartialFinishes, partial_q |-> ##[0:2] head_done)
  `NSP_ASSERT(OneUserPerBank, (read_banks & write_banks) == '0)
  `NSP_ASSERT(
      WordAnswered,
      capture_valid_q[4] && capture_token_q[4].read[0].valid && capture_age_q[4][0] == 2'd0 |-> bank_rvalid[capture_token_q[4].read[0].bank])
  `NSP_ASSERT_KNOWN(IssueKnown, issue_o)

endmodule
