// Beam states and lookup

`include "nsp_assert.svh"

module nsp_ctrl_beam
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit application
    input  logic                apply_i,
    input  logic                shape_change_i,
    input  logic [MaxBeams-1:0] shadow_enable_i,
    input  logic [         3:0] shadow_beams_log2_i,
    input  logic [         3:0] delay_log2_i,
    input  logic [  GrainW-1:0] grain_i,
    output logic                ready_o,
    output logic                any_enabled_o,

    // Confirmed sequence jump
    input  logic              jump_valid_i,
    input  logic [GrainW-1:0] jump_grain_i,
    output logic              jump_ready_o,

    // Fault actions
    input  logic                quarantine_valid_i,
    input  logic [   BeamW-1:0] quarantine_beam_i,
    input  logic                rejoin_valid_i,
    input  logic [   BeamW-1:0] rejoin_beam_i,
    output logic [MaxBeams-1:0] enabled_o,
    output logic [MaxBeams-1:0] quarantined_o,
    output logic                entered_o,

    // Ingest lookup
    input  beam_query_t query_i,
    output beam_reply_t reply_o,

    // Host lookup
    input  logic                     host_request_i,
    input  logic        [ BeamW-1:0] host_beam_i,
    output logic                     host_done_o,
    output beam_state_e              host_state_o,
    output logic        [GrainW-1:0] host_prime_start_o
);

  localparam int unsigned WalkW = $clog2(MaxBeams + 1);
  localparam logic [GrainW-1:0] FollowGrains = GrainW'(1) << (GrainW - 2);

  // Per-beam flags
  logic [MaxBeams-1:0] enabled_q;
  logic [MaxBeams-1:0] quarantined_q;
  logic [MaxBeams-1:0] rejoin_q;
  logic [MaxBeams-1:0] restart_q;
  logic [MaxBeams-1:0] stamp_pending_q;
  logic [MaxBeams-1:0] enabled_d;
  logic [MaxBeams-1:0] quarantined_d;
  logic [MaxBeams-1:0] rejoin_d;
  logic [MaxBeams-1:0] restart_d;
  logic [MaxBeams-1:0] stamp_pending_d;
  logic [MaxBeams-1:0] enabled_next;
  logic [MaxBeams-1:0] stamp_next;
  logic [MaxBeams-1:0] searching;

  // Prime start walk
  logic [GrainW-1:0] stamp_grain_q;
  logic walking_q;
  logic [WalkW-1:0] walk_index_q;
  logic [BeamW-1:0] walk_beam;
  logic walk_write;
  logic walk_step;
  logic jump_start;

  // Lookup pipeline
  logic host_pending_q;
  logic lookup_valid;
  logic lookup_host;
  logic [BeamW-1:0] lookup_beam;
  logic [GrainW-1:0] lookup_grain;
  logic [GrainW-1:0] stored_prime;
  logic restart_write;
  logic follow_due;
  logic follow_write;
  logic [GrainW-1:0] follow_prime;

  logic s1_valid_q;
  logic s1_host_q;
  logic [BeamW-1:0] s1_beam_q;
  logic s1_pending_q;
  logic s1_restart_q;
  logic s1_enabled_q;
  logic s1_quarantined_q;
  logic s1_rejoin_q;
  logic [GrainW-1:0] s1_grain_q;
  logic [GrainW-1:0] s1_stamp_q;
  logic s2_valid_q;
  logic s2_host_q;
  logic s2_enabled_q;
  logic s2_quarantined_q;
  logic s2_rejoin_q;
  logic s2_follow_q;
  logic [BeamW-1:0] s2_beam_q;
  logic [GrainW-1:0] s2_grain_q;
  logic [GrainW-1:0] s2_prime_q;
  logic [GrainW-1:0] s2_elapsed_q;
  logic s3_valid_q;
  logic s3_host_q;
  logic s3_reply_q;
  beam_state_e s3_state_q;
  logic [GrainW-1:0] s3_prime_q;
  logic [GrainW-1:0] sweep_mask;
  logic primed;

  // Enable only beams inside the configured count
  always_comb begin
    for (int b = 0; b < MaxBeams; b++) begin
      enabled_next[b] = shadow_enable_i[b] && ((b >> shadow_beams_log2_i) == 0);
    end
  end

  assign searching = enabled_q & ~quarantined_q;
  assign stamp_next = shape_change_i ? enabled_next : (enabled_next & ~enabled_q);
  assign jump_ready_o = !walking_q && !apply_i;
  assign jump_start = jump_valid_i && jump_ready_o;

  // Apply fault actions, then the commit or a jump, to the flags
  always_comb begin
    enabled_d = enabled_q;
    quarantined_d = quarantined_q;
    rejoin_d = rejoin_q;
    restart_d = restart_q;
    stamp_pending_d = stamp_pending_q;

    if (walk_write) begin
      stamp_pending_d[walk_beam] = 1'b0;
    end
    if (restart_write) begin
      restart_d[s1_beam_q] = 1'b0;
    end

    if (quarantine_valid_i && searching[quarantine_beam_i]) begin
      quarantined_d[quarantine_beam_i] = 1'b1;
      restart_d[quarantine_beam_i] = 1'b0;
    end
    if (rejoin_valid_i && quarantined_q[rejoin_beam_i]) begin
      quarantined_d[rejoin_beam_i] = 1'b0;
      rejoin_d[rejoin_beam_i] = 1'b1;
      restart_d[rejoin_beam_i] = 1'b1;
    end

    if (apply_i) begin
      enabled_d = enabled_next;
      stamp_pending_d = stamp_next;
      quarantined_d = quarantined_d & enabled_next & ~stamp_next;
      rejoin_d = rejoin_d & enabled_next & ~stamp_next;
      restart_d = restart_d & enabled_next & ~stamp_next;
    end else if (jump_start) begin
      stamp_pending_d = searching;
      rejoin_d = rejoin_d & ~searching;
      restart_d = restart_d & ~searching;
    end
  end

  // A commit that primes or stops the beam in the same cycle overrides the quarantine
  assign entered_o = quarantine_valid_i && searching[quarantine_beam_i]
      && !(apply_i && (stamp_next[quarantine_beam_i] || !enabled_next[quarantine_beam_i]));

  // Stamp prime starts one beam a cycle after a commit or a jump. A lookup's restart stamp takes
  // the write port first, and the walk waits for it.
  assign walk_beam = walk_index_q[BeamW-1:0];
  assign walk_write = walking_q && stamp_pending_q[walk_beam] && !restart_write;
  assign walk_step = walking_q && !(stamp_pending_q[walk_beam] && restart_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= '0;
      quarantined_q <= '0;
      rejoin_q <= '0;
      restart_q <= '0;
      stamp_pending_q <= '0;
      stamp_grain_q <= '0;
      walking_q <= 1'b0;
      walk_index_q <= '0;
    end else begin
      enabled_q <= enabled_d;
      quarantined_q <= quarantined_d;
      rejoin_q <= rejoin_d;
      restart_q <= restart_d;
      stamp_pending_q <= stamp_pending_d;
      if (apply_i || jump_start) begin
        stamp_grain_q <= apply_i ? grain_i : jump_grain_i;
        walking_q <= 1'b1;
        walk_index_q <= '0;
      end else if (walk_step) begin
        walk_index_q <= walk_index_q + 1'b1;
        if (walk_index_q == WalkW'(MaxBeams - 1)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  assign ready_o = !walking_q;
  assign any_enabled_o = |enabled_q;
  assign enabled_o = enabled_q;
  assign quarantined_o = quarantined_q;

  // Hold a host lookup until the ingest port leaves a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
    end else if (host_request_i) begin
      host_pending_q <= 1'b1;
    end else if (!query_i.valid) begin
      host_pending_q <= 1'b0;
    end
  end

  assign lookup_valid = query_i.valid || host_pending_q;
  assign lookup_host = !query_i.valid;
  assign lookup_beam = query_i.valid ? query_i.beam : host_beam_i;
  assign lookup_grain = query_i.valid ? query_i.grain : grain_i;

  // The first ingest lookup after a rejoin stamps its own grain as the prime start, so the prime
  // start is always the first grain that the beam searches again.
  assign restart_write = s1_valid_q && !s1_host_q && s1_restart_q && !s1_pending_q;

  // Move a long-searching beam's prime start up to 2^30 grains behind the lookup's grain, so no
  // item of the beam ever ages past 2^31 grains and reads as before its prime start. The write
  // takes the port last and never during a walk, so it cannot overwrite a newer stamp, and a
  // skipped write is made again by the next lookup.
  assign follow_due = s2_valid_q && s2_follow_q && (s2_elapsed_q[GrainW-1:GrainW-2] == 2'b01);
  assign follow_write = follow_due && !restart_write && !walking_q;
  assign follow_prime = {s2_grain_q[GrainW-1:GrainW-2] - 2'd1, s2_grain_q[GrainW-3:0]};

  nsp_ram_1r1w #(
      .Width(GrainW),
      .Depth(MaxBeams)
  ) u_prime_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(restart_write || walk_write || follow_write),
      .write_addr_i(restart_write ? s1_beam_q : walk_write ? walk_beam : s2_beam_q),
      .write_data_i(restart_write ? s1_grain_q : walk_write ? stamp_grain_q : follow_prime),
      .read_i(lookup_valid),
      .read_addr_i(lookup_beam),
      .read_data_o(stored_prime)
  );

  // Read the flags and the stored prime start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_host_q <= 1'b0;
      s1_beam_q <= '0;
      s1_pending_q <= 1'b0;
      s1_restart_q <= 1'b0;
      s1_enabled_q <= 1'b0;
      s1_quarantined_q <= 1'b0;
      s1_rejoin_q <= 1'b0;
      s1_grain_q <= '0;
      s1_stamp_q <= '0;
    end else begin
      s1_valid_q <= lookup_valid;
      if (lookup_valid) begin
        s1_host_q <= lookup_host;
        s1_beam_q <= lookup_beam;
        s1_pending_q <= stamp_pending_q[lookup_beam];
        s1_restart_q <= restart_q[lookup_beam] && !quarantined_q[lookup_beam];
        s1_enabled_q <= enabled_q[lookup_beam];
        s1_quarantined_q <= quarantined_q[lookup_beam];
        s1_rejoin_q <= rejoin_q[lookup_beam];
        s1_grain_q <= lookup_grain;
        s1_stamp_q <= stamp_grain_q;
      end
    end
  end

  // Measure the time since prime start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_host_q <= 1'b0;
      s2_enabled_q <= 1'b0;
      s2_quarantined_q <= 1'b0;
      s2_rejoin_q <= 1'b0;
      s2_follow_q <= 1'b0;
      s2_beam_q <= '0;
      s2_grain_q <= '0;
      s2_prime_q <= '0;
      s2_elapsed_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_host_q <= s1_host_q;
        s2_enabled_q <= s1_enabled_q;
        s2_quarantined_q <= s1_quarantined_q;
        s2_rejoin_q <= s1_rejoin_q;
        s2_follow_q <= !s1_host_q && s1_enabled_q && !s1_quarantined_q && !s1_pending_q
            && !s1_restart_q;
        s2_beam_q <= s1_beam_q;
        s2_grain_q <= s1_grain_q;
        if (s1_pending_q) begin
          s2_prime_q   <= s1_stamp_q;
          s2_elapsed_q <= s1_grain_q - s1_stamp_q;
        end else if (s1_restart_q) begin
          s2_prime_q   <= s1_grain_q;
          s2_elapsed_q <= '0;
        end else begin
          s2_prime_q   <= stored_prime;
          s2_elapsed_q <= s1_grain_q - stored_prime;
        end
      end
    end
  end

  // Compare against one largest sweep, 4 x D samples or D / 2 grains
  assign sweep_mask = ~((GrainW'(1) << (delay_log2_i - 4'd1)) - 1'b1);
  assign primed = !s2_elapsed_q[GrainW-1] && ((s2_elapsed_q & sweep_mask) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_host_q  <= 1'b0;
      s3_reply_q <= 1'b0;
      s3_state_q <= BeamOff;
      s3_prime_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_reply_q <= s2_valid_q && !s2_host_q;
      if (s2_valid_q) begin
        s3_host_q  <= s2_host_q;
        s3_prime_q <= !s2_enabled_q ? '0 : follow_due ? follow_prime : s2_prime_q;
        if (!s2_enabled_q) begin
          s3_state_q <= BeamOff;
        end else if (s2_quarantined_q) begin
          s3_state_q <= BeamQuarantine;
        end else if (primed) begin
          s3_state_q <= BeamRun;
        end else begin
          s3_state_q <= s2_rejoin_q ? BeamRejoin : BeamPrime;
        end
      end
    end
  end

  assign reply_o = '{valid: s3_reply_q, state: s3_state_q, prime_start: s3_prime_q};
  assign host_done_o = s3_valid_q && s3_host_q;
  assign host_state_o = s3_state_q;
  assign host_prime_start_o = s3_prime_q;

  // Walk, flag and lookup invariants
  `NSP_ASSERT(ApplyOnlyWhenIdle, apply_i |-> !walking_q)
  `NSP_ASSERT(
      WalkEndsClean,
      walking_q && walk_step && walk_index_q == WalkW'(MaxBeams - 1) |=> stamp_pending_q == '0)
  `NSP_ASSERT(QuarantineOnlyEnabled, (quarantined_q & ~enabled_q) == '0)
  `NSP_ASSERT(RejoinOnlyEnabled, (rejoin_q & ~enabled_q) == '0)
  `NSP_ASSERT(OneStampWriter, !(walk_write && restart_write))

  // Prime start write priority and the age bound of a searching lookup
  `NSP_ASSERT(FollowYieldsToStamps, follow_write |-> !restart_write && !walk_write && !walking_q)
  `NSP_ASSERT(FollowNeverOverStamp, follow_write |-> !stamp_pending_q[s2_beam_q])
  `NSP_ASSERT(FollowOnlyIngest, follow_write |-> !s2_host_q && s2_enabled_q && !s2_quarantined_q)
  `NSP_ASSERT(FollowedAgeBound,
              s2_valid_q && s2_follow_q && !s2_elapsed_q[GrainW-1] |=> GrainW'($past(s2_grain_q)
              - s3_prime_q) <= FollowGrains)
  `NSP_ASSERT(ReplyLatency, query_i.valid |-> ##BeamLookupLatency reply_o.valid)
  `NSP_ASSERT(ReplyOnlyIngest, reply_o.valid == (s3_valid_q && !s3_host_q))
  `NSP_ASSERT(DisabledReadsOff,
              reply_o.valid && reply_o.state == BeamOff |-> reply_o.prime_start == '0)
  `NSP_ASSERT_KNOWN(ReplyValidKnown, reply_o.valid)


  // Beam states and the flag changes between them
  `NSP_COVER(CoverReplyOff, reply_o.valid && reply_o.state == BeamOff)
  `NSP_COVER(CoverReplyPrime, reply_o.valid && reply_o.state == BeamPrime)
  `NSP_COVER(CoverReplyRun, reply_o.valid && reply_o.state == BeamRun)
  `NSP_COVER(CoverReplyQuarantine, reply_o.valid && reply_o.state == BeamQuarantine)
  `NSP_COVER(CoverReplyRejoin, reply_o.valid && reply_o.state == BeamRejoin)
  `NSP_COVER(CoverEnable, (enabled_q & ~$past(enabled_q)) != '0)
  `NSP_COVER(CoverDisable, (~enabled_q & $past(enabled_q)) != '0)
  `NSP_COVER(CoverQuarantineEnter, (quarantined_q & ~$past(quarantined_q)) != '0)
  `NSP_COVER(CoverQuarantineLeave, (~quarantined_q & $past(quarantined_q) & enabled_q) != '0)
  `NSP_COVER(CoverRejoinLeave, (~rejoin_q & $past(rejoin_q) & enabled_q) != '0)
  `NSP_COVER(CoverFollowWrite, follow_write)
  `NSP_COVER(CoverFollowSkipped, follow_due && !follow_write)

endmodule
