// Queue manager alone at the layout size.
module tu_qm_layout
  import tu_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // ENQUEUE
    input  logic        enq_valid_i,
    input  qm_enq_t     enq_i,
    output logic        activation_valid_o,
    output activation_t activation_o,

    // S3 AND S4
    input  logic       s3_valid_i,
    input  class_req_t s3_req_i,
    output queue_row_t row_o,
    input  logic       link_req_valid_i,
    input  pointer_t   link_req_i,
    output link_t      link_o,

    // S5 DESCRIPTOR READ
    input logic       s5_valid_i,
    input class_rsp_t s5_rsp_i,

    // S6 APPLY
    input  logic       commit_valid_i,
    input  commit_t    commit_i,
    output logic       apply_rsp_valid_o,
    output apply_rsp_t apply_rsp_o,
    output logic       dequeue_valid_o,
    output dequeue_t   dequeue_o,
    output logic       release_valid_o,
    output release_t   release_o
);

  // SLOT PHASE
  // The phase flop of the top is laid out with the unit, so this run times it and its
  // net.
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  tu_qm #(
      .Cfg(TuLayoutCfg)
  ) u_qm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_q),
      .init_done_o       (init_done_o),
      .enq_valid_i       (enq_valid_i),
      .enq_i             (enq_i),
      .activation_valid_o(activation_valid_o),
      .activation_o      (activation_o),
      .s3_valid_i        (s3_valid_i),
      .s3_req_i          (s3_req_i),
      .row_o             (row_o),
      .link_req_valid_i  (link_req_valid_i),
      .link_req_i        (link_req_i),
      .link_o            (link_o),
      .s5_valid_i        (s5_valid_i),
      .s5_rsp_i          (s5_rsp_i),
      .commit_valid_i    (commit_valid_i),
      .commit_i          (commit_i),
      .apply_rsp_valid_o (apply_rsp_valid_o),
      .apply_rsp_o       (apply_rsp_o),
      .dequeue_valid_o   (dequeue_valid_o),
      .dequeue_o         (dequeue_o),
      .release_valid_o   (release_valid_o),
      .release_o         (release_o)
  );

endmodule
