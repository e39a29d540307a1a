// Turin-TM egress hierarchical traffic manager.
module tu_tm
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // ENQUEUE
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    // DEQUEUE
    output logic                       deq_valid_o,
    output logic [      PortWidth-1:0] deq_port_o,
    output logic [    HandleWidth-1:0] deq_handle_o,
    output logic [WireLengthWidth-1:0] deq_length_o,
    output logic [ WireQueueWidth-1:0] deq_queue_o,
    output logic [                1:0] deq_color_o,
    output logic                       deq_discard_o,
    output logic [                3:0] deq_reason_o,

    // CREDIT RETURN
    input  logic                         credit_valid_i,
    input  logic [        PortWidth-1:0] credit_port_i,
    input  logic [CreditReturnWidth-1:0] credit_bytes_i,
    // Ready outputs are the synchronized reset, a flop output.
    // verilator lint_off SYNCASYNCNET
    output logic                         credit_ready_o,
    // verilator lint_on SYNCASYNCNET

    // PAUSE
    input logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [             2:0] pprot_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    // verilator lint_off SYNCASYNCNET
    output logic                    pready_o,
    // verilator lint_on SYNCASYNCNET
    output logic                    pslverr_o
);

  // RESET AND SLOT PHASE
  // Every unit that takes the phase has a flop of its own, so that no unit's layout run
  // sees the fan-out of another. The copies toggle together from the same reset.
  logic rst_n;
  logic admit_phase_q;
  logic meter_phase_q;
  logic qm_phase_q;
  logic class_phase_q;
  logic node_phase_q;
  logic port_phase_q;
  logic shaper_phase_q;

  tu_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      admit_phase_q  <= 1'b0;
      meter_phase_q  <= 1'b0;
      qm_phase_q     <= 1'b0;
      class_phase_q  <= 1'b0;
      node_phase_q   <= 1'b0;
      port_phase_q   <= 1'b0;
      shaper_phase_q <= 1'b0;
    end else begin
      admit_phase_q  <= ~admit_phase_q;
      meter_phase_q  <= ~meter_phase_q;
      qm_phase_q     <= ~qm_phase_q;
      class_phase_q  <= ~class_phase_q;
      node_phase_q   <= ~node_phase_q;
      port_phase_q   <= ~port_phase_q;
      shaper_phase_q <= ~shaper_phase_q;
    end
  end

  // INTERCONNECT
  logic                                         admit_init_done;
  logic                                         meter_init_done;
  logic                                         qm_init_done;
  logic                                         class_init_done;
  logic                                         node_init_done;
  logic                                         port_init_done;
  logic                                         stats_init_done;
  logic                                         shaper_init_done;
  logic                                         init_done;

  control_t                                     control;

  logic                                         table_req_valid;
  table_req_t                                   table_req;
  logic                                         admit_table_rsp_valid;
  table_rsp_t                                   admit_table_rsp;
  logic                                         meter_table_rsp_valid;
  table_rsp_t                                   meter_table_rsp;
  logic                                         class_table_rsp_valid;
  table_rsp_t                                   class_table_rsp;
  logic                                         node_table_rsp_valid;
  table_rsp_t                                   node_table_rsp;
  logic                                         class_write_taken;
  logic                                         class_write_done;
  logic                                         port_table_rsp_valid;
  table_rsp_t                                   port_table_rsp;
  logic                                         stats_table_rsp_valid;
  table_rsp_t                                   stats_table_rsp;
  logic                                         shaper_table_rsp_valid;
  table_rsp_t                                   shaper_table_rsp;

  logic                                         map_req_valid;
  subscriber_t                                  map_req;
  group_t                                       map_group;
  port_t                                        map_port;

  logic                                         meter_req_valid;
  meter_req_t                                   meter_req;
  logic                                         meter_rsp_valid;
  meter_rsp_t                                   meter_rsp;

  logic                                         qm_enq_valid;
  qm_enq_t                                      qm_enq;
  logic                                         activation_valid;
  activation_t                                  activation;
  logic                                         activation_hold;
  logic                                         release_valid;
  release_t                                     release_desc;
  logic                                         discard_valid;
  discard_t                                     discard;
  logic                                         enq_stat_valid;
  stat_event_t                                  enq_stat;

  logic                                         s3_valid;
  class_req_t                                   s3_req;
  queue_row_t                                   s4_row;
  logic                                         link_req_valid;
  pointer_t                                     link_req;
  link_t                                        link_rsp;
  logic                                         s4_valid;
  class_rsp_t                                   s4_rsp;
  logic                                         s4_kill;
  logic                                         s5_squash;
  logic                                         commit_valid;
  commit_t                                      commit;
  logic                                         apply_rsp_valid;
  apply_rsp_t                                   apply_rsp;
  logic                                         dequeue_valid;
  dequeue_t                                     dequeue;

  credit_check_t                                credit_check;
  logic                                         credit_ok;
  logic                                         credit_charge_valid;
  logic                                         credit_hold_valid;
  credit_hold_t                                 credit_hold;
  logic          [MaxPorts-1:0]                 strict_arrival;
  logic          [MaxPorts-1:0]                 port_ready;
  logic          [MaxPorts-1:0]                 credit_overflow;
  logic          [MaxPorts-1:0][ClassSlots-1:0] pause;

  logic                                         shaper_check_valid;
  shaper_check_t                                shaper_check;
  shaper_ok_t                                   shaper_ok;
  logic                                         shaper_event_valid;
  shaper_event_t                                shaper_event;
  logic                                         shaper_event_ready;
  shaper_port_t                                 shaper_port;
  logic                                         shaper_spend_valid;
  shaper_spend_t                                shaper_spend;

  // Outcome of every decision slot, for the testbench to count
  logic                                         slot_outcome_valid;
  slot_outcome_e                                slot_outcome;

  out_desc_t                                    out_desc;

  // Every table but the reserved 7, 14 and 15 has a unit to answer it.
  localparam logic [15:0] BuiltTables = 16'h3F7F;

  // ANSWERS AND SWEEPS TO CONFIGURATION
  localparam int unsigned TableSources = 7;
  localparam int unsigned InitSources = 8;

  logic [InitSources-1:0] unit_init_done;
  logic [TableSources-1:0] unit_table_rsp_valid;
  table_rsp_t [TableSources-1:0] unit_table_rsp;

  assign unit_init_done = {
    admit_init_done,
    meter_init_done,
    qm_init_done,
    class_init_done,
    node_init_done,
    port_init_done,
    stats_init_done,
    shaper_init_done
  };
  assign unit_table_rsp_valid = {
    admit_table_rsp_valid,
    meter_table_rsp_valid,
    class_table_rsp_valid,
    node_table_rsp_valid,
    port_table_rsp_valid,
    stats_table_rsp_valid,
    shaper_table_rsp_valid
  };
  assign unit_table_rsp = {
    admit_table_rsp,
    meter_table_rsp,
    class_table_rsp,
    node_table_rsp,
    port_table_rsp,
    stats_table_rsp,
    shaper_table_rsp
  };

  // CONFIGURATION
  tu_cfg #(
      .Cfg(Cfg),
      .BuiltTables(BuiltTables),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t),
      .TableSources(TableSources),
      .InitSources(InitSources)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .pprot_i          (pprot_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .init_done_i      (unit_init_done),
      .start_o          (init_done),
      .control_o        (control),
      .table_req_valid_o(table_req_valid),
      .table_req_o      (table_req),
      .table_rsp_valid_i(unit_table_rsp_valid),
      .table_rsp_i      (unit_table_rsp),
      .credit_overflow_i(credit_overflow)
  );

  // METER BANK
  tu_meter #(
      .Cfg(Cfg),
      .meter_req_t(meter_req_t),
      .meter_rsp_t(meter_rsp_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_meter (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_i          (meter_phase_q),
      .init_done_o      (meter_init_done),
      .control_i        (control),
      .req_valid_i      (meter_req_valid),
      .req_i            (meter_req),
      .rsp_valid_o      (meter_rsp_valid),
      .rsp_o            (meter_rsp),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(meter_table_rsp_valid),
      .table_rsp_o      (meter_table_rsp)
  );

  // INTAKE AND ADMISSION
  tu_admit #(
      .Cfg(Cfg),
      .axis_desc_t(axis_desc_t),
      .record_t(enq_record_t),
      .qm_enq_t(qm_enq_t),
      .discard_t(discard_t),
      .release_t(release_t),
      .meter_req_t(meter_req_t),
      .meter_rsp_t(meter_rsp_t),
      .stat_event_t(stat_event_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_i          (admit_phase_q),
      .start_i          (init_done),
      .init_done_o      (admit_init_done),
      .control_i        (control),
      .activation_hold_i(activation_hold),
      .s_axis_tvalid_i  (s_axis_tvalid),
      .s_axis_tready_o  (s_axis_tready),
      .s_axis_tdata_i   (s_axis_tdata),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(admit_table_rsp_valid),
      .table_rsp_o      (admit_table_rsp),
      .map_req_valid_o  (map_req_valid),
      .map_req_o        (map_req),
      .map_group_i      (map_group),
      .map_port_i       (map_port),
      .meter_req_valid_o(meter_req_valid),
      .meter_req_o      (meter_req),
      .meter_rsp_valid_i(meter_rsp_valid),
      .meter_rsp_i      (meter_rsp),
      .enq_valid_o      (qm_enq_valid),
      .enq_o            (qm_enq),
      .discard_valid_o  (discard_valid),
      .discard_o        (discard),
      .stat_valid_o     (enq_stat_valid),
      .stat_o           (enq_stat),
      .release_valid_i  (release_valid),
      .release_i        (release_desc)
  );

  // QUEUE MANAGER
  tu_qm #(
      .Cfg(Cfg),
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
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .phase_i           (qm_phase_q),
      .init_done_o       (qm_init_done),
      .enq_valid_i       (qm_enq_valid),
      .enq_i             (qm_enq),
      .activation_valid_o(activation_valid),
      .activation_o      (activation),
      .s3_valid_i        (s3_valid),
      .s3_req_i          (s3_req),
      .row_o             (s4_row),
      .link_req_valid_i  (link_req_valid),
      .link_req_i        (link_req),
      .link_o            (link_rsp),
      .s5_valid_i        (s4_valid),
      .s5_rsp_i          (s4_rsp),
      .commit_valid_i    (commit_valid),
      .commit_i          (commit),
      .apply_rsp_valid_o (apply_rsp_valid),
      .apply_rsp_o       (apply_rsp),
      .dequeue_valid_o   (dequeue_valid),
      .dequeue_o         (dequeue),
      .release_valid_o   (release_valid),
      .release_o         (release_desc)
  );

  // CLASS SCHEDULER
  tu_class_sched #(
      .Cfg(Cfg),
      .class_req_t(class_req_t),
      .class_rsp_t(class_rsp_t),
      .queue_row_t(queue_row_t),
      .link_t(link_t),
      .commit_t(commit_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_class_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_i          (class_phase_q),
      .init_done_o      (class_init_done),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(class_table_rsp_valid),
      .table_rsp_o      (class_table_rsp),
      .node_taken_i     (class_write_taken),
      .write_done_o     (class_write_done),
      .pause_i          (pause),
      .s3_valid_i       (s3_valid),
      .s3_req_i         (s3_req),
      .row_i            (s4_row),
      .link_req_valid_o (link_req_valid),
      .link_req_o       (link_req),
      .link_i           (link_rsp),
      .s4_valid_o       (s4_valid),
      .s4_rsp_o         (s4_rsp),
      .s4_kill_i        (s4_kill),
      .s5_squash_i      (s5_squash),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit)
  );

  // NODE SCHEDULER
  tu_node_sched #(
      .Cfg(Cfg),
      .activation_t(activation_t),
      .class_req_t(class_req_t),
      .class_rsp_t(class_rsp_t),
      .commit_t(commit_t),
      .apply_rsp_t(apply_rsp_t),
      .credit_check_t(credit_check_t),
      .credit_hold_t(credit_hold_t),
      .shaper_check_t(shaper_check_t),
      .shaper_ok_t(shaper_ok_t),
      .shaper_event_t(shaper_event_t),
      .shaper_port_t(shaper_port_t),
      .shaper_spend_t(shaper_spend_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_node_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .phase_i              (node_phase_q),
      .init_done_o          (node_init_done),
      .control_i            (control),
      .table_req_valid_i    (table_req_valid),
      .table_req_i          (table_req),
      .table_rsp_valid_o    (node_table_rsp_valid),
      .table_rsp_o          (node_table_rsp),
      .class_write_taken_o  (class_write_taken),
      .class_write_done_i   (class_write_done),
      .map_req_valid_i      (map_req_valid),
      .map_req_i            (map_req),
      .map_group_o          (map_group),
      .map_port_o           (map_port),
      .activation_valid_i   (activation_valid),
      .activation_i         (activation),
      .activation_hold_o    (activation_hold),
      .pause_i              (pause),
      .port_ready_i         (port_ready),
      .s3_valid_o           (s3_valid),
      .s3_req_o             (s3_req),
      .s4_valid_i           (s4_valid),
      .s4_rsp_i             (s4_rsp),
      .s4_kill_o            (s4_kill),
      .s5_squash_o          (s5_squash),
      .credit_check_o       (credit_check),
      .credit_ok_i          (credit_ok),
      .credit_charge_valid_o(credit_charge_valid),
      .credit_hold_valid_o  (credit_hold_valid),
      .credit_hold_o        (credit_hold),
      .strict_arrival_o     (strict_arrival),
      .shaper_check_valid_o (shaper_check_valid),
      .shaper_check_o       (shaper_check),
      .shaper_ok_i          (shaper_ok),
      .shaper_event_valid_i (shaper_event_valid),
      .shaper_event_i       (shaper_event),
      .shaper_event_ready_o (shaper_event_ready),
      .shaper_port_i        (shaper_port),
      .spend_valid_i        (shaper_spend_valid),
      .spend_i              (shaper_spend),
      .commit_valid_o       (commit_valid),
      .commit_o             (commit),
      .apply_rsp_valid_i    (apply_rsp_valid),
      .apply_rsp_i          (apply_rsp),
      .slot_outcome_valid_o (slot_outcome_valid),
      .slot_outcome_o       (slot_outcome)
  );

  // SHAPER ENGINE
  tu_shaper #(
      .Cfg(Cfg),
      .class_req_t(class_req_t),
      .commit_t(commit_t),
      .shaper_check_t(shaper_check_t),
      .shaper_ok_t(shaper_ok_t),
      .shaper_event_t(shaper_event_t),
      .shaper_port_t(shaper_port_t),
      .shaper_spend_t(shaper_spend_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_shaper (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_i          (shaper_phase_q),
      .init_done_o      (shaper_init_done),
      .control_i        (control),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(shaper_table_rsp_valid),
      .table_rsp_o      (shaper_table_rsp),
      .s3_valid_i       (s3_valid),
      .s3_req_i         (s3_req),
      .check_valid_i    (shaper_check_valid),
      .check_i          (shaper_check),
      .ok_o             (shaper_ok),
      .s5_squash_i      (s5_squash),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .event_valid_o    (shaper_event_valid),
      .event_o          (shaper_event),
      .event_ready_i    (shaper_event_ready),
      .port_o           (shaper_port),
      .spend_valid_o    (shaper_spend_valid),
      .spend_o          (shaper_spend)
  );

  // PORT DEQUEUE
  tu_port #(
      .Cfg(Cfg),
      .credit_check_t(credit_check_t),
      .credit_hold_t(credit_hold_t),
      .dequeue_t(dequeue_t),
      .discard_t(discard_t),
      .out_desc_t(out_desc_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .phase_i              (port_phase_q),
      .init_done_o          (port_init_done),
      .table_req_valid_i    (table_req_valid),
      .table_req_i          (table_req),
      .table_rsp_valid_o    (port_table_rsp_valid),
      .table_rsp_o          (port_table_rsp),
      .credit_valid_i       (credit_valid_i),
      .credit_port_i        (credit_port_i),
      .credit_bytes_i       (credit_bytes_i),
      .credit_ready_o       (credit_ready_o),
      .credit_overflow_o    (credit_overflow),
      .pause_i              (pause_i),
      .pause_o              (pause),
      .credit_check_i       (credit_check),
      .credit_ok_o          (credit_ok),
      .credit_charge_valid_i(credit_charge_valid),
      .credit_hold_valid_i  (credit_hold_valid),
      .credit_hold_i        (credit_hold),
      .strict_arrival_i     (strict_arrival),
      .port_ready_o         (port_ready),
      .dequeue_valid_i      (dequeue_valid),
      .dequeue_i            (dequeue),
      .discard_valid_i      (discard_valid),
      .discard_i            (discard),
      .out_valid_o          (deq_valid_o),
      .out_o                (out_desc)
  );

  // STATISTICS
  tu_stats #(
      .Cfg(Cfg),
      .stat_event_t(stat_event_t),
      .dequeue_t(dequeue_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_o      (stats_init_done),
      .stat_valid_i     (enq_stat_valid),
      .stat_i           (enq_stat),
      .dequeue_valid_i  (dequeue_valid),
      .dequeue_i        (dequeue),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(stats_table_rsp_valid),
      .table_rsp_o      (stats_table_rsp)
  );

  // OUTPUT BUS
  assign deq_port_o    = out_desc.port;
  assign deq_handle_o  = out_desc.handle;
  assign deq_length_o  = out_desc.length;
  assign deq_queue_o   = out_desc.queue;
  assign deq_color_o   = out_desc.color;
  assign deq_discard_o = out_desc.discard;
  assign deq_reason_o  = out_desc.reason;

  // The enqueue port carries no packet boundaries, and the slot outcome is read only by the
  // testbench.
  logic unused;
  assign unused = ^{s_axis_tlast, slot_outcome_valid, slot_outcome};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_phases_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n) {
    admit_phase_q, meter_phase_q, qm_phase_q, class_phase_q, node_phase_q, port_phase_q
  } == {6{shaper_phase_q}});
  a_no_output_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_n) !init_done |-> !deq_valid_o);
  a_no_intake_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_n) !init_done |-> !s_axis_tready);
`endif

endmodule
