// Node scheduler alone at the layout size.
module tu_node_sched_layout
  import tu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     init_done_o,
    input  control_t control_i,

    // TABLES
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,
    output logic       class_write_taken_o,
    input  logic       class_write_done_i,

    // TREE MAP LOOKUP
    input  logic        map_req_valid_i,
    input  subscriber_t map_req_i,
    output group_t      map_group_o,
    output port_t       map_port_o,

    // ACTIVATIONS, PAUSE AND PORTS
    input  logic                                       activation_valid_i,
    input  activation_t                                activation_i,
    output logic                                       activation_hold_o,
    input  logic        [MaxPorts-1:0][ClassSlots-1:0] pause_i,
    input  logic        [MaxPorts-1:0]                 port_ready_i,

    // DECISION PIPELINE
    output logic       s3_valid_o,
    output class_req_t s3_req_o,
    input  logic       s4_valid_i,
    input  class_rsp_t s4_rsp_i,
    output logic       s4_kill_o,
    output logic       s5_squash_o,

    // CREDIT
    output credit_check_t                credit_check_o,
    input  logic                         credit_ok_i,
    output logic                         credit_charge_valid_o,
    output logic                         credit_hold_valid_o,
    output credit_hold_t                 credit_hold_o,
    output logic          [MaxPorts-1:0] strict_arrival_o,

    // SHAPER
    output logic          shaper_check_valid_o,
    output shaper_check_t shaper_check_o,
    input  shaper_ok_t    shaper_ok_i,
    input  logic          shaper_event_valid_i,
    input  shaper_event_t shaper_event_i,
    output logic          shaper_event_ready_o,
    input  shaper_port_t  shaper_port_i,
    input  logic          spend_valid_i,
    input  shaper_spend_t spend_i,

    // APPLY
    output logic       commit_valid_o,
    output commit_t    commit_o,
    input  logic       apply_rsp_valid_i,
    input  apply_rsp_t apply_rsp_i,

    // SLOT OUTCOME
    output logic          slot_outcome_valid_o,
    output slot_outcome_e slot_outcome_o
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

  tu_node_sched #(
      .Cfg(TuLayoutCfg)
  ) u_node_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .phase_i              (phase_q),
      .init_done_o          (init_done_o),
      .control_i            (control_i),
      .table_req_valid_i    (table_req_valid_i),
      .table_req_i          (table_req_i),
      .table_rsp_valid_o    (table_rsp_valid_o),
      .table_rsp_o          (table_rsp_o),
      .class_write_taken_o  (class_write_taken_o),
      .class_write_done_i   (class_write_done_i),
      .map_req_valid_i      (map_req_valid_i),
      .map_req_i            (map_req_i),
      .map_group_o          (map_group_o),
      .map_port_o           (map_port_o),
      .activation_valid_i   (activation_valid_i),
      .activation_i         (activation_i),
      .activation_hold_o    (activation_hold_o),
      .pause_i              (pause_i),
      .port_ready_i         (port_ready_i),
      .s3_valid_o           (s3_valid_o),
      .s3_req_o             (s3_req_o),
      .s4_valid_i           (s4_valid_i),
      .s4_rsp_i             (s4_rsp_i),
      .s4_kill_o            (s4_kill_o),
      .s5_squash_o          (s5_squash_o),
      .credit_check_o       (credit_check_o),
      .credit_ok_i          (credit_ok_i),
      .credit_charge_valid_o(credit_charge_valid_o),
      .credit_hold_valid_o  (credit_hold_valid_o),
      .credit_hold_o        (credit_hold_o),
      .strict_arrival_o     (strict_arrival_o),
      .shaper_check_valid_o (shaper_check_valid_o),
      .shaper_check_o       (shaper_check_o),
      .shaper_ok_i          (shaper_ok_i),
      .shaper_event_valid_i (shaper_event_valid_i),
      .shaper_event_i       (shaper_event_i),
      .shaper_event_ready_o (shaper_event_ready_o),
      .shaper_port_i        (shaper_port_i),
      .spend_valid_i        (spend_valid_i),
      .spend_i              (spend_i),
      .commit_valid_o       (commit_valid_o),
      .commit_o             (commit_o),
      .apply_rsp_valid_i    (apply_rsp_valid_i),
      .apply_rsp_i          (apply_rsp_i),
      .slot_outcome_valid_o (slot_outcome_valid_o),
      .slot_outcome_o       (slot_outcome_o)
  );

endmodule
