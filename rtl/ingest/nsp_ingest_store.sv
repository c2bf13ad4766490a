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

    // Patrol scrub
    input  logic          scrub_req_i,
    input  logic          scrub_room_i,
    output scrub_answer_t scrub_answer_o,

    // Errors found by scrub reads
    output logic         event_valid_o,
    output error_event_t event_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Banks = Halves * HalfWords;
  localparam int unsigned OutstandingW = $clog2(DataDepth + 1);
  localparam int unsigned ScrubSpacing = 4;

  logic [Halves-1:0] half_init_done;
  logic [Halves-1:0] command_ready;
  logic [Halves-1:0] half_valid;
  logic [Banks-1:0] scrub_req;
  logic [PayloadAddrW-1:0] scrub_addr;
  logic [Banks-1:0] scrub_gnt;
  logic [Banks-1:0] scrub_error;
  logic [Banks-1:0] scrub_uncorrectable;
  logic [Banks-1:0][PayloadAddrW-1:0] scrub_error_addr;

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
    logic [HalfWords-1:0][PayloadAddrW-1:0] bank_error_addr;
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
          .scrub_req_i(scrub_req[half*HalfWords+bank]),
          .scrub_addr_i(scrub_addr),
          .scrub_gnt_o(scrub_gnt[half*HalfWords+bank]),
          .error_valid_o(bank_error[bank]),
          .error_uncorrectable_o(bank_uncorrectable[bank]),
          .error_addr_o(bank_error_addr[bank])
      );

      // Mark corrected words beside their data, and pass on reports without data as scrub finds
      assign returned.corrected[bank] = bank_error[bank] && !bank_uncorrectable[bank];
      assign scrub_error[half*HalfWords+bank] = bank_error[bank] && !bank_rvalid[bank];
      assign scrub_uncorrectable[half*HalfWords+bank] = bank_uncorrectable[bank];
      assign scrub_error_addr[half*HalfWords+bank] = bank_error_addr[bank];
    end

    assign half_init_done[half] = &bank_init_done;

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

  scrub_answer_t scrub_answer;
  logic scrub_open_q;

  // Walk every word of every bank in the cycles that no read or write wants. One scrub at a time,
  // and only while the event path is empty, so its find always has a holder.
  nsp_scrub_walk #(
      .NumRams(Banks),
      .Depth  (PayloadDepth),
      .Spacing(ScrubSpacing)
  ) u_scrub_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (scrub_req_i && scrub_open_q && init_done_o && scrub_room_i),
      .answer_o  (scrub_answer),
      .ram_req_o (scrub_req),
      .ram_addr_o(scrub_addr),
      .ram_gnt_i (scrub_gnt)
  );

  // Register the scrub answer at the unit's edge and mask the request in the cycle of a registered
  // grant, which nsp_ctrl still holds. The mask keeps an inverted copy of the grant, so that the
  // port's flop drives nothing else and synthesis cannot merge the two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_answer_o <= '0;
      scrub_open_q   <= 1'b1;
    end else begin
      scrub_answer_o <= scrub_answer;
      scrub_open_q   <= !scrub_answer.gnt;
    end
  end

  // Report a scrub find with the bank and the word. Only one bank is scrubbed at a time.
  always_comb begin
    event_o = scrub_find_event(1'b0, UnitIngest, '0, '0);
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (scrub_error[bank]) begin
        event_o = scrub_find_event(scrub_uncorrectable[bank], UnitIngest, DetailW'(bank),
                                   GrainW'(scrub_error_addr[bank]));
      end
    end
  end

  assign event_valid_o = |scrub_error;

  `NSP_ASSERT(WriteAfterInit, write_valid_i |-> init_done_o)
  `NSP_ASSERT(OpenCopiesGrant, scrub_open_q == !scrub_answer_o.gnt)
  `NSP_ASSERT(OneScrubFind, $onehot0(scrub_error))
  `NSP_ASSERT(ReadsMatchCommands, read_valid_i |-> read_ready_o)
  `NSP_ASSERT_KNOWN(DataValidKnown, data_valid_o)

endmodule
