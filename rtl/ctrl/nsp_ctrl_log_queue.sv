// Error log queue

`include "nsp_assert.svh"

module nsp_ctrl_log_queue
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Two pushes in a cycle, the first one older
    input  logic       first_valid_i,
    input  log_entry_t first_i,
    input  logic       second_valid_i,
    output logic       second_ready_o,
    input  log_entry_t second_i,

    // Head entry
    output logic                       head_valid_o,
    output log_entry_t                 head_o,
    input  logic                       pop_i,
    output logic       [LogLevelW-1:0] level_o
);

  localparam int unsigned BankDepth = LogDepth / 2;
  localparam int unsigned BankLevelW = $clog2(BankDepth + 1);

  // Write the entries to two banks in turn, so that two pushes take one entry in each bank
  logic write_bank_q;
  logic read_bank_q;
  logic [1:0] bank_push;
  log_entry_t [1:0] bank_data;
  logic [1:0] bank_room;
  logic [1:0] bank_valid;
  log_entry_t [1:0] bank_head;
  logic [1:0] bank_pop;
  logic [1:0][BankLevelW-1:0] bank_level;
  logic second_take;

  assign second_ready_o = 32'(level_o) + 32'(first_valid_i) < LogDepth;
  assign second_take = second_valid_i && second_ready_o;

  always_comb begin
    bank_push = '0;
    bank_data = '0;
    if (first_valid_i) begin
      bank_push[write_bank_q] = 1'b1;
      bank_data[write_bank_q] = first_i;
      if (second_take) begin
        bank_push[!write_bank_q] = 1'b1;
        bank_data[!write_bank_q] = second_i;
      end
    end else if (second_take) begin
      bank_push[write_bank_q] = 1'b1;
      bank_data[write_bank_q] = second_i;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    nsp_fifo_sync #(
        .Width($bits(log_entry_t)),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(bank_push[b]),
        .in_ready_o(bank_room[b]),
        .in_data_i(bank_data[b]),
        .out_valid_o(bank_valid[b]),
        .out_ready_i(bank_pop[b]),
        .out_data_o(bank_head[b]),
        .level_o(bank_level[b])
    );
  end

  // Read the banks in the same turn
  assign head_valid_o = bank_valid[read_bank_q];
  assign head_o = bank_head[read_bank_q];

  always_comb begin
    bank_pop = '0;
    bank_pop[read_bank_q] = pop_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      write_bank_q <= write_bank_q ^ (first_valid_i ^ second_take);
      read_bank_q  <= read_bank_q ^ pop_i;
    end
  end

  assign level_o = LogLevelW'(bank_level[0]) + LogLevelW'(bank_level[1]);

  // Queue checks
  `NSP_ASSERT(FirstHasRoom, first_valid_i |-> 32'(level_o) < LogDepth)
  `NSP_ASSERT(BanksHaveRoom, (bank_push & ~bank_room) == '0)
  `NSP_ASSERT(PopOnlyWhenValid, pop_i |-> head_valid_o)
  `NSP_ASSERT(BanksBalanced, bank_level[write_bank_q] <= bank_level[!write_bank_q])

endmodule
