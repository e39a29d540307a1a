// Shaper engine with the CIR and PIR buckets of every subscriber, group and port.
module tu_shaper
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type class_req_t = tu_pkg::class_req_t,
    parameter type commit_t = tu_pkg::commit_t,
    parameter type shaper_check_t = tu_pkg::shaper_check_t,
    parameter type shaper_ok_t = tu_pkg::shaper_ok_t,
    parameter type shaper_spend_t = tu_pkg::shaper_spend_t,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    parameter type shaper_port_t = tu_pkg::shaper_port_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     phase_i,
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

  localparam int unsigned SubscriberNodeWidth = width_of(Cfg.NumSubscribers);
  localparam int unsigned GroupNodeWidth = width_of(Cfg.NumGroups);
  localparam int unsigned PortNodeWidth = width_of(Cfg.NumPorts);

  // CONTROL
  logic level_phase;
  logic [ShaperTimeWidth-1:0] now;
  logic charge_valid;
  logic table_write;
  shaper_config_t table_config;
  logic subscriber_init_done;
  logic group_init_done;
  logic port_init_done;
  logic subscriber_hold;
  logic group_hold;
  logic port_hold;
  logic port_ok;
  logic subscriber_table_valid;
  logic group_table_valid;
  logic port_table_valid;
  logic [SubscriberNodeWidth-1:0] subscriber_table_node;
  logic [GroupNodeWidth-1:0] group_table_node;
  logic [PortNodeWidth-1:0] port_table_node;
  logic subscriber_table_done;
  logic group_table_done;
  logic port_table_done;
  shaper_entry_t subscriber_table_entry;
  shaper_entry_t group_table_entry;
  shaper_entry_t port_table_entry;
  logic subscriber_event_valid;
  logic group_event_valid;
  shaper_event_t subscriber_event;
  shaper_event_t group_event;
  logic subscriber_event_ready;
  logic group_event_ready;

  tu_shaper_control #(
      .Cfg(Cfg),
      .commit_t(commit_t),
      .shaper_event_t(shaper_event_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_control (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .phase_i                 (phase_i),
      .init_done_o             (init_done_o),
      .control_i               (control_i),
      .table_req_valid_i       (table_req_valid_i),
      .table_req_i             (table_req_i),
      .table_rsp_valid_o       (table_rsp_valid_o),
      .table_rsp_o             (table_rsp_o),
      .commit_valid_i          (commit_valid_i),
      .commit_i                (commit_i),
      .port_ok_o               (ok_o.port_ok),
      .event_valid_o           (event_valid_o),
      .event_o                 (event_o),
      .event_ready_i           (event_ready_i),
      .level_phase_o           (level_phase),
      .now_o                   (now),
      .charge_valid_o          (charge_valid),
      .table_write_o           (table_write),
      .table_config_o          (table_config),
      .subscriber_init_done_i  (subscriber_init_done),
      .subscriber_hold_i       (subscriber_hold),
      .subscriber_table_valid_o(subscriber_table_valid),
      .subscriber_table_node_o (subscriber_table_node),
      .subscriber_table_done_i (subscriber_table_done),
      .subscriber_table_entry_i(subscriber_table_entry),
      .subscriber_event_valid_i(subscriber_event_valid),
      .subscriber_event_i      (subscriber_event),
      .subscriber_event_ready_o(subscriber_event_ready),
      .group_init_done_i       (group_init_done),
      .group_hold_i            (group_hold),
      .group_table_valid_o     (group_table_valid),
      .group_table_node_o      (group_table_node),
      .group_table_done_i      (group_table_done),
      .group_table_entry_i     (group_table_entry),
      .group_event_valid_i     (group_event_valid),
      .group_event_i           (group_event),
      .group_event_ready_o     (group_event_ready),
      .port_init_done_i        (port_init_done),
      .port_ok_i               (port_ok),
      .port_hold_i             (port_hold),
      .port_table_valid_o      (port_table_valid),
      .port_table_node_o       (port_table_node),
      .port_table_done_i       (port_table_done),
      .port_table_entry_i      (port_table_entry)
  );

  // LEVELS
  logic port_event_valid;
  shaper_event_t port_event;
  logic [Cfg.NumPorts-1:0] port_pir_ok;
  logic [Cfg.NumPorts-1:0] port_cir_ok;
  logic subscriber_spend_valid;
  logic group_spend_valid;
  logic port_spend_valid;
  logic port_spend_pir;
  logic port_spend_cir;
  bound_t port_spend_bound;
  logic [1:0] unused_subscriber_flags;
  logic [1:0] unused_group_flags;

  tu_shaper_level #(
      .Entries(Cfg.NumSubscribers),
      .HasWheel(1'b1),
      .Level(LevelSubscriber),
      .WheelSlots(Cfg.ShaperWheelSlots),
      .ShortEntries(Cfg.ShaperShortEntries),
      .EventDepth(Cfg.ShaperEventDepth),
      .shaper_event_t(shaper_event_t)
  ) u_subscriber (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (level_phase),
      .init_done_o   (subscriber_init_done),
      .now_i         (now),
      .overhead_i    (control_i.overhead),
      .dec_valid_i   (s3_valid_i),
      .dec_node_i    (SubscriberNodeWidth'(s3_req_i.subscriber)),
      .check_valid_i (check_valid_i),
      .check_length_i(check_i.length),
      .ok_o          (ok_o.subscriber_ok),
      .hold_o        (subscriber_hold),
      .squash_i      (s5_squash_i),
      .commit_valid_i(charge_valid),
      .commit_node_i (SubscriberNodeWidth'(commit_i.subscriber)),
      .spend_valid_o (subscriber_spend_valid),
      .spend_pir_o   (spend_o.subscriber_pir_spent),
      .spend_cir_o   (spend_o.subscriber_cir_spent),
      .spend_bound_o (spend_o.subscriber_bound),
      .batch_i       (control_i.batch_hold),
      .table_valid_i (subscriber_table_valid),
      .table_write_i (table_write),
      .table_node_i  (subscriber_table_node),
      .table_config_i(table_config),
      .table_done_o  (subscriber_table_done),
      .table_entry_o (subscriber_table_entry),
      .event_valid_o (subscriber_event_valid),
      .event_ready_i (subscriber_event_ready),
      .event_o       (subscriber_event),
      .pir_ok_o      (unused_subscriber_flags[0]),
      .cir_ok_o      (unused_subscriber_flags[1])
  );

  tu_shaper_level #(
      .Entries(Cfg.NumGroups),
      .HasWheel(1'b1),
      .Level(LevelGroup),
      .WheelSlots(Cfg.ShaperWheelSlots),
      .ShortEntries(Cfg.ShaperShortEntries),
      .EventDepth(Cfg.ShaperEventDepth),
      .shaper_event_t(shaper_event_t)
  ) u_group (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (level_phase),
      .init_done_o   (group_init_done),
      .now_i         (now),
      .overhead_i    (control_i.overhead),
      .dec_valid_i   (s3_valid_i),
      .dec_node_i    (GroupNodeWidth'(s3_req_i.group)),
      .check_valid_i (check_valid_i),
      .check_length_i(check_i.length),
      .ok_o          (ok_o.group_ok),
      .hold_o        (group_hold),
      .squash_i      (s5_squash_i),
      .commit_valid_i(charge_valid),
      .commit_node_i (GroupNodeWidth'(commit_i.group)),
      .spend_valid_o (group_spend_valid),
      .spend_pir_o   (spend_o.group_pir_spent),
      .spend_cir_o   (spend_o.group_cir_spent),
      .spend_bound_o (spend_o.group_bound),
      .batch_i       (control_i.batch_hold),
      .table_valid_i (group_table_valid),
      .table_write_i (table_write),
      .table_node_i  (group_table_node),
      .table_config_i(table_config),
      .table_done_o  (group_table_done),
      .table_entry_o (group_table_entry),
      .event_valid_o (group_event_valid),
      .event_ready_i (group_event_ready),
      .event_o       (group_event),
      .pir_ok_o      (unused_group_flags[0]),
      .cir_ok_o      (unused_group_flags[1])
  );

  tu_shaper_level #(
      .Entries(Cfg.NumPorts),
      .HasWheel(1'b0),
      .Level(LevelPort),
      .WheelSlots(Cfg.ShaperWheelSlots),
      .ShortEntries(Cfg.ShaperShortEntries),
      .EventDepth(Cfg.ShaperEventDepth),
      .shaper_event_t(shaper_event_t)
  ) u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (level_phase),
      .init_done_o   (port_init_done),
      .now_i         (now),
      .overhead_i    (control_i.overhead),
      .dec_valid_i   (s3_valid_i),
      .dec_node_i    (PortNodeWidth'(s3_req_i.port)),
      .check_valid_i (check_valid_i),
      .check_length_i(check_i.length),
      .ok_o          (port_ok),
      .hold_o        (port_hold),
      .squash_i      (s5_squash_i),
      .commit_valid_i(charge_valid),
      .commit_node_i (PortNodeWidth'(commit_i.port)),
      .spend_valid_o (port_spend_valid),
      .spend_pir_o   (port_spend_pir),
      .spend_cir_o   (port_spend_cir),
      .spend_bound_o (port_spend_bound),
      .batch_i       (control_i.batch_hold),
      .table_valid_i (port_table_valid),
      .table_write_i (table_write),
      .table_node_i  (port_table_node),
      .table_config_i(table_config),
      .table_done_o  (port_table_done),
      .table_entry_o (port_table_entry),
      .event_valid_o (port_event_valid),
      .event_ready_i (1'b1),
      .event_o       (port_event),
      .pir_ok_o      (port_pir_ok),
      .cir_ok_o      (port_cir_ok)
  );

  assign spend_valid_o = subscriber_spend_valid;
  assign port_o.pir_ok = MaxPorts'(port_pir_ok);
  assign port_o.cir_ok = MaxPorts'(port_cir_ok);

  // The check names the same nodes as the S3 request, which an assertion compares.
  // The tier bits of the request and the enables play no part here.
  logic unused;
  assign unused = ^{port_event_valid, port_event, unused_subscriber_flags, unused_group_flags,
                    check_i, commit_i, s3_req_i, control_i, group_spend_valid,
                    port_spend_valid, port_spend_pir, port_spend_cir, port_spend_bound};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  logic [1:0][SubscriberWidth+GroupWidth+PortWidth-1:0] s3_nodes_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      s3_nodes_q[0] <= {s3_req_i.subscriber, s3_req_i.group, s3_req_i.port};
      s3_nodes_q[1] <= s3_nodes_q[0];
    end
  end

  check_names_prefetched_nodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> s3_nodes_q[1] == {check_i.subscriber, check_i.group, check_i.port});

  ports_raise_no_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_event_valid);

  levels_spend_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      subscriber_spend_valid == group_spend_valid && group_spend_valid == port_spend_valid);
`endif

endmodule
