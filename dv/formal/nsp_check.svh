// Checker property macros

`ifndef NSP_CHECK_SVH
`define NSP_CHECK_SVH

// Each property is written twice. The proof checks an immediate assertion in every cycle out of
// reset, and Verilator runs the concurrent form in the unit tests. A clocked assertion in the proof
// samples the cycle before, so it would still check the cycle in which reset arrives.
`ifdef FORMAL

`define NSP_CHECK(name, cause, effect) \
  always_comb if (rst_ni) name : assert (!(cause) || (effect));

`define NSP_CHECK_ASSUME(name, cause, effect) \
  always_comb if (rst_ni) name : assume (!(cause) || (effect));

// A lemma is proved on its own unit by another proof. This proof assumes it, and simulation checks
// it as an assertion.
`define NSP_CHECK_LEMMA(name, cause, effect) \
  always_comb if (rst_ni) name : assume (!(cause) || (effect));

// Hold reset in the first cycle. The initial value exists only in the proof.
`define NSP_CHECK_START \
  logic check_started_q = 1'b0; \
  always @(posedge clk_i) check_started_q <= 1'b1; \
  always @(*) if (!check_started_q) assume (!rst_ni);

// Leave a choice to the solver in every cycle. The front end drops the anyseq attribute, so the
// choice is left undriven, which the proof flow reads as a free input.
`define NSP_CHECK_CHOICE(name, width) \
  logic [width-1:0] name;

`else

`define NSP_CHECK(name, cause, effect) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) \
    (cause) |-> (effect)) else $error("check %m failed");

`define NSP_CHECK_ASSUME(name, cause, effect)

`define NSP_CHECK_LEMMA(name, cause, effect) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) \
    (cause) |-> (effect)) else $error("lemma %m failed");

`define NSP_CHECK_START

// Draw a choice at random in simulation
`define NSP_CHECK_CHOICE(name, width) \
  logic [width-1:0] name; \
  always @(posedge clk_i) name <= width'($urandom);

`endif

// Hold a free constant in a register that keeps its initial value. The proof starts it at any
// value and a simulation with random initial state at a random one.
`define NSP_CHECK_CONSTANT(name, width) \
  logic [width-1:0] name; \
  always_ff @(posedge clk_i) name <= name;

`endif
