// Far engine with its item buffer

module nsp_far_items_bench
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  config_t             [   NumEpochs-1:0] config_i,
    input  logic                                   init_i,
    output logic                                   init_done_o,
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  row_beat_t                              in_data_i,
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output row_beat_t                              out_data_o,
    output plan_read_t                             plan_read_o,
    input  logic                                   plan_ready_i,
    input  plan_entry_t                            plan_data_i,
    output logic                                   req_valid_o,
    input  logic                                   req_ready_i,
    output mem_request_t                           req_o,
    output logic                                   write_valid_o,
    input  logic                                   write_ready_i,
    output mem_write_t                             write_o,
    input  logic                                   read_valid_i,
    output logic                                   read_ready_o,
    input  mem_read_t                              read_i,
    input  logic                                   response_valid_i,
    input  mem_write_response_t                    response_i,
    input  logic                [RetireCountW-1:0] boxcar_retired_i,
    input  counter_read_t                          counter_read_i,
    output logic                [            31:0] counter_data_o,
    output logic                                   error_valid_o,
    input  logic                                   error_ready_i,
    output error_event_t                           error_o,
    output logic                [  EventSpanW-1:0] error_span_o,
    input  logic                                   scrub_req_i,
    output scrub_answer_t                          scrub_answer_o,
    output logic                                   items_error_valid_o,
    input  logic                                   items_error_ready_i,
    output error_event_t                           items_error_o,
    output logic                [  EventSpanW-1:0] items_error_span_o
);

  logic far_init_done;
  logic items_init_done;
  logic far_out_valid;
  logic far_out_ready;
  row_beat_t far_out_data;

  nsp_fdmt_far u_far (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .config_i        (config_i),
      .init_i          (init_i),
      .init_done_o     (far_init_done),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready_o),
      .in_data_i       (in_data_i),
      .out_valid_o     (far_out_valid),
      .out_ready_i     (far_out_ready),
      .out_data_o      (far_out_data),
      .plan_read_o     (plan_read_o),
      .plan_ready_i    (plan_ready_i),
      .plan_data_i     (plan_data_i),
      .req_valid_o     (req_valid_o),
      .req_ready_i     (req_ready_i),
      .req_o           (req_o),
      .write_valid_o   (write_valid_o),
      .write_ready_i   (write_ready_i),
      .write_o         (write_o),
      .read_valid_i    (read_valid_i),
      .read_ready_o    (read_ready_o),
      .read_i          (read_i),
      .response_valid_i(response_valid_i),
      .response_i      (response_i),
      .boxcar_retired_i(boxcar_retired_i),
      .counter_read_i  (counter_read_i),
      .counter_data_o  (counter_data_o),
      .error_valid_o   (error_valid_o),
      .error_ready_i   (error_ready_i),
      .error_o         (error_o),
      .error_span_o    (error_span_o),
      .scrub_req_i     (scrub_req_i),
      .scrub_answer_o  (scrub_answer_o)
  );

  nsp_fdmt_far_items u_items (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (init_i),
      .init_done_o  (items_init_done),
      .in_valid_i   (far_out_valid),
      .in_ready_o   (far_out_ready),
      .in_data_i    (far_out_data),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_data_o),
      .error_valid_o(items_error_valid_o),
      .error_ready_i(items_error_ready_i),
      .error_o      (items_error_o),
      .error_span_o (items_error_span_o)
  );

  assign init_done_o = far_init_done && items_init_done;

endmodule
