// Shaper control alone at the layout size, with the slot phase flop that the top gives the shaper.
module tu_shaper_control_layout
  import tu_pkg::*;
#(
    localparam int unsigned SubscriberNodeWidth = width_of(TuLayoutCfg.NumSubscribers),
    localparam int unsigned GroupNodeWidth = width_of(TuLayoutCfg.NumGroups),
    localparam int unsigned PortNodeWidth = width_of(TuLayoutCfg.NumPorts)
) (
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
    input  logic    commit_valid_i,
    input  commit_t commit_i,
    output logic    port_ok_o,

    // EVENTS
    output logic          event_valid_o,
    output shaper_event_t event_o,
    input  logic          event_ready_i,

    // ALL LEVELS
    output logic                                 level_phase_o,
    output logic           [ShaperTimeWidth-1:0] now_o,
    output logic                                 charge_valid_o,
    output logic                                 table_write_o,
    output shaper_config_t                       table_config_o,

    // SUBSCRIBER LEVEL
    input  logic                                    subscriber_init_done_i,
    input  logic                                    subscriber_hold_i,
    output logic                                    subscriber_table_valid_o,
    output logic          [SubscriberNodeWidth-1:0] subscriber_table_node_o,
    input  logic                                    subscriber_table_done_i,
    input  shaper_entry_t                           subscriber_table_entry_i,
    input  logic                                    subscriber_event_valid_i,
    input  shaper_event_t                           subscriber_event_i,
    output logic                                    subscriber_event_ready_o,

    // GROUP LEVEL
    input  logic                               group_init_done_i,
    input  logic                               group_hold_i,
    output logic                               group_table_valid_o,
    output logic          [GroupNodeWidth-1:0] group_table_node_o,
    input  logic                               group_table_done_i,
    input  shaper_entry_t                      group_table_entry_i,
    input  logic                               group_event_valid_i,
    input  shaper_event_t                      group_event_i,
    output logic                               group_event_ready_o,

    // PORT LEVEL
    input  logic                              port_init_done_i,
    input  logic                              port_ok_i,
    input  logic                              port_hold_i,
    output logic                              port_table_valid_o,
    output logic          [PortNodeWidth-1:0] port_table_node_o,
    input  logic                              port_table_done_i,
    input  shaper_entry_t                     port_table_entry_i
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

  tu_shaper_control #(
      .Cfg(TuLayoutCfg)
  ) u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_q),
      .init_done_o(init_done_o),
      .control_i(control_i),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i(table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o(table_rsp_o),
      .commit_valid_i(commit_valid_i),
      .commit_i(commit_i),
      .port_ok_o(port_ok_o),
      .event_valid_o(event_valid_o),
      .event_o(event_o),
      .event_ready_i(event_ready_i),
      .level_phase_o(level_phase_o),
      .now_o(now_o),
      .charge_valid_o(charge_valid_o),
      .table_write_o(table_write_o),
      .table_config_o(table_config_o),
      .subscriber_init_done_i(subscriber_init_done_i),
      .subscriber_hold_i(subscriber_hold_i),
      .subscriber_table_valid_o(subscriber_table_valid_o),
      .subscriber_table_node_o(subscriber_table_node_o),
      .subscriber_table_done_i(subscriber_table_done_i),
      .subscriber_table_entry_i(subscriber_table_entry_i),
      .subscriber_event_valid_i(subscriber_event_valid_i),
      .subscriber_event_i(subscriber_event_i),
      .subscriber_event_ready_o(subscriber_event_ready_o),
      .group_init_done_i(group_init_done_i),
      .group_hold_i(group_hold_i),
      .group_table_valid_o(group_table_valid_o),
      .group_table_node_o(group_table_node_o),
      .group_table_done_i(group_table_done_i),
      .group_table_entry_i(group_table_entry_i),
      .group_event_valid_i(group_event_valid_i),
      .group_event_i(group_event_i),
      .group_event_ready_o(group_event_ready_o),
      .port_init_done_i(port_init_done_i),
      .port_ok_i(port_ok_i),
      .port_hold_i(port_hold_i),
      .port_table_valid_o(port_table_valid_o),
      .port_table_node_o(port_table_node_o),
      .port_table_done_i(port_table_done_i),
      .port_table_entry_i(port_table_entry_i)
  );

endmodule
