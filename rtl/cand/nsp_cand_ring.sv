// Host ring writer

`include "nsp_assert.svh"

module nsp_cand_ring
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned InflightDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring settings and state
    input  ring_config_t                  ring_config_i,
    input  logic                          clear_i,
    output logic         [RingIndexW-1:0] write_index_o,
    output logic                          faulted_o,

    // Entries to write
    input  logic        entry_valid_i,
    output logic        entry_ready_o,
    input  cand_entry_t entry_i,

    // Memory client
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output mem_request_t        req_o,
    output logic                write_valid_o,
    input  logic                write_ready_i,
    output mem_write_t          write_o,
    input  logic                response_valid_i,
    input  mem_write_response_t response_i,

    // Candidates that reached the host
    output logic             retire_valid_o,
    input  logic             retire_ready_i,
    output logic [BeamW-1:0] retire_beam_o,

    // Entries given up when the ring is set up again
    output logic             discard_valid_o,
    output logic             discard_normal_o,
    output logic [LostW-1:0] discard_lost_o,

    // Write errors
    output logic         error_valid_o,
    output error_event_t error_o
);

  localparam int unsigned PtrW = $clog2(InflightDepth);
  localparam int unsigned TableCountW = $clog2(InflightDepth + 1);
  localparam int unsigned TagLevelW = $clog2(InflightDepth + 1);
  localparam int unsigned SlotDetailW = RingIndexW < DetailW ? RingIndexW : DetailW;

  // Ring settings, registered near their use
  logic [BeatAddrW-1:0] base_q;
  logic [RingIndexW-1:0] size_q;
  logic [RingIndexW-1:0] read_index_q;
  logic [RingRetriesW-1:0] retries_q;

  // Slot and sequence state
  logic [RingIndexW-1:0] slot_q;
  logic [RingIndexW-1:0] slot_next_q;
  logic [RingIndexW-1:0] slot_after_next;
  logic [RingIndexW-1:0] write_index_q;
  logic [RingIndexW-1:0] write_index_next;
  logic [SeqW-1:0] seq_q;
  logic [SeqW-1:0] seq_current;
  logic issued_q;
  logic faulted_q;
  logic clear_pending_q;
  logic gap_q;

  // Table of slots in flight, oldest at the head
  cand_entry_t entry_q[InflightDepth];
  logic [SeqW-1:0] seq_table_q[InflightDepth];
  logic [BeatAddrW-1:0] addr_table_q[InflightDepth];
  logic [RingIndexW-1:0] slot_table_q[InflightDepth];
  logic [RingRetriesW-1:0] tries_q[InflightDepth];
  logic [InflightDepth-1:0] acked_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [TableCountW-1:0] count_q;

  // Request being handed to the memory client
  logic iss_valid_q;
  logic iss_req_done_q;
  logic iss_data_done_q;
  mem_request_t iss_req_q;
  logic [DescriptorW-1:0] iss_data_q;

  logic req_fire;
  logic write_fire;
  logic iss_free;
  logic ring_space;
  logic can_issue;
  logic issue_retry;
  logic issue_new;
  logic issue_any;
  logic [PtrW-1:0] issue_index;
  cand_entry_t issue_entry;
  logic [SeqW-1:0] issue_seq;
  logic [BeatAddrW-1:0] issue_addr;
  logic [DescriptorW-1:0] issue_descriptor;

  logic retry_valid;
  logic [PtrW-1:0] retry_index;
  logic retry_push;
  logic retry_in_ready;
  logic [TagLevelW-1:0] retry_level;
  logic tag_valid;
  logic [PtrW-1:0] tag_index;
  logic tag_in_ready;
  logic [TagLevelW-1:0] tag_level;

  logic response_fail;
  logic fault_set;
  logic head_acked;
  cand_entry_t head_entry;
  logic retire;
  logic discard_phase;
  logic discard;
  logic pop_head;
  logic clear_done;

  // Register the ring settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
      read_index_q <= '0;
      retries_q <= '0;
    end else begin
      base_q <= ring_config_i.base[AxiAddrW-1-:BeatAddrW];
      size_q <= ring_config_i.size;
      read_index_q <= ring_config_i.read_index;
      retries_q <= ring_config_i.retries;
    end
  end

  // Choose a retry first, then a new slot
  assign req_fire = req_valid_o && req_ready_i;
  assign write_fire = write_valid_o && write_ready_i;
  assign iss_free = !iss_valid_q
      || ((iss_req_done_q || req_fire) && (iss_data_done_q || write_fire));
  assign ring_space = (size_q > RingIndexW'(1)) && (slot_next_q != read_index_q);
  assign can_issue = iss_free && !faulted_q && !clear_pending_q && !fault_set;
  assign issue_retry = can_issue && retry_valid;
  assign issue_new = can_issue && !retry_valid && entry_valid_i
      && (count_q < TableCountW'(InflightDepth)) && ring_space;
  assign issue_any = issue_retry || issue_new;
  assign entry_ready_o = issue_new;

  assign issue_index = issue_retry ? retry_index : tail_q;
  assign issue_entry = issue_retry ? entry_q[retry_index] : entry_i;
  assign issue_seq = issue_retry ? seq_table_q[retry_index] : seq_current;
  assign issue_addr = issue_retry ? addr_table_q[retry_index] : base_q + BeatAddrW'(slot_q);

  nsp_cand_descriptor u_descriptor (
      .entry_i(issue_entry),
      .seq_number_i(issue_seq),
      .descriptor_o(issue_descriptor)
  );

  // Load the request and its beat together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
      iss_req_done_q <= 1'b0;
      iss_data_done_q <= 1'b0;
    end else if (iss_free) begin
      iss_valid_q <= issue_any;
      iss_req_done_q <= 1'b0;
      iss_data_done_q <= 1'b0;
    end else begin
      if (req_fire) begin
        iss_req_done_q <= 1'b1;
      end
      if (write_fire) begin
        iss_data_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_free && issue_any) begin
      iss_req_q <= '{
          client: ClientCand,
          write: 1'b1,
          raw: 1'b1,
          search: 1'b0,
          stale: 1'b0,
          beat_addr: issue_addr,
          beats: BurstW'(1),
          beam: issue_entry.candidate.beam,
          level: issue_entry.candidate.level,
          grain: issue_entry.candidate.sample_time[SampleTimeW-1:GrainLsb],
          epoch: issue_entry.candidate.epoch
      };
      iss_data_q <= issue_descriptor;
    end
  end

  assign req_valid_o = iss_valid_q && !iss_req_done_q;
  assign req_o = iss_req_q;
  assign write_valid_o = iss_valid_q && !iss_data_done_q;
  assign write_o = '{data: iss_data_q, last: 1'b1};

  // Remember which slot each outstanding write answers for
  nsp_fifo_sync #(
      .Width(PtrW),
      .Depth(InflightDepth)
  ) u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue_any),
      .in_ready_o(tag_in_ready),
      .in_data_i(issue_index),
      .out_valid_o(tag_valid),
      .out_ready_i(response_valid_i),
      .out_data_o(tag_index),
      .level_o(tag_level)
  );

  // Handle a response: mark the slot, retry it or fault the ring
  assign response_fail = response_valid_i && !response_i.okay;
  assign retry_push = response_fail && !faulted_q && !clear_pending_q
      && (tries_q[tag_index] < retries_q);
  assign fault_set = response_fail && !faulted_q && !clear_pending_q
      && (tries_q[tag_index] >= retries_q);

  nsp_fifo_sync #(
      .Width(PtrW),
      .Depth(InflightDepth)
  ) u_retries (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_done),
      .in_valid_i(retry_push),
      .in_ready_o(retry_in_ready),
      .in_data_i(tag_index),
      .out_valid_o(retry_valid),
      .out_ready_i(issue_retry),
      .out_data_o(retry_index),
      .level_o(retry_level)
  );

  assign error_valid_o = response_fail;
  always_comb begin
    error_o = '0;
    error_o.kind = ErrRingWrite;
    error_o.unit = UnitCand;
    error_o.beam = entry_q[tag_index].candidate.beam;
    error_o.grain = entry_q[tag_index].candidate.sample_time[SampleTimeW-1:GrainLsb];
    error_o.detail = DetailW'(slot_table_q[tag_index][SlotDetailW-1:0]);
  end

  // Retire acknowledged slots from the head, or give them up while the ring is set up again
  assign head_entry = entry_q[head_q];
  assign head_acked = acked_q[head_q];
  assign discard_phase = clear_pending_q && !iss_valid_q && (tag_level == '0);
  assign retire = (count_q != '0) && head_acked && !gap_q
      && (retire_ready_i || head_entry.overflow);
  assign discard = discard_phase && (count_q != '0) && (!head_acked || gap_q);
  assign pop_head = retire || discard;
  assign clear_done = discard_phase && (count_q == '0);

  assign retire_valid_o = retire && !head_entry.overflow;
  assign retire_beam_o = head_entry.candidate.beam;
  assign discard_valid_o = discard;
  assign discard_normal_o = discard && !head_entry.overflow;
  assign discard_lost_o = head_entry.overflow ? head_entry.lost : LostW'(1);

  // Step the sequence number a cycle after each new slot
  // The increment starts at a flop rather than at issue_new, which depends on the memory port's
  // ready in the same cycle. With the enable inside the add, synthesis builds the increment as a
  // carry chain behind that late signal.
  assign seq_current = seq_q + SeqW'(issued_q);

  // Step slot indexes with wrap at the ring size
  assign slot_after_next = (slot_next_q + 1'b1 == size_q) ? '0 : slot_next_q + 1'b1;
  assign write_index_next = (write_index_q + 1'b1 == size_q) ? '0 : write_index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      slot_next_q <= RingIndexW'(1);
      write_index_q <= '0;
      seq_q <= '0;
      issued_q <= 1'b0;
      faulted_q <= 1'b0;
      clear_pending_q <= 1'b0;
      gap_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      seq_q <= seq_current;
      issued_q <= issue_new;
      if (issue_new) begin
        slot_q <= slot_next_q;
        slot_next_q <= slot_after_next;
        tail_q <= tail_q + 1'b1;
      end
      if (pop_head) begin
        head_q <= head_q + 1'b1;
      end
      if (issue_new && !pop_head) begin
        count_q <= count_q + 1'b1;
      end else if (pop_head && !issue_new) begin
        count_q <= count_q - 1'b1;
      end
      if (retire) begin
        write_index_q <= write_index_next;
      end
      if (fault_set) begin
        faulted_q <= 1'b1;
      end
      if (clear_i) begin
        clear_pending_q <= 1'b1;
      end
      if (discard && !head_acked) begin
        gap_q <= 1'b1;
      end
      if (clear_done) begin
        slot_q <= '0;
        slot_next_q <= RingIndexW'(1);
        write_index_q <= '0;
        seq_q <= '0;
        faulted_q <= 1'b0;
        clear_pending_q <= 1'b0;
        gap_q <= 1'b0;
      end
    end
  end

  // Fill and mark table entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else begin
      if (issue_new) begin
        acked_q[tail_q] <= 1'b0;
      end
      if (response_valid_i && response_i.okay) begin
        acked_q[tag_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_new) begin
      entry_q[tail_q] <= entry_i;
      seq_table_q[tail_q] <= seq_current;
      addr_table_q[tail_q] <= issue_addr;
      slot_table_q[tail_q] <= slot_q;
      tries_q[tail_q] <= '0;
    end
    if (retry_push) begin
      tries_q[tag_index] <= tries_q[tag_index] + 1'b1;
    end
  end

  assign write_index_o = write_index_q;
  assign faulted_o = faulted_q;

  `NSP_ASSERT(ResponseExpected, response_valid_i |-> tag_valid)
  `NSP_ASSERT(TagRoom, issue_any |-> tag_in_ready)
  `NSP_ASSERT(RetryRoom, retry_push |-> retry_in_ready)
  `NSP_ASSERT(TableBound, 32'(count_q) <= InflightDepth)
  `NSP_ASSERT(OutstandingBound,
              !clear_pending_q |-> 32'(tag_level) + 32'(retry_level) <= 32'(count_q))
  `NSP_ASSERT(NoIssueWhenFaulted, faulted_q |-> !issue_any)
  `NSP_ASSERT(ClearAfterSequenceStep, clear_done |-> !issued_q)
  `NSP_ASSERT(ReqHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(WriteHeld, write_valid_o && !write_ready_i |=> write_valid_o && $stable(write_o))
  `NSP_ASSERT(FaultHoldsIndex, faulted_q && !clear_pending_q && !retire |=> $stable(write_index_q))
  `NSP_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `NSP_ASSERT_KNOWN(WriteValidKnown, write_valid_o)
  `NSP_ASSERT_KNOWN(FaultKnown, faulted_o)


  // Ring full, retries and fault
  `NSP_COVER(CoverRingFull, can_issue && !retry_valid && entry_valid_i && !ring_space)
  `NSP_COVER(CoverRetrySuccess,
             response_valid_i && response_i.okay && tag_valid && tries_q[tag_index] != '0)
  `NSP_COVER(CoverRingFault, fault_set)

endmodule
