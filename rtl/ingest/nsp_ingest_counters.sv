// Ingest per-beam counters

`include "nsp_assert.svh"

module nsp_ingest_counters
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned Sources = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Clearing after reset
    input  logic init_i,
    output logic init_done_o,

    // Increments, lower index first
    input  logic         [Sources-1:0] count_valid_i,
    output logic         [Sources-1:0] count_ready_o,
    input  count_event_t [Sources-1:0] count_i,

    // Counter reads, answered two cycles later and zero otherwise
    input  counter_read_t                counter_read_i,
    output logic          [CounterW-1:0] counter_data_o
);

  localparam int unsigned Depth = MaxBeams * CounterSlots;
  localparam int unsigned AddrW = $clog2(Depth);

  typedef struct packed {
    logic               valid;
    logic               write;
    logic               host;
    logic               kept;
    logic [AddrW-1:0]   addr;
    logic [AmountW-1:0] amount;
  } op_t;

  logic init_busy;
  logic init_done;
  logic [AddrW-1:0] init_addr;
  logic host_read;
  logic [Sources-1:0] grant;
  op_t op;
  op_t s1_q;
  // The host and kept flags are used one stage earlier
  // verilator lint_off UNUSEDSIGNAL
  op_t s2_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [CounterW-1:0] read_data;
  logic [CounterW-1:0] operand;
  logic [CounterW-1:0] operand_q;
  logic [CounterW-1:0] sum;
  logic written_q;
  logic [AddrW-1:0] written_addr_q;
  logic [CounterW-1:0] written_data_q;

  // Clear every counter on the initialization request
  nsp_init_walk #(
      .AddrW(AddrW)
  ) u_init_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(AddrW'(Depth - 1)),
      .busy_o(init_busy),
      .done_o(init_done),
      .addr_o(init_addr)
  );

  assign init_done_o = init_done;

  // Pick the host read first, then the lowest requesting source
  assign host_read   = init_done && counter_read_i.valid;

  always_comb begin
    grant = '0;
    if (init_done && !host_read) begin
      for (int source = Sources - 1; source >= 0; source--) begin
        if (count_valid_i[source]) begin
          grant = '0;
          grant[source] = 1'b1;
        end
      end
    end
  end

  assign count_ready_o = grant;

  always_comb begin
    op = '0;
    if (host_read) begin
      op.valid = 1'b1;
      op.host  = 1'b1;
      op.kept  = 32'(counter_read_i.index) < KeptCounters;
      op.addr  = {counter_read_i.beam, CounterSlotW'(counter_read_i.index)};
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (grant[source]) begin
          op.valid  = 1'b1;
          op.write  = 1'b1;
          op.kept   = 1'b1;
          op.addr   = {count_i[source].beam, CounterSlotW'(count_i[source].index)};
          op.amount = count_i[source].amount;
        end
      end
    end
  end

  nsp_ram_1r1w #(
      .Width(CounterW),
      .Depth(Depth)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(init_busy || (s2_q.valid && s2_q.write)),
      .write_addr_i(init_busy ? init_addr : s2_q.addr),
      .write_data_i(init_busy ? '0 : sum),
      .read_i(op.valid),
      .read_addr_i(op.addr),
      .read_data_o(read_data)
  );

  // Forward sums not yet readable from the RAM
  always_comb begin
    if (s2_q.valid && s2_q.write && s2_q.addr == s1_q.addr) begin
      operand = sum;
    end else if (written_q && written_addr_q == s1_q.addr) begin
      operand = written_data_q;
    end else begin
      operand = read_data;
    end
  end

  assign sum = operand_q + CounterW'(s2_q.amount);

  // Advance the read-modify-write pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      written_q <= 1'b0;
      counter_data_o <= '0;
    end else begin
      s1_q <= op;
      s2_q <= s1_q;
      written_q <= s2_q.valid && s2_q.write;
      counter_data_o <= (s1_q.valid && s1_q.host && s1_q.kept) ? operand : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand;
    written_addr_q <= s2_q.addr;
    written_data_q <= sum;
  end

  `NSP_ASSERT(OneGrant, $onehot0(grant))
  `NSP_ASSERT(NoOpDuringInit, init_busy |-> !op.valid)
  `NSP_ASSERT(AnswerOnlyToReads, counter_data_o != '0 |-> $past(counter_read_i.valid, 2))
  for (genvar source = 0; source < Sources; source++) begin : gen_check
    `NSP_ASSERT(IncrementKept, count_valid_i[source] |-> 32'(count_i[source].index) < KeptCounters)
    `NSP_ASSERT(IncrementHeld,
                count_valid_i[source] && !count_ready_o[source]
                |=> count_valid_i[source] && $stable(
                    count_i[source]
                ))
  end
  `NSP_ASSERT_KNOWN(DataKnown, counter_data_o)

endmodule
