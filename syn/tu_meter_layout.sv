// Meter bank alone at the layout size.
module tu_meter_layout
  import tu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     phase_i,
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

  tu_meter #(
      .Cfg(TuLayoutCfg)
  ) u_meter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_i),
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
