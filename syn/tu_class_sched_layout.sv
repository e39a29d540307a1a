// Class scheduler alone at the layout size.
module tu_class_sched_layout
  import tu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,
    input  logic       node_taken_i,
    output logic       write_done_o,

    input logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,

    // DECISION PIPELINE
    input  logic       s3_valid_i,
    input  class_req_t s3_req_i,
    input  queue_row_t row_i,
    output logic       link_req_valid_o,
    output pointer_t   link_req_o,
    input  link_t      link_i,
    output logic       s4_valid_o,
    output class_rsp_t s4_rsp_o,
    input  logic       s4_kill_i,
    input  logic       s5_squash_i,
    input  logic       commit_valid_i,
    input  commit_t    commit_i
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

  tu_class_sched #(
      .Cfg(TuLayoutCfg)
  ) u_class_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_q),
      .init_done_o      (init_done_o),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o),
      .node_taken_i     (node_taken_i),
      .write_done_o     (write_done_o),
      .pause_i          (pause_i),
      .s3_valid_i       (s3_valid_i),
      .s3_req_i         (s3_req_i),
      .row_i            (row_i),
      .link_req_valid_o (link_req_valid_o),
      .link_req_o       (link_req_o),
      .link_i           (link_i),
      .s4_valid_o       (s4_valid_o),
      .s4_rsp_o         (s4_rsp_o),
      .s4_kill_i        (s4_kill_i),
      .s5_squash_i      (s5_squash_i),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i)
  );

endmodule
