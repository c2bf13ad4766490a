// Plan banks

`include "nsp_assert.svh"

module nsp_ctrl_plan
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    // Engine reads
    input  plan_read_t  read_i,
    output logic        read_valid_o,
    output plan_entry_t read_data_o,
    output logic        read_poison_o,

    // Host window
    input  logic                  host_request_i,
    input  logic                  host_write_i,
    input  logic                  host_bank_i,
    input  logic [PlanIndexW-1:0] host_index_i,
    input  logic [ PlanWordW-1:0] host_word_i,
    input  logic [  ApbDataW-1:0] host_wdata_i,
    output logic                  host_done_o,
    output logic [  ApbDataW-1:0] host_rdata_o,
    output logic                  host_error_o,

    // RAM errors, one per bank and half
    output logic [3:0]              error_valid_o,
    output logic [3:0]              error_uncorrectable_o,
    output logic [3:0][DetailW-1:0] error_detail_o,
    output logic [3:0][ GrainW-1:0] error_addr_o,
    output logic [3:0]              error_scrub_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned HalfW = PlanEntryW / 2;
  localparam int unsigned StageWords = PlanWords - 1;

  logic host_pending_q;
  logic host_write_q;
  logic host_bank_q;
  logic [PlanIndexW-1:0] host_index_q;
  logic [PlanWordW-1:0] host_word_q;
  logic [ApbDataW-1:0] host_wdata_q;
  logic [StageWords-1:0][ApbDataW-1:0] stage_q;
  logic host_issue;
  logic host_stage_only;
  logic host_done_q;
  logic host_error_q;
  logic [ApbDataW-1:0] host_rdata_q;

  logic [TableReadLatency-1:0] engine_valid_q;
  logic [TableReadLatency-1:0] engine_bank_q;
  logic [TableReadLatency-1:0] host_read_q;
  logic [TableReadLatency-1:0] host_read_bank_q;
  logic [TableReadLatency-1:0][PlanWordW-1:0] host_read_word_q;

  logic [NumBanks-1:0][1:0] ram_req;
  logic [NumBanks-1:0][1:0] ram_write;
  logic [NumBanks-1:0][1:0][PlanIndexW-1:0] ram_addr;
  logic [NumBanks-1:0][1:0][HalfW-1:0] ram_wdata;
  logic [NumBanks-1:0][1:0] ram_gnt;
  logic [NumBanks-1:0][1:0] ram_rvalid;
  logic [NumBanks-1:0][1:0][HalfW-1:0] ram_rdata;
  logic [NumBanks-1:0][1:0] ram_rpoison;
  logic [NumBanks-1:0][1:0] ram_init_done;
  logic [NumBanks-1:0][1:0] ram_error_valid;
  logic [NumBanks-1:0][1:0] ram_error_uncorrectable;
  logic [NumBanks-1:0][1:0][PlanIndexW-1:0] ram_error_addr;
  logic [PlanEntryW-1:0] host_entry;
  logic [PlanEntryW-1:0] bank_entry[NumBanks];

  // Hold the host request until its bank port is free. The engine read arrives late in the
  // cycle, so the host's side of each port is formed from flops alone and the read only gates it.
  logic [NumBanks-1:0] engine_hit;
  logic [NumBanks-1:0] host_ready;

  assign host_stage_only = host_write_q && (32'(host_word_q) < StageWords);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      engine_hit[b] = read_i.valid && (read_i.bank == 1'(b));
      host_ready[b] = host_pending_q && !host_stage_only && (host_bank_q == 1'(b)) && (&ram_gnt[b]);
    end
  end

  assign host_issue = (host_ready & ~engine_hit) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
      host_write_q <= 1'b0;
      host_bank_q <= 1'b0;
      host_index_q <= '0;
      host_word_q <= '0;
      host_wdata_q <= '0;
    end else if (host_request_i) begin
      host_pending_q <= 1'b1;
      host_write_q <= host_write_i;
      host_bank_q <= host_bank_i;
      host_index_q <= host_index_i;
      host_word_q <= host_word_i;
      host_wdata_q <= host_wdata_i;
    end else if (host_issue || host_stage_only) begin
      host_pending_q <= 1'b0;
    end
  end

  // Stage words 0 to 2 until word 3 writes the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (host_pending_q && host_stage_only) begin
      stage_q[host_word_q] <= host_wdata_q;
    end
  end

  assign host_entry = {host_wdata_q, stage_q};

  // Drive the four RAM ports
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < 2; h++) begin
        ram_req[b][h]   = engine_hit[b] || host_ready[b];
        ram_write[b][h] = host_ready[b] && !engine_hit[b] && host_write_q;
        ram_addr[b][h]  = (host_ready[b] && !engine_hit[b]) ? host_index_q : read_i.index;
        ram_wdata[b][h] = host_entry[h*HalfW+:HalfW];
      end
    end
  end

  // Walk the scrub over both halves of both banks
  logic [2*NumBanks-1:0] scrub_ram_req;
  logic [2*NumBanks-1:0] scrub_ram_gnt;
  logic [PlanIndexW-1:0] scrub_addr;

  nsp_scrub_walk #(
      .NumRams(2 * NumBanks),
      .Depth  (PlanDepth)
  ) u_scrub_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(scrub_req_i),
      .answer_o(scrub_answer_o),
      .ram_req_o(scrub_ram_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i(scrub_ram_gnt)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    for (genvar h = 0; h < 2; h++) begin : gen_half
      nsp_ecc_ram #(
          .DataW(HalfW),
          .Depth(PlanDepth)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .init_i(init_i),
          .init_done_o(ram_init_done[b][h]),
          .req_i(ram_req[b][h]),
          .write_i(ram_write[b][h]),
          .addr_i(ram_addr[b][h]),
          .wdata_i(ram_wdata[b][h]),
          .gnt_o(ram_gnt[b][h]),
          .rvalid_o(ram_rvalid[b][h]),
          .rdata_o(ram_rdata[b][h]),
          .rpoison_o(ram_rpoison[b][h]),
          .scrub_req_i(scrub_ram_req[2*b+h]),
          .scrub_addr_i(scrub_addr),
          .scrub_gnt_o(scrub_ram_gnt[2*b+h]),
          .error_valid_o(ram_error_valid[b][h]),
          .error_uncorrectable_o(ram_error_uncorrectable[b][h]),
          .error_addr_o(ram_error_addr[b][h])
      );
    end
    assign bank_entry[b] = {ram_rdata[b][1], ram_rdata[b][0]};
  end

  assign init_done_o = &ram_init_done;

  // Track reads through the RAM latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_valid_q <= '0;
      engine_bank_q <= '0;
      host_read_q <= '0;
      host_read_bank_q <= '0;
      host_read_word_q <= '0;
    end else begin
      engine_valid_q <= {engine_valid_q[TableReadLatency-2:0], read_i.valid};
      engine_bank_q <= {engine_bank_q[TableReadLatency-2:0], read_i.bank};
      host_read_q <= {host_read_q[TableReadLatency-2:0], host_issue && !host_write_q};
      host_read_bank_q <= {host_read_bank_q[TableReadLatency-2:0], host_bank_q};
      host_read_word_q <= {host_read_word_q[TableReadLatency-2:0], host_word_q};
    end
  end

  // Return engine data
  assign read_valid_o  = engine_valid_q[TableReadLatency-1];
  assign read_data_o   = plan_entry_t'(bank_entry[engine_bank_q[TableReadLatency-1]]);
  assign read_poison_o = |ram_rpoison[engine_bank_q[TableReadLatency-1]];

  // Return host data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_done_q  <= 1'b0;
      host_error_q <= 1'b0;
      host_rdata_q <= '0;
    end else begin
      host_done_q <= (host_issue && host_write_q) || (host_pending_q && host_stage_only)
          || host_read_q[TableReadLatency-1];
      host_error_q <= host_read_q[TableReadLatency-1]
          && (|ram_rpoison[host_read_bank_q[TableReadLatency-1]]);
      if (host_read_q[TableReadLatency-1]) begin
        host_rdata_q <= bank_entry[host_read_bank_q[TableReadLatency-1]]
            [32*host_read_word_q[TableReadLatency-1]+:32];
      end
    end
  end

  assign host_done_o  = host_done_q;
  assign host_rdata_o = host_rdata_q;
  assign host_error_o = host_error_q;

  // Report RAM errors with table and entry. An error without read data was found by the scrub.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < 2; h++) begin
        error_valid_o[2*b+h] = ram_error_valid[b][h];
        error_uncorrectable_o[2*b+h] = ram_error_uncorrectable[b][h];
        error_scrub_o[2*b+h] = !ram_rvalid[b][h];
        error_detail_o[2*b+h] = '0;
        error_detail_o[2*b+h][RamDetailTableLsb+:2] = b == 0 ? RamTablePlan0 : RamTablePlan1;
        error_detail_o[2*b+h][PlanIndexW-1:0] = ram_error_addr[b][h];
        error_addr_o[2*b+h] = GrainW'(ram_error_addr[b][h]);
      end
    end
  end

  // Port and latency checks
  `NSP_ASSERT(EngineAlwaysGranted, read_i.valid |-> &ram_gnt[read_i.bank])
  `NSP_ASSERT(EngineReturns, read_i.valid |-> ##TableReadLatency ram_rvalid[$past
                             (read_i.bank, TableReadLatency)] == 2'b11)
  `NSP_ASSERT(
      HostReadReturns,
      host_read_q[TableReadLatency-1] |-> ram_rvalid[host_read_bank_q[TableReadLatency-1]] == 2'b11)
  `NSP_ASSERT(DetailHoldsIndex, PlanIndexW <= RamDetailAddrW)
  `NSP_ASSERT(NoRequestWhilePending, host_request_i |-> !host_pending_q)
  `NSP_ASSERT(EngineReadInRange, read_i.valid |-> 32'(read_i.index) < MaxPlanEntries)
  `NSP_ASSERT_KNOWN(ReadValidKnown, read_valid_o)

endmodule
