// SECDED-protected single-port RAM

`include "nsp_assert.svh"

// A read granted in cycle c returns rvalid_o, rdata_o and rpoison_o in cycle c + 3: the RAM answers
// in c + 1, its output is registered in c + 2 and decoded into the output registers in c + 3.
// A corrected word is queued for write-back, which takes the port only when no functional request
// is present. A functional write cancels every queued or in-flight write-back of its word. init_i
// starts a walk that writes zero to every word, with gnt_o low, and is ignored while one runs.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_ecc_ram #(
    parameter  int unsigned DataW = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_i,
    output logic             init_done_o,
    input  logic             req_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [DataW-1:0] wdata_i,
    output logic             gnt_o,
    output logic             rvalid_o,
    output logic [DataW-1:0] rdata_o,
    output logic             rpoison_o,
    input  logic             scrub_req_i,
    input  logic [AddrW-1:0] scrub_addr_i,
    output logic             scrub_gnt_o,
    output logic             error_valid_o,
    output logic             error_uncorrectable_o,
    output logic [AddrW-1:0] error_addr_o
);

  localparam int unsigned CodeDataW = nsp_secded_pkg::DataW;
  localparam int unsigned CheckW = nsp_secded_pkg::CheckW;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned FullCodeW = nsp_secded_pkg::CodeW;
  localparam int unsigned PadW = CodeDataW - DataW;
  localparam int unsigned WritebackSlots = 2;

  if (DataW > CodeDataW || Depth < 2) begin : gen_size_check
    $fatal(1, "DataW must not exceed 64 and Depth must be at least 2");
  end

  typedef enum logic [1:0] {
    PortIdle,
    PortFunctional,
    PortWriteback,
    PortScrub
  } port_user_e;

  typedef struct packed {
    logic             valid;
    logic             functional;
    logic             stale;
    logic [AddrW-1:0] addr;
  } read_tag_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] data;
  } writeback_t;

  // Initialization walk
  logic init_busy;
  logic init_done;
  logic [AddrW-1:0] init_addr;
  logic [AddrW-1:0] init_row_last;

  nsp_init_walk #(
      .AddrW(AddrW)
  ) u_init_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(init_i),
      .last_i(init_row_last),
      .busy_o(init_busy),
      .done_o(init_done),
      .addr_o(init_addr)
  );

  assign init_done_o = init_done;
  assign gnt_o = !init_busy;

  // Port arbitration
  writeback_t [WritebackSlots-1:0] writeback_q;
  logic [WritebackSlots-1:0] writeback_pending;
  logic [WritebackSlots-1:0] writeback_pick;

  // The head's valid bit is implied by the pick
  /* verilator lint_off UNUSEDSIGNAL */
  writeback_t writeback_head;
  /* verilator lint_on UNUSEDSIGNAL */

  port_user_e port_user;
  logic functional_write;
  logic writeback_issue;
  logic ram_req;
  logic ram_write;
  logic [AddrW-1:0] ram_addr;
  logic [DataW-1:0] ram_data;

  // The code of zero-padded data has zero bits above DataW, which are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FullCodeW-1:0] ram_code;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CodeW-1:0] ram_rdata;

  always_comb begin
    for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
      writeback_pending[slot] = writeback_q[slot].valid;
    end
  end

  // Pick the lowest pending write-back slot
  assign writeback_pick = writeback_pending & (~writeback_pending + 1'b1);

  always_comb begin
    writeback_head = '0;
    for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
      if (writeback_pick[slot]) begin
        writeback_head = writeback_q[slot];
      end
    end
  end

  // Give the port to init, then functional requests, write-backs and scrubs
  always_comb begin
    if (init_busy) begin
      port_user = PortIdle;
    end else if (req_i) begin
      port_user = PortFunctional;
    end else if (|writeback_pending) begin
      port_user = PortWriteback;
    end else if (scrub_req_i) begin
      port_user = PortScrub;
    end else begin
      port_user = PortIdle;
    end
  end

  assign scrub_gnt_o = port_user == PortScrub;
  assign functional_write = (port_user == PortFunctional) && write_i;
  assign writeback_issue = port_user == PortWriteback;

  // Select the port operation
  always_comb begin
    ram_req   = 1'b1;
    ram_write = 1'b0;
    ram_addr  = addr_i;
    ram_data  = wdata_i;
    unique case (port_user)
      PortFunctional: begin
        ram_write = write_i;
      end
      PortWriteback: begin
        ram_write = 1'b1;
        ram_addr  = writeback_head.addr;
        ram_data  = writeback_head.data;
      end
      PortScrub: begin
        ram_addr = scrub_addr_i;
      end
      PortIdle: begin
        ram_req   = init_busy;
        ram_write = init_busy;
        ram_addr  = init_addr;
        ram_data  = '0;
      end
    endcase
  end

  nsp_secded_72_64_enc u_enc (
      .data_i({{PadW{1'b0}}, ram_data}),
      .code_o(ram_code)
  );

  nsp_ram_1rw #(
      .Width(CodeW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i({ram_code[CodeDataW+:CheckW], ram_code[DataW-1:0]}),
      .broadcast_i(init_busy),
      .row_last_o(init_row_last),
      .rdata_o(ram_rdata)
  );

  // Read tags for the RAM answer and the registered word
  read_tag_t read_q[1:2];
  logic [CodeW-1:0] raw_q;

  // Mark a read stale when a functional write to its word follows it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q[1] <= '0;
      read_q[2] <= '0;
    end else begin
      read_q[1].valid <= ram_req && !ram_write;
      read_q[1].functional <= port_user == PortFunctional;
      read_q[1].stale <= 1'b0;
      read_q[1].addr <= ram_addr;
      read_q[2] <= read_q[1];
      read_q[2].stale <= functional_write && (addr_i == read_q[1].addr);
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q <= ram_rdata;
  end

  // The padding bits of the decoded word are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CodeDataW-1:0] decoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic corrected;
  logic uncorrectable;
  logic decode_valid;
  logic enqueue;

  // Decode the registered word. Only the class of an error is used, not its syndrome.
  /* verilator lint_off PINCONNECTEMPTY */
  nsp_secded_72_64_dec u_dec (
      .code_i({raw_q[DataW+:CheckW], {PadW{1'b0}}, raw_q[DataW-1:0]}),
      .data_o(decoded),
      .syndrome_o(),
      .corrected_o(corrected),
      .uncorrectable_o(uncorrectable)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign decode_valid = read_q[2].valid;

  // Queue a write-back unless a functional write has reached the word since the read
  assign enqueue = decode_valid && corrected && !read_q[2].stale && !init_busy
      && !(functional_write && (addr_i == read_q[2].addr));

  // Return read data and report errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_o <= 1'b0;
      error_valid_o <= 1'b0;
    end else begin
      rvalid_o <= decode_valid && read_q[2].functional;
      error_valid_o <= decode_valid && (corrected || uncorrectable);
    end
  end

  always_ff @(posedge clk_i) begin
    rdata_o <= decoded[DataW-1:0];
    rpoison_o <= uncorrectable;
    error_uncorrectable_o <= uncorrectable;
    error_addr_o <= read_q[2].addr;
  end

  // Write-back slots
  logic [WritebackSlots-1:0] slot_match;
  logic [WritebackSlots-1:0] slot_free;
  logic [WritebackSlots-1:0] slot_target;

  always_comb begin
    for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
      slot_match[slot] = writeback_q[slot].valid && (writeback_q[slot].addr == read_q[2].addr);
    end
  end

  // Pick a slot already holding the word, else the lowest free slot. A full queue drops the
  // write-back, and the word is corrected again on its next read or scrub.
  assign slot_free   = ~writeback_pending & (writeback_pending + 1'b1);
  assign slot_target = (|slot_match) ? slot_match : slot_free;

  // Issue, cancel on a functional write to the word, and fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_q <= '0;
    end else if (init_i || init_busy) begin
      writeback_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
        if (writeback_issue && writeback_pick[slot]) begin
          writeback_q[slot].valid <= 1'b0;
        end
        if (functional_write && writeback_q[slot].valid && (writeback_q[slot].addr == addr_i)) begin
          writeback_q[slot].valid <= 1'b0;
        end
        if (enqueue && slot_target[slot]) begin
          writeback_q[slot].valid <= 1'b1;
          writeback_q[slot].addr  <= read_q[2].addr;
          writeback_q[slot].data  <= decoded[DataW-1:0];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check that no write-back lands after a functional write that followed its read
  typedef longint unsigned cycle_t;

  cycle_t cycle_q;
  cycle_t read_cycle_q[1:2];
  cycle_t slot_read_cycle_q[WritebackSlots];
  cycle_t last_write_cycle[cycle_t];
  cycle_t head_read_cycle;

  always_comb begin
    head_read_cycle = '0;
    for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
      if (writeback_pick[slot]) begin
        head_read_cycle = slot_read_cycle_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      read_cycle_q[1] <= cycle_q;
      read_cycle_q[2] <= read_cycle_q[1];
      for (int unsigned slot = 0; slot < WritebackSlots; slot++) begin
        if (enqueue && slot_target[slot] && !slot_match[slot]) begin
          slot_read_cycle_q[slot] <= read_cycle_q[2];
        end
      end
    end
  end

  // Record functional and init writes. The table is simulation-only and updated in place.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (writeback_issue && last_write_cycle.exists(cycle_t'(ram_addr))) begin
        WritebackNotStale :
        assert (last_write_cycle[cycle_t'(ram_addr)] < head_read_cycle)
        else $error("write-back to %0d after a newer functional write", ram_addr);
      end
      if (ram_req && ram_write && !writeback_issue) begin
        last_write_cycle[cycle_t'(ram_addr)] = cycle_q;
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

  `NSP_ASSERT(NoGrantDuringInit, init_busy |-> !gnt_o && !scrub_gnt_o)
  `NSP_ASSERT(WritebackNotToWrittenWord,
              functional_write |=> !(writeback_issue && writeback_head.addr == $past(addr_i)))
  `NSP_ASSERT(ReadLatency, req_i && gnt_o && !write_i |-> ##3 rvalid_o)
  `NSP_ASSERT_KNOWN(RvalidKnown, rvalid_o)
  `NSP_ASSERT_KNOWN(GntKnown, gnt_o)

endmodule
