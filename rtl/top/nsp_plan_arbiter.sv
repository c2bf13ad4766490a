// Plan port sharing

`include "nsp_assert.svh"

module nsp_plan_arbiter
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
#(
  parameter int unsigned Clients = 2,
  parameter int unsigned Latency = 3
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Reads from the engines
  input  plan_read_t [Clients-1:0] read_i,
  output logic       [Clients-1:0] ready_o,
  output logic       [Clients-1:0] valid_o,

  // The control unit's plan port
  output plan_read_t               read_o,
  input  logic                     valid_i
);

  logic [Clients-1:0] request;
  logic [Clients-1:0] grant;
  logic [Clients-1:0] owner_q[Latency];

  for (genvar client = 0; client < Clients; client++) begin : gen_request
    assign request[client] = read_i[client].valid;
  end

  // Grant one engine a cycle in round robin
  nsp_rr_arbiter #(
    .Num(Clients)
  ) u_arbiter (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (request),
    .ready_i(1'b1),
    .gnt_o  (grant)
  );

  always_comb begin
    read_o = '0;
    for (int unsigned client = 0; client < Clients; client++) begin
      if (grant[client]) begin
        read_o = read_i[client];
      end
    end
  end

  assign ready_o = grant;

  // Route the answer back to the engine that asked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        owner_q[stage] <= '0;
      end
    end else begin
      owner_q[0] <= grant;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        owner_q[stage] <= owner_q[stage-1];
      end
    end
  end

  assign valid_o = valid_i ? owner_q[Latency-1] : '0;

  // Check that answers come back at the fixed latency
  `NSP_ASSERT(AnswerForEveryGrant, valid_i == (|owner_q[Latency-1]))
  `NSP_ASSERT(GrantOneHot, $onehot0(grant))

endmodule
