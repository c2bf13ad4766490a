// Synchronous FIFO

`include "nsp_assert.svh"

// The FIFO holds Depth entries and out_data_o comes straight from a register. Up to 4,096 bits it
// stores entries in flops and an item pushed into an empty FIFO is valid at the output one cycle
// later. Larger FIFOs store entries in nsp_ram_1r1w and take three cycles for that path. in_ready_o
// depends only on the level, so a full FIFO takes no push in the cycle it pops. flush_i empties
// the FIFO and drops a push of the same cycle.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_fifo_sync #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseRam = (Width * Depth) > FlopLimit;

  if (Depth < 2) begin : gen_depth_check
    $fatal(1, "Depth must be at least 2");
  end

  logic push;
  logic pop;
  logic [LevelW-1:0] level_q;

  assign in_ready_o = level_q < LevelW'(Depth);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign level_o = level_q;

  // Count entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else if (push && !pop) begin
      level_q <= level_q + 1'b1;
    end else if (pop && !push) begin
      level_q <= level_q - 1'b1;
    end
  end

  if (!UseRam) begin : gen_flops
    // Keep Depth - 1 entries behind the output register. A push into an empty FIFO bypasses them.
    localparam int unsigned StoreDepth = Depth - 1;
    localparam int unsigned PtrW = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;
    localparam int unsigned StoreCountW = $clog2(StoreDepth + 1);

    logic [Width-1:0] mem_q[StoreDepth];
    logic [PtrW-1:0] write_ptr_q;
    logic [PtrW-1:0] read_ptr_q;
    logic [StoreCountW-1:0] store_count_q;
    logic out_valid_q;
    logic [Width-1:0] out_data_q;
    logic out_load;
    logic store_read;
    logic store_write;

    assign out_load = !out_valid_q || pop;
    assign store_read = out_load && (store_count_q != '0);
    assign store_write = push && !(out_load && (store_count_q == '0));
    assign out_valid_o = out_valid_q;
    assign out_data_o = out_data_q;

    // Advance pointers and the stored count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        store_count_q <= '0;
        out_valid_q <= 1'b0;
      end else if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        store_count_q <= '0;
        out_valid_q <= 1'b0;
      end else begin
        if (store_write) begin
          write_ptr_q <= (write_ptr_q == PtrW'(StoreDepth - 1)) ? '0 : write_ptr_q + 1'b1;
        end
        if (store_read) begin
          read_ptr_q <= (read_ptr_q == PtrW'(StoreDepth - 1)) ? '0 : read_ptr_q + 1'b1;
        end
        if (store_write && !store_read) begin
          store_count_q <= store_count_q + 1'b1;
        end else if (store_read && !store_write) begin
          store_count_q <= store_count_q - 1'b1;
        end
        if (out_load) begin
          out_valid_q <= store_read || push;
        end
      end
    end

    // Write storage and load the output register
    always_ff @(posedge clk_i) begin
      if (store_write) begin
        mem_q[write_ptr_q] <= in_data_i;
      end
      if (store_read) begin
        out_data_q <= mem_q[read_ptr_q];
      end else if (out_load && push) begin
        out_data_q <= in_data_i;
      end
    end

    `NSP_ASSERT(LevelMatches, level_q == LevelW'(store_count_q) + LevelW'(out_valid_q))
    `NSP_ASSERT(StoreEmptyWhenOutIdle, !out_valid_q |-> store_count_q == '0)
  end else begin : gen_ram
    // Storage RAM with one cycle read latency feeding a two-entry prefetch buffer
    localparam int unsigned PtrW = $clog2(Depth);

    logic [PtrW-1:0] write_ptr_q;
    logic [PtrW-1:0] read_ptr_q;
    logic [LevelW-1:0] ram_count_q;
    logic read_pending_q;
    logic out_valid_q;
    logic spare_valid_q;
    logic [Width-1:0] out_data_q;
    logic [Width-1:0] spare_data_q;
    logic [Width-1:0] read_data;
    logic ram_read;
    logic [1:0] next_fill;

    // Issue a read only when the buffer has room for it next cycle
    assign next_fill = 2'(out_valid_q) + 2'(spare_valid_q) + 2'(read_pending_q) - 2'(pop);
    assign ram_read = (ram_count_q != '0) && (next_fill <= 2'd1);
    assign out_valid_o = out_valid_q;
    assign out_data_o = out_data_q;

    nsp_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .write_i(push && !flush_i),
        .write_addr_i(write_ptr_q),
        .write_data_i(in_data_i),
        .read_i(ram_read && !flush_i),
        .read_addr_i(read_ptr_q),
        .read_data_o(read_data)
    );

    // Advance pointers and buffer flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
        out_valid_q <= 1'b0;
        spare_valid_q <= 1'b0;
      end else if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
        out_valid_q <= 1'b0;
        spare_valid_q <= 1'b0;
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
        if (pop || !out_valid_q) begin
          out_valid_q   <= spare_valid_q || read_pending_q;
          spare_valid_q <= spare_valid_q && read_pending_q;
        end else if (!spare_valid_q) begin
          spare_valid_q <= read_pending_q;
        end
      end
    end

    // Move read data through the prefetch buffer
    always_ff @(posedge clk_i) begin
      if (pop || !out_valid_q) begin
        out_data_q <= spare_valid_q ? spare_data_q : read_data;
        if (spare_valid_q) begin
          spare_data_q <= read_data;
        end
      end else if (!spare_valid_q) begin
        spare_data_q <= read_data;
      end
    end

    `NSP_ASSERT(PrefetchNoOverflow, read_pending_q |-> !(out_valid_q && spare_valid_q && !pop))
    `NSP_ASSERT(LevelMatches,
                level_q == ram_count_q + LevelW'(read_pending_q) + LevelW'(out_valid_q)
                + LevelW'(spare_valid_q))
  end

  `NSP_ASSERT(OutHeldUntilReady, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                                 (out_data_o))
  `NSP_ASSERT(NoOverflow, level_q <= LevelW'(Depth))
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `NSP_ASSERT_KNOWN(InReadyKnown, in_ready_o)

endmodule
