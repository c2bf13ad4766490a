// Trigger queue with hold-off

`include "nsp_assert.svh"

module nsp_cand_trigger
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    enable_i,
    input config_t [NumEpochs-1:0] config_i,

    // Hold-off state clearing during initialization
    input logic             clear_i,
    input logic [BeamW-1:0] clear_beam_i,

    // Trigger events from the cluster unit
    input  logic       event_valid_i,
    output logic       event_ready_o,
    input  candidate_t event_i,

    // Trigger port
    output logic     trig_valid_o,
    input  logic     trig_ready_i,
    output trigger_t trig_data_o,

    // Counter updates
    input  logic              holdoff_room_i,
    output logic              holdoff_o,
    output logic [ BeamW-1:0] holdoff_beam_o,
    input  logic              sent_room_i,
    output logic              sent_o,
    output logic [ BeamW-1:0] sent_beam_o,
    output logic              overflow_o,
    output logic [ BeamW-1:0] overflow_beam_o,
    output logic [GrainW-1:0] overflow_grain_o
);

  localparam int unsigned HoldoffW = $bits(holdoff_t);
  localparam int unsigned LengthW = SweepW + 1;
  localparam int unsigned MarginW = 18;
  localparam int unsigned LengthSumW = (SweepW > MarginW ? SweepW : MarginW) + 1;
  localparam int unsigned FillW = $clog2(Depth + 1);

  // Accepted event with its epoch's settings
  logic p0_valid_q;
  candidate_t p0_event_q;
  logic [15:0] p0_holdoff_q;
  logic [15:0] p0_dump_pre_q;
  logic [15:0] p0_dump_post_q;
  logic [SampleTimeW-1:0] p0_release;
  logic [SampleTimeW-1:0] p0_start_part;
  logic [MarginW-1:0] p0_length_part;

  // Hold-off word on its way out of the RAM
  logic p1_valid_q;
  // A trigger record carries no epoch, box, hit count or marks of the event
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t p1_event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SampleTimeW-1:0] p1_release_q;
  logic [SampleTimeW-1:0] p1_start_part_q;
  logic [MarginW-1:0] p1_length_part_q;
  logic [15:0] p1_dump_pre_q;
  holdoff_t ram_read_data;
  logic [SampleTimeW-1:0] p1_start;
  logic [LengthSumW-1:0] p1_length_sum;
  logic [LengthW-1:0] p1_length;

  // Decision stage
  logic p2_valid_q;
  logic [BeamW-1:0] p2_beam_q;
  logic [SampleTimeW-1:0] p2_time_q;
  logic [SampleTimeW-1:0] p2_release_q;
  holdoff_t p2_stored_q;
  trigger_t p2_record_q;
  holdoff_t stored;
  logic pass;
  logic push;
  logic queue_ready;
  logic [FillW-1:0] queue_level;

  // Hold-off writes the RAM has not yet shown to a read
  logic w1_valid_q;
  logic [BeamW-1:0] w1_beam_q;
  logic [SampleTimeW-1:0] w1_release_q;
  logic w2_valid_q;
  logic [BeamW-1:0] w2_beam_q;
  logic [SampleTimeW-1:0] w2_release_q;

  logic ram_write;
  logic [BeamW-1:0] ram_write_beam;
  holdoff_t ram_write_data;
  logic queue_valid;

  // Take an event when its hold-off count cannot be lost
  assign event_ready_o = enable_i && holdoff_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= event_valid_i && event_ready_o;
      p1_valid_q <= p0_valid_q;
      p2_valid_q <= p1_valid_q;
    end
  end

  // Compute the release time and the dump window margins
  assign p0_release = p0_event_q.sample_time + SampleTimeW'(p0_holdoff_q);
  assign p0_start_part = p0_event_q.sample_time - SampleTimeW'(p0_event_q.sweep);
  assign p0_length_part = MarginW'(p0_dump_pre_q) + MarginW'(p0_dump_post_q) + 1'b1;

  // Finish the dump window
  assign p1_start = p1_start_part_q - SampleTimeW'(p1_dump_pre_q);
  assign p1_length_sum = LengthSumW'(p1_event_q.sweep) + LengthSumW'(p1_length_part_q);
  assign p1_length = (p1_length_sum > LengthSumW'({LengthW{1'b1}})) ? '1 : LengthW'(p1_length_sum);

  // Take the settings of the event's own epoch as it enters. Events of two epochs can be in flight
  // together after a commit, and the port lookup has no room for the adds behind it.
  always_ff @(posedge clk_i) begin
    p0_event_q <= event_i;
    p0_holdoff_q <= config_i[event_i.epoch].trigger_holdoff;
    p0_dump_pre_q <= config_i[event_i.epoch].dump_pre;
    p0_dump_post_q <= config_i[event_i.epoch].dump_post;
    p1_event_q <= p0_event_q;
    p1_dump_pre_q <= p0_dump_pre_q;
    p1_release_q <= p0_release;
    p1_start_part_q <= p0_start_part;
    p1_length_part_q <= p0_length_part;
    p2_beam_q <= p1_event_q.beam;
    p2_time_q <= p1_event_q.sample_time;
    p2_release_q <= p1_release_q;
    p2_stored_q <= ram_read_data;
    p2_record_q <= '{
        beam: p1_event_q.beam,
        level: p1_event_q.level,
        sweep: p1_event_q.sweep,
        sample_time: p1_event_q.sample_time,
        width: p1_event_q.width,
        snr: p1_event_q.snr,
        dump_start: p1_start,
        dump_length: p1_length
    };
  end

  // Last release time per beam
  nsp_ram_1r1w #(
      .Width(HoldoffW),
      .Depth(MaxBeams)
  ) u_holdoff_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(ram_write_beam),
      .write_data_i(ram_write_data),
      .read_i(p0_valid_q),
      .read_addr_i(p0_event_q.beam),
      .read_data_o(ram_read_data)
  );

  // Forward the two latest hold-off writes
  always_comb begin
    stored = p2_stored_q;
    if (w2_valid_q && (w2_beam_q == p2_beam_q)) begin
      stored = '{sent: 1'b1, release_time: w2_release_q};
    end
    if (w1_valid_q && (w1_beam_q == p2_beam_q)) begin
      stored = '{sent: 1'b1, release_time: w1_release_q};
    end
  end

  // Decide: held off, queued or lost. Sample times wrap, so the release is compared by the sign of
  // the difference modulo 2^35, as the cluster unit orders times.
  assign pass = !stored.sent || !time_before(p2_time_q, stored.release_time);
  assign push = p2_valid_q && pass;
  assign holdoff_o = p2_valid_q && !pass;
  assign holdoff_beam_o = p2_beam_q;
  assign overflow_o = push && !queue_ready;
  assign overflow_beam_o = p2_beam_q;
  assign overflow_grain_o = p2_time_q[SampleTimeW-1:GrainLsb];

  assign ram_write = clear_i || (push && queue_ready);
  assign ram_write_beam = clear_i ? clear_beam_i : p2_beam_q;
  assign ram_write_data = clear_i ? '0 : '{sent: 1'b1, release_time: p2_release_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= push && queue_ready;
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    w1_beam_q <= p2_beam_q;
    w1_release_q <= p2_release_q;
    w2_beam_q <= w1_beam_q;
    w2_release_q <= w1_release_q;
  end

  // Queue records for the port
  nsp_fifo_sync #(
      .Width(TriggerW),
      .Depth(Depth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(push),
      .in_ready_o(queue_ready),
      .in_data_i(p2_record_q),
      .out_valid_o(queue_valid),
      .out_ready_i(trig_ready_i && sent_room_i),
      .out_data_o(trig_data_o),
      .level_o(queue_level)
  );

  // Offer a record only while its sent count has room
  assign trig_valid_o = queue_valid && sent_room_i;
  assign sent_o = trig_valid_o && trig_ready_i;
  assign sent_beam_o = trig_data_o.beam;

  `NSP_ASSERT(NoEventDuringClear, clear_i |-> !p0_valid_q && !p1_valid_q && !p2_valid_q)
  `NSP_ASSERT(TriggerHeld, trig_valid_o && !trig_ready_i |=> trig_valid_o && $stable(trig_data_o))
  `NSP_ASSERT(OneOutcome, p2_valid_q |-> $onehot({holdoff_o, overflow_o, push && queue_ready}))
  `NSP_ASSERT(QueueBound, 32'(queue_level) <= Depth)
  `NSP_ASSERT_KNOWN(EventReadyKnown, event_ready_o)
  `NSP_ASSERT_KNOWN(TrigValidKnown, trig_valid_o)

endmodule
