// Intake and admission alone at the layout size.
module tu_admit_layout
  import tu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     start_i,
    output logic     init_done_o,
    input  control_t control_i,
    input  logic     activation_hold_i,

    // AXI4-STREAM INTAKE
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,
    input  logic [127:0] s_axis_tdata_i,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // TREE MAP
    output logic        map_req_valid_o,
    output subscriber_t map_req_o,
    input  group_t      map_group_i,
    input  port_t       map_port_i,

    // METER
    output logic       meter_req_valid_o,
    output meter_req_t meter_req_o,
    input  logic       meter_rsp_valid_i,
    input  meter_rsp_t meter_rsp_i,

    // QUEUE MANAGER, STATISTICS AND DISCARDS
    output logic        enq_valid_o,
    output qm_enq_t     enq_o,
    output logic        discard_valid_o,
    output discard_t    discard_o,
    output logic        stat_valid_o,
    output stat_event_t stat_o,
    input  logic        release_valid_i,
    input  release_t    release_i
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

  tu_admit #(
      .Cfg(TuLayoutCfg)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_q),
      .start_i          (start_i),
      .init_done_o      (init_done_o),
      .control_i        (control_i),
      .activation_hold_i(activation_hold_i),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o),
      .map_req_valid_o  (map_req_valid_o),
      .map_req_o        (map_req_o),
      .map_group_i      (map_group_i),
      .map_port_i       (map_port_i),
      .meter_req_valid_o(meter_req_valid_o),
      .meter_req_o      (meter_req_o),
      .meter_rsp_valid_i(meter_rsp_valid_i),
      .meter_rsp_i      (meter_rsp_i),
      .enq_valid_o      (enq_valid_o),
      .enq_o            (enq_o),
      .discard_valid_o  (discard_valid_o),
      .discard_o        (discard_o),
      .stat_valid_o     (stat_valid_o),
      .stat_o           (stat_o),
      .release_valid_i  (release_valid_i),
      .release_i        (release_i)
  );

endmodule
