// Boxcar miss counters

`include "nsp_assert.svh"

module nsp_boxcar_counter
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Misses of one row, at most every other cycle
    input logic             update_valid_i,
    input logic [BeamW-1:0] update_beam_i,
    input logic [      3:0] update_amount_i,

    // Counter reads, answered two cycles after the select
    input  counter_read_t        counter_read_i,
    output logic          [31:0] counter_data_o
);

  localparam int unsigned CounterW = 32;

  // Beams written since reset, so that the RAMs need no clearing
  logic [MaxBeams-1:0] written_q;

  // Update pipeline
  logic update_1_q;
  logic [BeamW-1:0] beam_1_q;
  logic [3:0] amount_1_q;
  logic update_2_q;
  logic [BeamW-1:0] beam_2_q;
  logic [3:0] amount_2_q;
  logic [CounterW-1:0] stored_2_q;
  logic [CounterW-1:0] update_data;
  logic [CounterW-1:0] base;
  logic [CounterW-1:0] next;

  // Latest write, for the one write a read cannot yet see
  logic last_valid_q;
  logic [BeamW-1:0] last_beam_q;
  logic [CounterW-1:0] last_value_q;

  // Keep one copy for the updates and one for the reads, written together
  nsp_ram_1r1w #(
      .Width(CounterW),
      .Depth(MaxBeams)
  ) u_update_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(update_2_q),
      .write_addr_i(beam_2_q),
      .write_data_i(next),
      .read_i(update_valid_i),
      .read_addr_i(update_beam_i),
      .read_data_o(update_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_1_q <= 1'b0;
      update_2_q <= 1'b0;
      last_valid_q <= 1'b0;
      written_q <= '0;
    end else begin
      update_1_q <= update_valid_i;
      update_2_q <= update_1_q;
      if (update_2_q) begin
        last_valid_q <= 1'b1;
        written_q[beam_2_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beam_1_q   <= update_beam_i;
    amount_1_q <= update_amount_i;
    beam_2_q   <= beam_1_q;
    amount_2_q <= amount_1_q;
    stored_2_q <= update_data;
    if (update_2_q) begin
      last_beam_q  <= beam_2_q;
      last_value_q <= next;
    end
  end

  // Add the misses to the latest value of the beam
  always_comb begin
    if (last_valid_q && last_beam_q == beam_2_q) begin
      base = last_value_q;
    end else if (written_q[beam_2_q]) begin
      base = stored_2_q;
    end else begin
      base = '0;
    end
    next = base + CounterW'(amount_2_q);
  end

  // Answer counter reads
  logic select;
  logic report_hit_q;
  logic [BeamW-1:0] report_beam_q;
  logic [CounterW-1:0] report_data;
  logic [CounterW-1:0] counter_data_q;

  assign select = counter_read_i.valid && counter_read_i.index == CountMinCountMiss;

  nsp_ram_1r1w #(
      .Width(CounterW),
      .Depth(MaxBeams)
  ) u_report_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(update_2_q),
      .write_addr_i(beam_2_q),
      .write_data_i(next),
      .read_i(select),
      .read_addr_i(counter_read_i.beam),
      .read_data_o(report_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_hit_q   <= 1'b0;
      report_beam_q  <= '0;
      counter_data_q <= '0;
    end else begin
      report_hit_q  <= select;
      report_beam_q <= counter_read_i.beam;
      if (!report_hit_q) begin
        counter_data_q <= '0;
      end else if (last_valid_q && last_beam_q == report_beam_q) begin
        counter_data_q <= last_value_q;
      end else if (written_q[report_beam_q]) begin
        counter_data_q <= report_data;
      end else begin
        counter_data_q <= '0;
      end
    end
  end
  assign counter_data_o = counter_data_q;

  `NSP_ASSERT(UpdatesApart, update_valid_i |=> !update_valid_i)
  `NSP_ASSERT_KNOWN(UpdateKnown, update_valid_i)

endmodule
