// Cluster table store

`include "nsp_assert.svh"

module nsp_cluster_store
  import nsp_pkg::*;
  import nsp_cluster_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    // Table port
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic    [TableAddrW-1:0] addr_i,
    input  record_t                  wdata_i,
    output logic                     rvalid_o,
    output record_t                  rdata_o,
    output logic                     rpoison_o,

    // Patrol scrub, one bank at a time
    input  logic                  scrub_req_i,
    input  logic [ScrubAddrW-1:0] scrub_addr_i,
    output logic                  scrub_gnt_o,

    // Error events
    input  logic         [GrainW-1:0] grain_i,
    output logic                      error_valid_o,
    output error_event_t              error_o
);

  logic [TableBanks-1:0] init_done;
  logic [TableBanks-1:0] gnt;
  logic [TableBanks-1:0] rvalid;
  logic [TableBanks-1:0] rpoison;
  logic [TableBanks-1:0][BankW-1:0] rdata;
  logic [TableBanks-1:0] scrub_gnt;
  logic [TableBanks-1:0] error_valid;
  logic [TableBanks-1:0] error_uncorrectable;
  logic [TableBanks-1:0][TableAddrW-1:0] error_addr;
  logic [BankSelectW-1:0] scrub_bank;
  logic [TableAddrW-1:0] error_word;

  assign scrub_bank = scrub_addr_i[TableAddrW+:BankSelectW];

  for (genvar bank = 0; bank < TableBanks; bank++) begin : gen_bank
    nsp_ecc_ram #(
        .DataW(BankW),
        .Depth(TableDepth)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_i(init_i),
        .init_done_o(init_done[bank]),
        .req_i(req_i),
        .write_i(write_i),
        .addr_i(addr_i),
        .wdata_i(wdata_i[bank*BankW+:BankW]),
        .gnt_o(gnt[bank]),
        .rvalid_o(rvalid[bank]),
        .rdata_o(rdata[bank]),
        .rpoison_o(rpoison[bank]),
        .scrub_req_i(scrub_req_i && (scrub_bank == BankSelectW'(bank))),
        .scrub_addr_i(scrub_addr_i[TableAddrW-1:0]),
        .scrub_gnt_o(scrub_gnt[bank]),
        .error_valid_o(error_valid[bank]),
        .error_uncorrectable_o(error_uncorrectable[bank]),
        .error_addr_o(error_addr[bank])
    );
  end

  // Report the first bank's done flag alone, so that it leaves a flop. Every bank walks the same
  // depth from the same start, so the flags never differ.
  assign init_done_o = init_done[0];
  assign rvalid_o = rvalid[0];
  assign rdata_o = rdata;
  assign rpoison_o = |(rpoison & rvalid);
  assign scrub_gnt_o = |scrub_gnt;

  // Merge the banks' reports of one word into one event. Banks only decode in the same cycle
  // for one functional read, because a scrub reaches a single bank in a cycle without one. A
  // report without read data comes from a scrub read.
  always_comb begin
    logic [TableBanks-1:0] uncorrectable;
    logic [TableAddrW-1:0] addr;
    logic [BankSelectW-1:0] bank_index;
    logic scrub;

    uncorrectable = error_valid & error_uncorrectable;
    addr = '0;
    bank_index = '0;
    for (int bank = TableBanks - 1; bank >= 0; bank--) begin
      if (error_valid[bank]) begin
        addr = error_addr[bank];
        bank_index = BankSelectW'(bank);
      end
    end
    scrub = !rvalid[0];
    error_word = addr;
    error_valid_o = |error_valid;
    error_o.unit = UnitCluster;
    error_o.grain = grain_i;
    if (scrub) begin
      error_o =
          scrub_find_event(uncorrectable != '0, UnitCluster, DetailW'(bank_index), GrainW'(addr));
    end else begin
      error_o.kind   = (uncorrectable != '0) ? ErrUncorrectable : ErrCorrectable;
      error_o.beam   = BeamW'(addr >> SlotW);
      error_o.detail = DetailW'({uncorrectable, error_valid, addr[SlotW-1:0]});
    end
  end

  `NSP_ASSERT(BanksReturnTogether, rvalid_o |-> &rvalid)
  `NSP_ASSERT(BanksInitTogether, (init_done == '0) || (&init_done))
  for (genvar bank = 0; bank < TableBanks; bank++) begin : gen_check
    `NSP_ASSERT(ErrorsShareWord, error_valid[bank] |-> error_addr[bank] == error_word)
  end
  `NSP_ASSERT(RequestOnlyAfterInit, req_i |-> init_done_o)
  `NSP_ASSERT(RequestGranted, req_i |-> &gnt)
  `NSP_ASSERT(ScrubErrorOneBank, error_valid_o && !rvalid[0] |-> $onehot(error_valid))

endmodule
