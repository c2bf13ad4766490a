// Near engine output queue

`include "nsp_assert.svh"

// The queue holds Depth pairs of beats in a RAM and sends one beat a cycle, the low beat of a
// pair first. It keeps the timing of nsp_fifo_sync on a RAM: a pair pushed into the empty queue
// reaches the port three cycles later, and in_ready_o depends only on the level. The port's beat
// and valid leave registers of their own. The head keeps only the pair's high beat, and the beat
// shown next is selected ahead of the edge from the prefetch buffer or the head.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_fdmt_near_output
  import nsp_pkg::*;
  import nsp_fdmt_near_pkg::*;
#(
    parameter int unsigned Depth = 16,
    localparam int unsigned QueueLevelW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic      [   PairRows-1:0] in_mask_i,
    input  row_beat_t [   PairRows-1:0] in_beat_i,
    output logic      [QueueLevelW-1:0] level_o,
    output logic                        pair_taken_o,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output row_beat_t out_data_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    logic [PairRows-1:0]      mask;
    row_beat_t [PairRows-1:0] beat;
  } pair_t;

  if (Depth < 2) begin : gen_depth_check
    $fatal(1, "Depth must be at least 2");
  end

  pair_t in_pair;
  pair_t read_pair;
  pair_t load_pair;
  pair_t spare_pair_q;
  logic [QueueLevelW-1:0] level_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [QueueLevelW-1:0] ram_count_q;
  logic read_pending_q;
  logic spare_valid_q;
  logic head_valid_q;
  logic head_second_q;
  logic head_pair_q;
  row_beat_t high_beat_q;
  logic out_valid_q;
  row_beat_t out_beat_q;
  logic push;
  logic pop;
  logic head_step;
  logic head_load;
  logic ram_read;
  logic [1:0] next_fill;

  assign in_pair = '{mask: in_mask_i, beat: in_beat_i};

  // Count the pairs held, the head included
  assign in_ready_o = level_q < QueueLevelW'(Depth);
  assign push = in_valid_i && in_ready_o;
  assign head_step = head_valid_q && out_ready_i;
  assign pop = head_step && (head_second_q || !head_pair_q);
  assign head_load = pop || !head_valid_q;
  assign level_o = level_q;
  assign pair_taken_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (push && !pop) begin
      level_q <= level_q + 1'b1;
    end else if (pop && !push) begin
      level_q <= level_q - 1'b1;
    end
  end

  // Issue a read only when the prefetch buffer has room for it next cycle
  assign next_fill = 2'(head_valid_q) + 2'(spare_valid_q) + 2'(read_pending_q) - 2'(pop);
  assign ram_read  = (ram_count_q != '0) && (next_fill <= 2'd1);

  nsp_ram_1r1w #(
      .Width($bits(pair_t)),
      .Depth(Depth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (push),
      .write_addr_i(write_ptr_q),
      .write_data_i(in_pair),
      .read_i      (ram_read),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_pair)
  );

  // Advance pointers and buffer flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      spare_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
      head_second_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !push) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
      if (head_load) begin
        head_valid_q  <= spare_valid_q || read_pending_q;
        spare_valid_q <= spare_valid_q && read_pending_q;
        head_second_q <= 1'b0;
      end else begin
        if (!spare_valid_q) begin
          spare_valid_q <= read_pending_q;
        end
        if (head_step) begin
          head_second_q <= 1'b1;
        end
      end
    end
  end

  // Drive out_valid_o from a copy of the head's valid, because the original also enables the head
  // and prefetch registers. The copy holds on its own flag, so synthesis keeps both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || (out_ready_i && (head_second_q || !head_pair_q))) begin
      out_valid_q <= spare_valid_q || read_pending_q;
    end
  end

  // Move read data through the prefetch buffer into the head and the port's beat
  assign load_pair = spare_valid_q ? spare_pair_q : read_pair;

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_pair_q <= load_pair.mask[1];
      high_beat_q <= load_pair.beat[1];
      out_beat_q  <= load_pair.beat[0];
      if (spare_valid_q) begin
        spare_pair_q <= read_pair;
      end
    end else begin
      if (!spare_valid_q) begin
        spare_pair_q <= read_pair;
      end
      if (head_step) begin
        out_beat_q <= high_beat_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_beat_q;

  `NSP_ASSERT(PushWithRoom, in_valid_i |-> in_ready_o)
  `NSP_ASSERT(PrefetchNoOverflow, read_pending_q |-> !(head_valid_q && spare_valid_q && !pop))
  `NSP_ASSERT(
      LevelMatches,
      level_q == ram_count_q + QueueLevelW'(read_pending_q) + QueueLevelW'(head_valid_q) + QueueLevelW'(spare_valid_q))
  `NSP_ASSERT(SecondOnlyOfPair, head_second_q |-> head_valid_q && head_pair_q)
  `NSP_ASSERT(OutValidMatchesHead, out_valid_o == head_valid_q)
  `NSP_ASSERT(OutHeldUntilReady, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
