// Meter bank alone at the layout size.
module tu_meter_layout
  import tu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     init_done_o,
    input  control_t control_i,

    // ARRIVALS
    input  logic       req_valid_i,
    input  meter_req_t req_i,
    output logic       rsp_valid_o,
    output meter_rsp_t rsp_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o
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

  tu_meter #(
      .Cfg(TuLayoutCfg)
  ) u_meter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_q),
      .init_done_o      (init_done_o),
      .control_i        (control_i),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o)
  );

endmodule
