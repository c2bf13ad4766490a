// CRC-32 over 256-bit beats

`include "nsp_assert.svh"

// crc_o is the final CRC-32 (as zlib.crc32) of the beats accepted since the last start_i, valid the
// cycle after a beat. start_i counts only with valid_i.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_crc32 (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  logic         valid_i,
    input  logic [255:0] data_i,
    output logic [ 31:0] crc_o
);

  localparam int unsigned DataW = 256;
  localparam int unsigned CrcW = 32;
  localparam int unsigned InputW = CrcW + DataW;
  localparam logic [CrcW-1:0] Polynomial = 32'hEDB88320;
  localparam logic [CrcW-1:0] InitialValue = 32'hFFFFFFFF;

  typedef logic [CrcW-1:0][InputW-1:0] matrix_t;

  // Run the reflected bit-serial update on symbols. Row b holds the inputs that feed next-state bit b,
  // inputs 0..31 being the state and 32 + i being data bit i, taken in byte order, low bit first.
  function automatic matrix_t update_matrix();
    matrix_t state;
    logic [InputW-1:0] feedback;
    for (int unsigned bit_index = 0; bit_index < CrcW; bit_index++) begin
      state[bit_index] = InputW'(1'b1) << bit_index;
    end
    for (int unsigned data_index = 0; data_index < DataW; data_index++) begin
      feedback = state[0] ^ (InputW'(1'b1) << (CrcW + data_index));
      for (int unsigned bit_index = 0; bit_index < CrcW - 1; bit_index++) begin
        state[bit_index] = state[bit_index+1] ^ (Polynomial[bit_index] ? feedback : '0);
      end
      state[CrcW-1] = Polynomial[CrcW-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t UpdateMatrix = update_matrix();

  logic [  CrcW-1:0] state_q;
  logic [  CrcW-1:0] state_next;
  logic [InputW-1:0] update_input;

  assign update_input = {data_i, start_i ? InitialValue : state_q};

  // Multiply by the update matrix
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < CrcW; bit_index++) begin
      state_next[bit_index] = ^(update_input & UpdateMatrix[bit_index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InitialValue;
    end else if (valid_i) begin
      state_q <= state_next;
    end
  end

  assign crc_o = ~state_q;

  `NSP_ASSERT_KNOWN(ValidKnown, valid_i)
  `NSP_ASSERT_KNOWN(CrcKnown, crc_o)

endmodule
