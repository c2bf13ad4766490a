// Ingest payload store

`include "nsp_assert.svh"

module nsp_ingest_store
  import nsp_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned CommandDepth = 4,
    parameter int unsigned DataDepth = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic init_done_o,

    // Payload writes, one half sample a cycle
    input logic                    write_valid_i,
    input logic                    write_half_i,
    input logic [PayloadAddrW-1:0] write_addr_i,
    input logic [   AxisDataW-1:0] write_data_i,

    // Sample reads
    input  logic                    read_valid_i,
    output logic                    read_ready_o,
    input  logic [PayloadAddrW-1:0] read_addr_i,

    // Sample data in read order
    output logic             data_valid_o,
    input  logic             data_ready_i,
    output half_data_t [1:0] data_o,

    // Corrected words
    output logic         event_valid_o,
    output error_event_t event_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned OutstandingW = $clog2(DataDepth + 1);

  logic [Halves-1:0] half_init_done;
  logic [Halves-1:0] command_ready;
  logic [Halves-1:0] half_valid;
  logic [Halves-1:0] half_corrected;
  logic [Halves-1:0][PayloadAddrW-1:0] half_error_addr;

  assign init_done_o  = &half_init_done;
  assign read_ready_o = &command_ready;
  assign data_valid_o = &half_valid;

  for (genvar half = 0; half < Halves; half++) begin : gen_half
    logic command_valid;
    logic [PayloadAddrW-1:0] command_addr;
    logic write;
    logic issue;
    logic [OutstandingW-1:0] outstanding_q;
    logic [HalfWords-1:0] bank_init_done;
    logic [HalfWords-1:0] bank_gnt;
    logic [HalfWords-1:0] bank_rvalid;
    logic [HalfWords-1:0] bank_error;
    logic [HalfWords-1:0] bank_uncorrectable;
    // The banks of a half share one address, so bank 0 reports it
    // verilator lint_off UNUSEDSIGNAL
    logic [HalfWords-1:0][PayloadAddrW-1:0] bank_error_addr;
    // verilator lint_on UNUSEDSIGNAL
    half_data_t returned;
    logic data_in_ready;

    // Queue read addresses
    nsp_fifo_sync #(
        .Width(PayloadAddrW),
        .Depth(CommandDepth)
    ) u_commands (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(read_valid_i && read_ready_o),
        .in_ready_o(command_ready[half]),
        .in_data_i(read_addr_i),
        .out_valid_o(command_valid),
        .out_ready_i(issue),
        .out_data_o(command_addr),
        .level_o()
    );

    // Give writes the port and read in the free cycles
    assign write = write_valid_i && (write_half_i == 1'(half));
    assign issue = command_valid && !write && init_done_o
        && (outstanding_q < OutstandingW'(DataDepth));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else if (issue && !(half_valid[half] && data_ready_i && data_valid_o)) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!issue && (data_ready_i && data_valid_o)) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end

    for (genvar bank = 0; bank < HalfWords; bank++) begin : gen_bank
      nsp_ecc_ram #(
          .DataW(WordW),
          .Depth(PayloadDepth)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .init_i(init_i),
          .init_done_o(bank_init_done[bank]),
          .req_i(write || issue),
          .write_i(write),
          .addr_i(write ? write_addr_i : command_addr),
          .wdata_i(write_data_i[bank*WordW+:WordW]),
          .gnt_o(bank_gnt[bank]),
          .rvalid_o(bank_rvalid[bank]),
          .rdata_o(returned.data[bank]),
          .rpoison_o(returned.poison[bank]),
          .scrub_req_i(1'b0),
          .scrub_addr_i('0),
          .scrub_gnt_o(),
          .error_valid_o(bank_error[bank]),
          .error_uncorrectable_o(bank_uncorrectable[bank]),
          .error_addr_o(bank_error_addr[bank])
      );
    end

    assign half_init_done[half]  = &bank_init_done;
    assign half_corrected[half]  = |(bank_error & ~bank_uncorrectable);
    assign half_error_addr[half] = bank_error_addr[0];

    // Hold returned words until both halves of the sample are in
    nsp_fifo_sync #(
        .Width($bits(half_data_t)),
        .Depth(DataDepth)
    ) u_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(bank_rvalid[0]),
        .in_ready_o(data_in_ready),
        .in_data_i(returned),
        .out_valid_o(half_valid[half]),
        .out_ready_i(data_ready_i && data_valid_o),
        .out_data_o(data_o[half]),
        .level_o()
    );

    `NSP_ASSERT(BanksGrant, (write || issue) |-> &bank_gnt)
    `NSP_ASSERT(BanksReturnTogether, bank_rvalid[0] |-> &bank_rvalid)
    `NSP_ASSERT(DataNeverRefused, bank_rvalid[0] |-> data_in_ready)
  end

  // Report corrected words, one event per sample half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
    end else begin
      event_valid_o <= |half_corrected;
    end
  end

  always_ff @(posedge clk_i) begin
    event_o.kind   <= ErrCorrectable;
    event_o.unit   <= UnitIngest;
    event_o.beam   <= '0;
    event_o.grain  <= '0;
    event_o.detail <= DetailW'(half_corrected[0] ? half_error_addr[0] : half_error_addr[1]);
  end

  `NSP_ASSERT(WriteAfterInit, write_valid_i |-> init_done_o)
  `NSP_ASSERT(ReadsMatchCommands, read_valid_i |-> read_ready_o)
  `NSP_ASSERT_KNOWN(DataValidKnown, data_valid_o)

endmodule
