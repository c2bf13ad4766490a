// Fault, ring, interrupt and log registers

`include "nsp_assert.svh"

module nsp_ctrl_host_regs
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                write_i,
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbDataW-1:0] wdata_i,
    input  logic [ApbDataW-1:0] byte_mask_i,
    output logic [ApbDataW-1:0] image_o,
    output logic                mapped_o,

    // Beam selection and commands
    output logic          [BeamW-1:0] beam_select_o,
    output beam_command_t             beam_command_o,

    // Fault limits and scrub progress
    output fault_limits_t        fault_limits_o,
    output fault_limits_t        fault_limits_port_o,
    input  logic          [31:0] scrub_words_i,

    // Host ring
    output ring_config_t                  ring_config_o,
    input  logic         [RingIndexW-1:0] ring_write_index_i,
    input  logic                          ring_fault_i,
    output logic                          ring_clear_o,

    // Error log queue
    input  logic                       log_valid_i,
    input  log_entry_t                 log_head_i,
    input  logic       [LogLevelW-1:0] log_level_i,
    input  logic       [         31:0] log_overflow_i,
    output logic                       log_pop_o,
    output logic                       log_overflow_clear_o,
    output logic                       log_close_o,
    input  logic                       log_close_busy_i,

    // Interrupts
    input  logic [NumIrq-1:0] irq_raw_i,
    output logic              irq_o
);

  localparam fault_limits_t LimitsReset = '{
      stall_grains: ResetStallGrains,
      quar_grains: ResetQuarGrains,
      err_limit: ResetErrLimit,
      log_span_max: ResetLogSpanMax,
      flush_timeout: ResetFlushTimeout,
      scrub_interval: ResetScrubInterval
  };
  localparam ring_config_t RingReset = '{retries: ResetRingRetries, default: '0};

  logic [BeamW-1:0] beam_select_q;
  logic [BeamW-1:0] beam_select_d;
  fault_limits_t limits_q;
  fault_limits_t limits_d;
  ring_config_t ring_q;
  ring_config_t ring_d;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_enable_d;
  logic [NumIrq-1:0] irq_clear;
  logic irq_q;
  logic [$bits(fault_limits_t)-1:0] limits_port_inverse_q;
  logic [$bits(ring_config_t)-1:0] ring_port_inverse_q;
  logic [ApbDataW-1:0] image;
  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] written_ones;

  // Read the registers
  always_comb begin
    image = '0;
    mapped_o = 1'b1;
    unique case (addr_i)
      RegBeamSelect: image[BeamW-1:0] = beam_select_q;
      RegBeamCommand: image = '0;
      RegStallGrains: image[LimitW-1:0] = limits_q.stall_grains;
      RegQuarGrains: image[LimitW-1:0] = limits_q.quar_grains;
      RegErrLimit: image[LimitW-1:0] = limits_q.err_limit;
      RegLogSpanMax: image[LimitW-1:0] = limits_q.log_span_max;
      RegFlushTimeout: image = limits_q.flush_timeout;
      RegScrubInterval: image = limits_q.scrub_interval;
      RegScrubWords: image = scrub_words_i;
      RegRingBaseLow: image[31:AddrLowZeroW] = ring_q.base[31:AddrLowZeroW];
      RegRingBaseHigh: image[AddrHighW-1:0] = ring_q.base[AxiAddrW-1:32];
      RegRingSize: image[RingIndexW-1:0] = ring_q.size;
      RegRingReadIndex: image[RingIndexW-1:0] = ring_q.read_index;
      RegRingWriteIndex: image[RingIndexW-1:0] = ring_write_index_i;
      RegRingStatus: image[RingFaultBit] = ring_fault_i;
      RegRingRetries: image[RingRetriesW-1:0] = ring_q.retries;
      RegIrqStatus: image[NumIrq-1:0] = irq_status_q;
      RegIrqEnable: image[NumIrq-1:0] = irq_enable_q;
      RegIrqRaw: image[NumIrq-1:0] = irq_raw_i;
      RegLogLevel: image[LogLevelW-1:0] = log_level_i;
      RegLogWord0: begin
        if (log_valid_i) begin
          image[LogKindLsb+:5] = log_head_i.kind;
          image[LogUnitLsb+:4] = log_head_i.unit;
          image[LogBeamLsb+:BeamW] = log_head_i.beam;
        end
      end
      RegLogWord1: image = log_valid_i ? log_head_i.first : '0;
      RegLogWord2: image = log_valid_i ? log_head_i.last : '0;
      RegLogWord3: begin
        if (log_valid_i) begin
          image[LogDetailLsb+:DetailW] = log_head_i.detail;
          image[LogCountLsb+:16] = log_head_i.count;
        end
      end
      RegLogPop: image = '0;
      RegLogOverflow: image = log_overflow_i;
      RegLogClose: image[0] = log_close_busy_i;
      default: mapped_o = 1'b0;
    endcase
  end

  assign image_o = image;
  assign merged = (image & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign written_ones = wdata_i & byte_mask_i;

  // Write the registers
  always_comb begin
    beam_select_d = beam_select_q;
    limits_d = limits_q;
    ring_d = ring_q;
    irq_enable_d = irq_enable_q;
    irq_clear = '0;
    beam_command_o = '0;
    ring_clear_o = 1'b0;
    log_pop_o = 1'b0;
    log_overflow_clear_o = 1'b0;
    log_close_o = 1'b0;
    if (write_i) begin
      unique case (addr_i)
        RegBeamSelect: beam_select_d = merged[BeamW-1:0];
        RegBeamCommand: begin
          beam_command_o.valid = written_ones[1:0] == BeamCommandQuarantine
              || written_ones[1:0] == BeamCommandRelease;
          beam_command_o.command = written_ones[1] ? BeamCommandRelease : BeamCommandQuarantine;
          beam_command_o.beam = beam_select_q;
        end
        RegStallGrains: limits_d.stall_grains = merged[LimitW-1:0];
        RegQuarGrains: limits_d.quar_grains = merged[LimitW-1:0];
        RegErrLimit: limits_d.err_limit = merged[LimitW-1:0];
        RegLogSpanMax: limits_d.log_span_max = merged[LimitW-1:0];
        RegFlushTimeout: limits_d.flush_timeout = merged;
        RegScrubInterval: limits_d.scrub_interval = merged;
        RegRingBaseLow: ring_d.base[31:0] = {merged[31:AddrLowZeroW], AddrLowZeroW'(0)};
        RegRingBaseHigh: ring_d.base[AxiAddrW-1:32] = merged[AddrHighW-1:0];
        RegRingSize: ring_d.size = merged[RingIndexW-1:0];
        RegRingReadIndex: ring_d.read_index = merged[RingIndexW-1:0];
        RegRingStatus: ring_clear_o = written_ones[RingFaultBit];
        RegRingRetries: ring_d.retries = merged[RingRetriesW-1:0];
        RegIrqStatus: irq_clear = written_ones[NumIrq-1:0];
        RegIrqEnable: irq_enable_d = merged[NumIrq-1:0];
        RegLogPop: log_pop_o = log_valid_i;
        RegLogOverflow: log_overflow_clear_o = 1'b1;
        RegLogClose: log_close_o = written_ones[0];
        default: ;
      endcase
    end
  end

  // Latch interrupt status until cleared
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_raw_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_select_q <= '0;
      limits_q <= LimitsReset;
      ring_q <= RingReset;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      beam_select_q <= beam_select_d;
      limits_q <= limits_d;
      ring_q <= ring_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  // Drive the limit and ring ports from copies of their own, because the registers also fan out
  // to the read image and the unit's own logic. The copies are kept inverted so that synthesis
  // does not merge them with the registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_port_inverse_q <= ~LimitsReset;
      ring_port_inverse_q   <= ~RingReset;
    end else begin
      limits_port_inverse_q <= ~limits_d;
      ring_port_inverse_q   <= ~ring_d;
    end
  end

  assign beam_select_o = beam_select_q;
  assign fault_limits_o = limits_q;
  assign fault_limits_port_o = fault_limits_t'(~limits_port_inverse_q);
  assign ring_config_o = ring_config_t'(~ring_port_inverse_q);
  assign irq_o = irq_q;

  `NSP_ASSERT(IrqFollowsStatus, irq_o |-> |(irq_status_q & irq_enable_q))
  `NSP_ASSERT(LimitsPortFollows, fault_limits_port_o == limits_q)
  `NSP_ASSERT(RingPortFollows, ring_config_o == ring_q)
  `NSP_ASSERT(PopOnlyWithEntry, log_pop_o |-> log_valid_i)

endmodule
