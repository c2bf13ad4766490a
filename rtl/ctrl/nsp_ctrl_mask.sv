// Host channel mask

`include "nsp_assert.svh"

module nsp_ctrl_mask
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    // Epochs
    input  logic [   EpochW-1:0] epoch_i,
    input  logic [   EpochW-1:0] next_epoch_i,
    input  logic [NumEpochs-1:0] epoch_busy_i,
    input  logic                 commit_pending_i,
    input  logic                 apply_i,
    output logic                 ready_o,

    // RFI reads
    input  mask_read_t        read_i,
    output logic              read_valid_o,
    output logic       [31:0] read_data_o,

    // Host window on the shadow copy
    input  logic                 host_request_i,
    input  logic                 host_write_i,
    input  logic [MaskWordW-1:0] host_word_i,
    input  logic [ ApbDataW-1:0] host_wdata_i,
    output logic                 host_done_o,
    output logic [ ApbDataW-1:0] host_rdata_o,
    output logic                 host_error_o,

    // RAM errors: shadow, bank 0, bank 1
    output logic [2:0]              error_valid_o,
    output logic [2:0]              error_uncorrectable_o,
    output logic [2:0][DetailW-1:0] error_detail_o,
    output logic [2:0][ GrainW-1:0] error_addr_o,
    output logic [2:0]              error_scrub_o,

    // Patrol scrub
    input  logic          scrub_req_i,
    output scrub_answer_t scrub_answer_o
);

  localparam int unsigned NumRams = 3;
  localparam int unsigned ShadowRam = 0;
  localparam int unsigned CopyCountW = $clog2(MaskWords + 1);
  localparam int unsigned RamIdLsb = 12;

  // Keep mask words in 64-bit codewords, the ECC wrapper's native width
  localparam int unsigned RamW = 64;

  logic [NumEpochs-1:0] bank_q;
  logic dirty_q;
  logic copied_q;
  logic copying_q;
  logic spare_bank;
  logic spare_busy;
  logic copy_start;
  logic [CopyCountW-1:0] copy_read_q;
  logic [CopyCountW-1:0] copy_write_q;
  logic copy_read;
  logic copy_write;

  logic host_pending_q;
  logic host_write_q;
  logic [MaskWordW-1:0] host_word_q;
  logic [ApbDataW-1:0] host_wdata_q;
  logic host_issue;
  logic host_done_q;
  logic host_error_q;
  logic [ApbDataW-1:0] host_rdata_q;

  logic [TableReadLatency-1:0] rfi_valid_q;
  logic [TableReadLatency-1:0] rfi_bank_q;
  logic [TableReadLatency-1:0] host_read_q;
  logic [TableReadLatency-1:0] copy_pipe_q;

  logic [NumRams-1:0] ram_req;
  logic [NumRams-1:0] ram_write;
  logic [NumRams-1:0][MaskWordW-1:0] ram_addr;
  logic [NumRams-1:0][RamW-1:0] ram_wdata;
  logic [NumRams-1:0] ram_gnt;
  logic [NumRams-1:0] ram_rvalid;
  logic [NumRams-1:0][RamW-1:0] ram_rdata;
  logic [NumRams-1:0] ram_rpoison;
  logic [NumRams-1:0] ram_init_done;
  logic [NumRams-1:0] ram_error_valid;
  logic [NumRams-1:0] ram_error_uncorrectable;
  logic [NumRams-1:0][MaskWordW-1:0] ram_error_addr;
  logic [31:0] shadow_word;

  // Find the bank the next epoch may take
  assign spare_bank = !bank_q[epoch_i];

  always_comb begin
    spare_busy = 1'b0;
    for (int e = 0; e < NumEpochs; e++) begin
      if (epoch_busy_i[e] && bank_q[e] == spare_bank) begin
        spare_busy = 1'b1;
      end
    end
  end

  // Copy the shadow into the spare bank once a commit is pending
  assign copy_start  = commit_pending_i && dirty_q && !copied_q && !copying_q && !spare_busy;
  assign copy_read   = copying_q && (copy_read_q != CopyCountW'(MaskWords));
  assign copy_write  = copy_pipe_q[TableReadLatency-1];
  assign shadow_word = ram_rpoison[ShadowRam] ? '1 : ram_rdata[ShadowRam][31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      dirty_q <= 1'b0;
      copied_q <= 1'b0;
      copying_q <= 1'b0;
      copy_read_q <= '0;
      copy_write_q <= '0;
    end else begin
      if (apply_i) begin
        bank_q[next_epoch_i] <= dirty_q ? spare_bank : bank_q[epoch_i];
        dirty_q <= 1'b0;
        copied_q <= 1'b0;
      end else if (host_issue && host_write_q) begin
        dirty_q <= 1'b1;
      end
      if (copy_start) begin
        copying_q <= 1'b1;
        copy_read_q <= '0;
        copy_write_q <= '0;
      end else if (copying_q) begin
        if (copy_read) begin
          copy_read_q <= copy_read_q + 1'b1;
        end
        if (copy_write) begin
          copy_write_q <= copy_write_q + 1'b1;
          if (copy_write_q == CopyCountW'(MaskWords - 1)) begin
            copying_q <= 1'b0;
            copied_q  <= 1'b1;
          end
        end
      end
    end
  end

  assign ready_o = !dirty_q || copied_q;

  // Hold the host request while the copy owns the shadow port
  assign host_issue = host_pending_q && !copying_q && ram_gnt[ShadowRam];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
      host_write_q <= 1'b0;
      host_word_q <= '0;
      host_wdata_q <= '0;
    end else if (host_request_i) begin
      host_pending_q <= 1'b1;
      host_write_q <= host_write_i;
      host_word_q <= host_word_i;
      host_wdata_q <= host_wdata_i;
    end else if (host_issue) begin
      host_pending_q <= 1'b0;
    end
  end

  // Drive the three RAM ports
  always_comb begin
    ram_req = '0;
    ram_write = '0;
    ram_addr[ShadowRam] = copy_read ? copy_read_q[MaskWordW-1:0] : host_word_q;
    ram_wdata[ShadowRam] = RamW'(host_wdata_q);
    ram_req[ShadowRam] = copy_read || host_issue;
    ram_write[ShadowRam] = !copy_read && host_issue && host_write_q;
    for (int b = 0; b < 2; b++) begin
      ram_addr[1+b]  = read_i.word;
      ram_wdata[1+b] = RamW'(shadow_word);
      if (read_i.valid && bank_q[read_i.epoch] == 1'(b)) begin
        ram_req[1+b] = 1'b1;
      end else if (copy_write && spare_bank == 1'(b)) begin
        ram_req[1+b]   = 1'b1;
        ram_write[1+b] = 1'b1;
        ram_addr[1+b]  = copy_write_q[MaskWordW-1:0];
      end
    end
  end

  // Walk the scrub over the shadow and both banks
  logic [  NumRams-1:0] scrub_ram_req;
  logic [  NumRams-1:0] scrub_ram_gnt;
  logic [MaskWordW-1:0] scrub_addr;

  nsp_scrub_walk #(
      .NumRams(NumRams),
      .Depth  (MaskWords)
  ) u_scrub_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(scrub_req_i),
      .answer_o(scrub_answer_o),
      .ram_req_o(scrub_ram_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i(scrub_ram_gnt)
  );

  for (genvar r = 0; r < NumRams; r++) begin : gen_ram
    nsp_ecc_ram #(
        .DataW(RamW),
        .Depth(MaskWords)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(ram_init_done[r]),
        .req_i(ram_req[r]),
        .write_i(ram_write[r]),
        .addr_i(ram_addr[r]),
        .wdata_i(ram_wdata[r]),
        .gnt_o(ram_gnt[r]),
        .rvalid_o(ram_rvalid[r]),
        .rdata_o(ram_rdata[r]),
        .rpoison_o(ram_rpoison[r]),
        .scrub_req_i(scrub_ram_req[r]),
        .scrub_addr_i(scrub_addr),
        .scrub_gnt_o(scrub_ram_gnt[r]),
        .error_valid_o(ram_error_valid[r]),
        .error_uncorrectable_o(ram_error_uncorrectable[r]),
        .error_addr_o(ram_error_addr[r])
    );
  end

  assign init_done_o = &ram_init_done;

  // Track reads through the RAM latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rfi_valid_q <= '0;
      rfi_bank_q  <= '0;
      host_read_q <= '0;
      copy_pipe_q <= '0;
    end else begin
      rfi_valid_q <= {rfi_valid_q[TableReadLatency-2:0], read_i.valid};
      rfi_bank_q  <= {rfi_bank_q[TableReadLatency-2:0], bank_q[read_i.epoch]};
      host_read_q <= {host_read_q[TableReadLatency-2:0], host_issue && !host_write_q};
      copy_pipe_q <= {copy_pipe_q[TableReadLatency-2:0], copy_read};
    end
  end

  // Return RFI data, a poisoned word masking all of its channels
  assign read_valid_o = rfi_valid_q[TableReadLatency-1];
  assign read_data_o = ram_rpoison[1+rfi_bank_q[TableReadLatency-1]]
      ? '1 : ram_rdata[1+rfi_bank_q[TableReadLatency-1]][31:0];

  // Return host data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_done_q  <= 1'b0;
      host_error_q <= 1'b0;
      host_rdata_q <= '0;
    end else begin
      host_done_q  <= (host_issue && host_write_q) || host_read_q[TableReadLatency-1];
      host_error_q <= host_read_q[TableReadLatency-1] && ram_rpoison[ShadowRam];
      if (host_read_q[TableReadLatency-1]) begin
        host_rdata_q <= ram_rdata[ShadowRam][31:0];
      end
    end
  end

  assign host_done_o  = host_done_q;
  assign host_rdata_o = host_rdata_q;
  assign host_error_o = host_error_q;

  // Report RAM errors with table, RAM and word. An error without read data was found by the scrub.
  always_comb begin
    for (int r = 0; r < NumRams; r++) begin
      error_valid_o[r] = ram_error_valid[r];
      error_uncorrectable_o[r] = ram_error_uncorrectable[r];
      error_scrub_o[r] = !ram_rvalid[r];
      error_detail_o[r] = '0;
      error_detail_o[r][RamDetailTableLsb+:2] = RamTableMask;
      error_detail_o[r][RamIdLsb+:2] = 2'(r);
      error_detail_o[r][MaskWordW-1:0] = ram_error_addr[r];
      error_addr_o[r] = GrainW'(ram_error_addr[r]);
    end
  end

  // Bank ownership and port checks
  `NSP_ASSERT(CopyNeverMeetsRfi,
              copy_write |-> !(read_i.valid && bank_q[read_i.epoch] == spare_bank))
  `NSP_ASSERT(RfiReadsLiveEpoch, read_i.valid |-> epoch_busy_i[read_i.epoch])
  `NSP_ASSERT(CopyDoneBeforeApply, apply_i && dirty_q |-> copied_q)
  `NSP_ASSERT(ApplyNeverDuringCopy, apply_i |-> !copying_q)
  `NSP_ASSERT(HostReadReturns, host_read_q[TableReadLatency-1] |-> ram_rvalid[ShadowRam])
  `NSP_ASSERT(CopyReadReturns, copy_write |-> ram_rvalid[ShadowRam])
  `NSP_ASSERT(RfiReadReturns, read_valid_o |-> ram_rvalid[1+rfi_bank_q[TableReadLatency-1]])
  `NSP_ASSERT(NoRequestWhilePending, host_request_i |-> !host_pending_q)
  `NSP_ASSERT(ShadowStableWhileCopying, copying_q |-> !(ram_write[ShadowRam]))
  `NSP_ASSERT_KNOWN(ReadValidKnown, read_valid_o)

endmodule
