// Shaper engine alone at the layout size, with the slot phase flop that the top gives it.
module tu_shaper_layout
  import tu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     init_done_o,
    input  control_t control_i,

    // TABLE
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // DECISIONS
    input  logic          s3_valid_i,
    input  class_req_t    s3_req_i,
    input  logic          check_valid_i,
    input  shaper_check_t check_i,
    output shaper_ok_t    ok_o,
    input  logic          s5_squash_i,
    input  logic          commit_valid_i,
    input  commit_t       commit_i,
    output logic          spend_valid_o,
    output shaper_spend_t spend_o,

    // EVENTS AND PORT LEVELS
    output logic          event_valid_o,
    output shaper_event_t event_o,
    input  logic          event_ready_i,
    output shaper_port_t  port_o
);

  // SLOT PHASE
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  tu_shaper #(
      .Cfg(TuLayoutCfg)
  ) u_shaper (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_q),
      .init_done_o      (init_done_o),
      .control_i        (control_i),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o),
      .s3_valid_i       (s3_valid_i),
      .s3_req_i         (s3_req_i),
      .check_valid_i    (check_valid_i),
      .check_i          (check_i),
      .ok_o             (ok_o),
      .s5_squash_i      (s5_squash_i),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .spend_valid_o    (spend_valid_o),
      .spend_o          (spend_o),
      .event_valid_o    (event_valid_o),
      .event_o          (event_o),
      .event_ready_i    (event_ready_i),
      .port_o           (port_o)
  );

endmodule
