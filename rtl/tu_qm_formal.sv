// Queue manager at the proof size, with flat ports for lint and elaboration.
module tu_qm_formal
  import tu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    output logic init_done_o,
    input logic enq_valid_i,
    input logic [$bits(qm_enq_t)-1:0] enq_i,
    output logic activation_valid_o,
    output logic [$bits(activation_t)-1:0] activation_o,
    input logic s3_valid_i,
    input logic [$bits(class_req_t)-1:0] s3_req_i,
    output logic [$bits(queue_row_t)-1:0] row_o,
    input logic link_req_valid_i,
    input logic [$bits(pointer_t)-1:0] link_req_i,
    output logic [$bits(link_t)-1:0] link_o,
    input logic s5_valid_i,
    input logic [$bits(class_rsp_t)-1:0] s5_rsp_i,
    input logic commit_valid_i,
    input logic [$bits(commit_t)-1:0] commit_i,
    output logic apply_rsp_valid_o,
    output logic [$bits(apply_rsp_t)-1:0] apply_rsp_o,
    output logic dequeue_valid_o,
    output logic [$bits(dequeue_t)-1:0] dequeue_o,
    output logic release_valid_o,
    output logic [$bits(release_t)-1:0] release_o
);

  tu_qm #(
      .Cfg(TuFormalCfg),
      .qm_enq_t(qm_enq_t),
      .activation_t(activation_t),
      .class_req_t(class_req_t),
      .class_rsp_t(class_rsp_t),
      .queue_row_t(queue_row_t),
      .link_t(link_t),
      .commit_t(commit_t),
      .apply_rsp_t(apply_rsp_t),
      .dequeue_t(dequeue_t),
      .release_t(release_t)
  ) u_qm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_o(init_done_o),
      .enq_valid_i(enq_valid_i),
      .enq_i(enq_i),
      .activation_valid_o(activation_valid_o),
      .activation_o(activation_o),
      .s3_valid_i(s3_valid_i),
      .s3_req_i(s3_req_i),
      .row_o(row_o),
      .link_req_valid_i(link_req_valid_i),
      .link_req_i(link_req_i),
      .link_o(link_o),
      .s5_valid_i(s5_valid_i),
      .s5_rsp_i(s5_rsp_i),
      .commit_valid_i(commit_valid_i),
      .commit_i(commit_i),
      .apply_rsp_valid_o(apply_rsp_valid_o),
      .apply_rsp_o(apply_rsp_o),
      .dequeue_valid_o(dequeue_valid_o),
      .dequeue_o(dequeue_o),
      .release_valid_o(release_valid_o),
      .release_o(release_o)
  );

endmodule
