// Node scheduler: port, group and subscriber choice, commit and apply.
module tu_node_sched
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type activation_t = tu_pkg::activation_t,
    parameter type class_req_t = tu_pkg::class_req_t,
    parameter type class_rsp_t = tu_pkg::class_rsp_t,
    parameter type commit_t = tu_pkg::commit_t,
    parameter type apply_rsp_t = tu_pkg::apply_rsp_t,
    parameter type credit_check_t = tu_pkg::credit_check_t,
    parameter type credit_hold_t = tu_pkg::credit_hold_t,
    parameter type shaper_check_t = tu_pkg::shaper_check_t,
    parameter type shaper_ok_t = tu_pkg::shaper_ok_t,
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

    // TABLES
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // TREE MAP LOOKUP
    input  logic        map_req_valid_i,
    input  subscriber_t map_req_i,
    output group_t      map_group_o,
    output port_t       map_port_o,

    // ACTIVATIONS, PAUSE AND PORTS
    input logic                                       activation_valid_i,
    input activation_t                                activation_i,
    input logic        [MaxPorts-1:0][ClassSlots-1:0] pause_i,
    input logic        [MaxPorts-1:0]                 port_ready_i,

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

    // APPLY
    output logic       commit_valid_o,
    output commit_t    commit_o,
    input  logic       apply_rsp_valid_i,
    input  apply_rsp_t apply_rsp_i
);

  // SIZES
  localparam int unsigned NumSubscribers = Cfg.NumSubscribers;
  localparam int unsigned NumGroups = Cfg.NumGroups;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned SubWidth = (NumSubscribers > 1) ? $clog2(NumSubscribers) : 1;
  localparam int unsigned GroupIndexWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PortIndexWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned InitCount = (NumSubscribers > NumGroups) ? NumSubscribers : NumGroups;
  localparam int unsigned InitWidth = (InitCount > 1) ? $clog2(InitCount) : 1;
  localparam int unsigned DeficitWidth = NodeQuantumWidth + 4;

  // Node configuration words: quantum, strict flag and, for subscribers, the strict class mask.
  localparam int unsigned StrictBit = NodeQuantumWidth;
  localparam int unsigned MaskLsb = NodeQuantumWidth + 1;
  localparam int unsigned GroupConfigWidth = NodeQuantumWidth + 1;
  localparam int unsigned SubConfigWidth = GroupConfigWidth + ClassSlots;
  localparam logic [NodeQuantumWidth-1:0] QuantumReset = NodeQuantumWidth'(16384);
  localparam logic [SubConfigWidth-1:0] SubConfigReset = SubConfigWidth'(QuantumReset);
  localparam logic [GroupConfigWidth-1:0] GroupConfigReset = GroupConfigWidth'(QuantumReset);

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef struct packed {
    pick_t       pick;
    class_rsp_t  rsp;
    class_mask_t backlog;
    class_mask_t late;               // activations seen after the class response
    deficit_t    charge;
    margin_t     subscriber_margin;
    margin_t     group_margin;
  } record_t;

  // INITIALIZATION SWEEP
  logic init_valid;
  logic [InitWidth-1:0] init_index;
  logic init_done;

  tu_init_sweep #(
      .Entries(InitCount)
  ) u_init_sweep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_index),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // LIST ENGINES
  logic sub_pick_nonempty;
  logic [SubWidth-1:0] sub_pick_head;
  logic sub_pick_head_live;
  logic sub_pick_head_positive;
  logic sub_pick_head_strict;
  logic sub_pick_has_second;
  logic [SubWidth-1:0] sub_pick_second;
  logic sub_pick_second_live;
  logic sub_pick_second_positive;
  logic sub_pick_second_strict;
  margin_t sub_pick_head_margin;
  margin_t sub_pick_second_margin;
  logic sub_unused_excess;
  logic sub_unused_second_excess;
  logic [NumGroups-1:0][2:0] sub_parent_nonempty;
  logic sub_ins_read;
  subscriber_t sub_ins_child;
  logic [SubConfigWidth-1:0] sub_ins_config;
  logic sub_ins_busy;
  logic sub_ins_commit;
  logic [2:0] sub_ins_set_listed;
  logic sub_ins_set_bulk;
  logic sub_ins_to_excess;
  logic sub_ins_to_committed;
  logic sub_ins_wheel_set;
  logic sub_ins_wheel_clear;
  logic sub_ins_margin_we;
  logic sub_ins_config_we;
  logic [SubConfigWidth-1:0] sub_ins_config_data;
  logic [SubConfigWidth-1:0] sub_ins_config_mask;
  logic [2:0] sub_ins_became_live;
  logic sub_apply_valid;
  logic [SubConfigWidth-1:0] sub_apply_config;
  logic [2:0] sub_apply_nonempty;

  logic group_pick_nonempty;
  logic [GroupIndexWidth-1:0] group_pick_head;
  logic group_pick_head_live;
  logic group_pick_head_positive;
  logic group_pick_head_excess;
  logic group_pick_second_excess;
  margin_t group_pick_head_margin;
  margin_t group_pick_second_margin;
  logic [NumPorts-1:0][2:0] port_nonempty;
  logic group_ins_read;
  logic [GroupConfigWidth-1:0] group_ins_config;
  logic group_ins_busy;
  logic group_ins_commit;
  logic group_ins_wheel_set;
  logic group_ins_wheel_clear;
  logic group_ins_to_excess;
  logic group_ins_to_committed;
  logic group_ins_margin_we;
  margin_t sub_ins_margin;
  margin_t group_ins_margin;
  logic group_ins_config_we;
  logic [GroupConfigWidth-1:0] group_ins_config_data;
  logic [2:0] group_ins_became_live;
  logic group_unused_strict;
  logic group_pick_has_second;
  logic [GroupIndexWidth-1:0] group_pick_second;
  logic group_pick_second_live;
  logic group_pick_second_positive;
  logic group_unused_second_strict;
  logic [GroupConfigWidth-1:0] group_unused_config;
  logic [2:0] group_unused_nonempty;

  // PIPELINE REGISTERS
  logic s2_valid_q;
  port_t s2_port_q;
  tier_e s2_tier_q;
  logic s3_valid_q;
  pick_t s3_q;
  logic s4_valid_q;
  pick_t s4_q;
  logic s5_valid_q;
  pick_t s5_q;
  logic s6_valid_q;
  record_t s6_q;
  logic apply_valid_q;
  record_t apply_q;

  logic [GroupIndexWidth-1:0] map_rdata;  // group of the subscriber in insertion

  // SQUASH
  logic squash;
  logic fail_port;
  logic fail_group;
  logic fail_subscriber;

  function automatic logic squash_hits(port_t port, group_t group, subscriber_t subscriber);
    return (fail_port && port == s5_q.port) || (fail_group && group == s5_q.group)
        || (fail_subscriber && subscriber == s5_q.subscriber);
  endfunction

  // S1 PORT
  logic [MaxPorts-1:0] strict_pending;  // strict group insertion in flight
  logic [MaxPorts-1:0] port_work;
  logic [MaxPorts-1:0] port_strict;
  logic [MaxPorts-1:0] port_candidate;
  logic [MaxPorts-1:0] port_eligible;
  logic [MaxPorts-1:0] port_request;
  logic s1_enable;
  logic s1_valid;
  port_t s1_port;
  tier_e s1_tier;
  port_t rr_q;

  always_comb begin
    for (int p = 0; p < MaxPorts; p++) begin
      if (p < NumPorts) begin
        port_work[p]   = |port_nonempty[p] || strict_pending[p];
        port_strict[p] = port_nonempty[p][TierStrict] || strict_pending[p];
      end else begin
        port_work[p]   = 1'b0;
        port_strict[p] = 1'b0;
      end
    end
    s1_enable = control_i.dequeue_enable && !control_i.batch_hold && init_done;
    port_candidate = port_work & port_ready_i & shaper_port_i.pir_ok & {MaxPorts{s1_enable}};
    // Bulk ports within CIR shut out those within PIR only, and strict ports go first.
    port_eligible = |(port_candidate & ~port_strict & shaper_port_i.cir_ok)
        ? port_candidate & (port_strict | shaper_port_i.cir_ok) : port_candidate;
    port_request = |(port_eligible & port_strict) ? port_eligible & port_strict : port_eligible;
  end

  always_comb begin
    s1_valid = 1'b0;
    s1_port  = '0;
    for (int i = MaxPorts - 1; i >= 0; i--) begin
      port_t candidate;
      candidate = rr_q + port_t'(i);
      if (port_request[candidate]) begin
        s1_valid = 1'b1;
        s1_port  = candidate;
      end
    end
    if (port_strict[s1_port]) begin
      s1_tier = TierStrict;
    end else if (port_nonempty[s1_port[PortIndexWidth-1:0]][TierCommitted]) begin
      s1_tier = TierCommitted;
    end else begin
      s1_tier = TierExcess;
    end
  end

  // S2 GROUP AND S3 SUBSCRIBER
  logic  [FlightStages-1:0] flight_valid;
  pick_t [FlightStages-1:0] flight;
  logic  [FlightStages-1:0] flight_drained;
  logic                     s2_ok;
  pick_t                    s2_pick;
  logic                     s3_kill;
  pick_t                    s3_pick;

  always_comb begin
    flight_valid[FlightS3] = s3_valid_q;
    flight_valid[FlightS4] = s4_valid_q;
    flight_valid[FlightS5] = s5_valid_q;
    flight_valid[FlightS6] = s6_valid_q;
    flight_valid[FlightApply] = apply_valid_q;
    flight[FlightS3] = s3_q;
    flight[FlightS4] = s4_q;
    flight[FlightS5] = s5_q;
    flight[FlightS6] = s6_q.pick;
    flight[FlightApply] = apply_q.pick;
    flight_drained = '0;
    flight_drained[FlightS5] = s4_valid_i && s4_rsp_i.tier_drained;
    flight_drained[FlightS6] = s6_q.rsp.tier_drained;
    flight_drained[FlightApply] = apply_q.rsp.tier_drained;
  end

  tu_node_choose #(
      .NumGroups(NumGroups),
      .NumSubscribers(NumSubscribers)
  ) u_choose (
      .flight_valid_i(flight_valid),
      .flight_i(flight),
      .flight_drained_i(flight_drained),
      .s2_valid_i(s2_valid_q),
      .s2_port_i(s2_port_q),
      .s2_tier_i(s2_tier_q),
      .group_nonempty_i(group_pick_nonempty),
      .group_head_i(group_pick_head),
      .group_head_live_i(group_pick_head_live),
      .group_head_positive_i(group_pick_head_positive),
      .group_head_excess_i(group_pick_head_excess),
      .group_head_margin_i(group_pick_head_margin),
      .group_has_second_i(group_pick_has_second),
      .group_second_i(group_pick_second),
      .group_second_live_i(group_pick_second_live),
      .group_second_positive_i(group_pick_second_positive),
      .group_second_excess_i(group_pick_second_excess),
      .group_second_margin_i(group_pick_second_margin),
      .sub_parent_nonempty_i(sub_parent_nonempty),
      .s2_ok_o(s2_ok),
      .s2_pick_o(s2_pick),
      .s3_i(s3_q),
      .sub_nonempty_i(sub_pick_nonempty),
      .sub_head_i(sub_pick_head),
      .sub_head_live_i(sub_pick_head_live),
      .sub_head_positive_i(sub_pick_head_positive),
      .sub_head_strict_i(sub_pick_head_strict),
      .sub_head_margin_i(sub_pick_head_margin),
      .sub_has_second_i(sub_pick_has_second),
      .sub_second_i(sub_pick_second),
      .sub_second_live_i(sub_pick_second_live),
      .sub_second_positive_i(sub_pick_second_positive),
      .sub_second_strict_i(sub_pick_second_strict),
      .sub_second_margin_i(sub_pick_second_margin),
      .s3_pick_o(s3_pick)
  );

  assign s3_kill = squash && squash_hits(s3_pick.port, s3_pick.group, s3_pick.subscriber);
  assign s3_valid_o = phase_i && s3_valid_q && !s3_kill;

  always_comb begin
    s3_req_o = '0;
    s3_req_o.subscriber = s3_pick.subscriber;
    s3_req_o.group = s3_pick.group;
    s3_req_o.port = s3_pick.port;
    s3_req_o.tier = s3_pick.tier;
    s3_req_o.node_strict = s3_pick.node_strict;
    s3_req_o.rotate = s3_pick.action != ActServe;
  end

  // S4 CLASS
  assign s4_kill_o = phase_i && s4_valid_q && squash && squash_hits(
      s4_q.port, s4_q.group, s4_q.subscriber
  );

  // S5 COMMIT
  logic s5_send;
  logic credit_ok_q;
  shaper_ok_t shaper_ok_q;

  assign s5_send = s5_valid_q && s4_valid_i && s4_rsp_i.kind == DecSend;

  always_comb begin
    credit_check_o = '0;
    credit_check_o.port = s5_q.port;
    credit_check_o.length = s4_rsp_i.length;
    shaper_check_o = '0;
    shaper_check_o.subscriber = s5_q.subscriber;
    shaper_check_o.group = s5_q.group;
    shaper_check_o.port = s5_q.port;
    shaper_check_o.length = s4_rsp_i.length;
    credit_hold_o = '0;
    credit_hold_o.port = s5_q.port;
    credit_hold_o.length = s4_rsp_i.length;
    credit_hold_o.class_id = s4_rsp_i.class_id;
  end

  assign shaper_check_valid_o = !phase_i && s5_send;

  assign fail_port = !credit_ok_q || !shaper_ok_q.port_ok;
  assign fail_group = !shaper_ok_q.group_ok;
  assign fail_subscriber = !shaper_ok_q.subscriber_ok;
  assign squash = phase_i && s5_send && (fail_port || fail_group || fail_subscriber);

  assign s5_squash_o = squash;
  assign credit_charge_valid_o = phase_i && s5_send && !squash;
  // A bulk packet is not held while strict work waits at its port, since the hold would
  // end at a strict arrival that has already happened.
  assign credit_hold_valid_o = squash && !credit_ok_q
      && (s5_q.tier == TierStrict || !port_strict[s5_q.port]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= 1'b0;
      shaper_ok_q <= '0;
    end else if (!phase_i) begin
      credit_ok_q <= credit_ok_i;
      shaper_ok_q <= shaper_ok_i;
    end
  end

  // S6 APPLY
  always_comb begin
    commit_o = '0;
    commit_o.kind = s6_q.rsp.kind;
    commit_o.tier = s6_q.pick.tier;
    commit_o.subscriber = s6_q.pick.subscriber;
    commit_o.class_id = s6_q.rsp.class_id;
    commit_o.group = s6_q.pick.group;
    commit_o.port = s6_q.pick.port;
    commit_o.pointer = s6_q.rsp.pointer;
    commit_o.length = s6_q.rsp.length;
    commit_o.link = s6_q.rsp.link;
    commit_o.link_valid = s6_q.rsp.link_valid;
    commit_o.strict = s6_q.rsp.strict;
  end

  assign commit_valid_o = !phase_i && s6_valid_q;

  // PIPELINE ADVANCE
  class_mask_t activation_bit;
  subscriber_t activation_subscriber;

  assign activation_subscriber = subscriber_of(activation_i.queue);
  assign activation_bit = class_mask_t'(1) << class_of(activation_i.queue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      s2_valid_q <= 1'b0;
      s2_port_q <= '0;
      s2_tier_q <= TierStrict;
      s3_valid_q <= 1'b0;
      s3_q <= '0;
      s4_valid_q <= 1'b0;
      s4_q <= '0;
      s5_valid_q <= 1'b0;
      s5_q <= '0;
      s6_valid_q <= 1'b0;
      s6_q <= '0;
      apply_valid_q <= 1'b0;
      apply_q <= '0;
    end else begin
      if (s6_valid_q && apply_rsp_valid_i) begin
        s6_q.backlog <= apply_rsp_i.backlog;
      end
      if (activation_valid_i) begin
        if (s6_q.pick.subscriber == activation_subscriber) begin
          s6_q.late <= s6_q.late | activation_bit;
        end
        if (apply_q.pick.subscriber == activation_subscriber) begin
          apply_q.late <= apply_q.late | activation_bit;
        end
      end

      if (phase_i) begin
        if (s1_valid && !(squash && fail_port && s1_port == s5_q.port)) begin
          rr_q <= s1_port + 1'b1;
        end
        s2_valid_q <= s1_valid && !(squash && fail_port && s1_port == s5_q.port);
        s2_port_q <= s1_port;
        s2_tier_q <= s1_tier;

        s3_valid_q <= s2_ok && !(squash && squash_hits(
            s2_pick.port, s2_pick.group, s2_pick.subscriber
        ));
        s3_q <= s2_pick;

        s4_valid_q <= s3_valid_q && !s3_kill;
        s4_q <= s3_pick;

        s5_valid_q <= s4_valid_q && !s4_kill_o;
        s5_q <= s4_q;

        s6_valid_q <= s5_valid_q && !squash;
        s6_q.pick <= s5_q;
        s6_q.rsp <= s4_rsp_i;
        s6_q.backlog <= '0;
        s6_q.late <= '0;
        s6_q.charge <= s4_rsp_i.kind == DecSend
            ? deficit_t'(s4_rsp_i.length) + deficit_t'(control_i.overhead) : '0;
        s6_q.subscriber_margin <= shaper_ok_q.subscriber_margin;
        s6_q.group_margin <= shaper_ok_q.group_margin;

        apply_valid_q <= s6_valid_q;
        apply_q <= s6_q;
        if (apply_rsp_valid_i) begin
          apply_q.backlog <= apply_rsp_i.backlog;
        end
        if (activation_valid_i && s6_q.pick.subscriber == activation_subscriber) begin
          apply_q.late <= s6_q.late | activation_bit;
        end
      end
    end
  end

  // APPLY LIST UPDATES
  class_mask_t apply_strict_classes;
  class_mask_t apply_tier_classes;
  class_mask_t apply_backlog;
  class_mask_t apply_pause;
  logic apply_work_left;
  logic apply_paused_only;
  logic apply_sent;
  deficit_t apply_charge;

  assign sub_apply_valid = apply_valid_q && (apply_q.pick.action == ActServe
      || apply_q.pick.action == ActSubRotate || apply_q.pick.action == ActSubPop);

  always_comb begin
    apply_strict_classes = sub_apply_config[StrictBit] ? '1 : sub_apply_config[MaskLsb+:ClassSlots];
    apply_tier_classes = apply_q.pick.tier == TierStrict ? apply_strict_classes
        : ~apply_strict_classes;
    apply_backlog = apply_q.backlog | apply_q.late;
    apply_pause = pause_i[apply_q.pick.port];
    apply_work_left = |(apply_backlog & apply_tier_classes & ~apply_pause);
    apply_paused_only = !apply_work_left && |(apply_backlog & apply_tier_classes & apply_pause);
    apply_sent = apply_q.rsp.kind == DecSend;
    apply_charge = apply_q.charge;
  end

  // INSERTION CHANNEL
  logic [GroupIndexWidth-1:0] group_index;
  port_t group_ins_port;
  logic [2:0] group_ins_set_listed;
  logic [SubWidth-1:0] op_child;
  logic [1:0] op_parked;
  logic op_on_pause_list;
  logic unpark_valid;
  logic [1:0] unpark_tiers;
  logic add_class_valid;
  class_t add_class;
  logic drain_valid;
  port_t drain_port;
  logic [SubWidth-1:0] drain_child;
  class_mask_t drain_classes;
  port_t drain_taken_port;
  logic drain_take;
  logic drain_commit;
  logic [1:0] drain_unpark;

  tu_node_insert #(
      .Cfg(Cfg),
      .activation_t(activation_t),
      .shaper_event_t(shaper_event_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_insert (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .control_i(control_i),
      .init_done_i(init_done),
      .init_valid_i(init_valid),
      .init_index_i(init_index),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i(table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o(table_rsp_o),
      .map_req_valid_i(map_req_valid_i),
      .map_req_i(map_req_i),
      .map_group_o(map_group_o),
      .map_port_o(map_port_o),
      .activation_valid_i(activation_valid_i),
      .activation_i(activation_i),
      .shaper_event_valid_i(shaper_event_valid_i),
      .shaper_event_i(shaper_event_i),
      .shaper_event_ready_o(shaper_event_ready_o),
      .pause_i(pause_i),
      .strict_arrival_o(strict_arrival_o),
      .strict_pending_o(strict_pending),
      .sub_ins_read_o(sub_ins_read),
      .sub_ins_child_o(sub_ins_child),
      .sub_ins_parent_o(map_rdata),
      .sub_ins_config_i(sub_ins_config),
      .sub_ins_busy_i(sub_ins_busy),
      .sub_ins_commit_o(sub_ins_commit),
      .sub_ins_set_listed_o(sub_ins_set_listed),
      .sub_ins_set_bulk_o(sub_ins_set_bulk),
      .sub_ins_to_excess_o(sub_ins_to_excess),
      .sub_ins_to_committed_o(sub_ins_to_committed),
      .sub_ins_wheel_set_o(sub_ins_wheel_set),
      .sub_ins_wheel_clear_o(sub_ins_wheel_clear),
      .sub_ins_margin_we_o(sub_ins_margin_we),
      .sub_ins_margin_o(sub_ins_margin),
      .sub_ins_config_we_o(sub_ins_config_we),
      .sub_ins_config_data_o(sub_ins_config_data),
      .sub_ins_config_mask_o(sub_ins_config_mask),
      .sub_ins_became_live_i(sub_ins_became_live),
      .sub_parent_nonempty_i(sub_parent_nonempty),
      .group_ins_read_o(group_ins_read),
      .group_ins_child_o(group_index),
      .group_ins_port_o(group_ins_port),
      .group_ins_set_listed_o(group_ins_set_listed),
      .group_ins_config_i(group_ins_config),
      .group_ins_busy_i(group_ins_busy),
      .group_ins_commit_o(group_ins_commit),
      .group_ins_wheel_set_o(group_ins_wheel_set),
      .group_ins_wheel_clear_o(group_ins_wheel_clear),
      .group_ins_to_excess_o(group_ins_to_excess),
      .group_ins_to_committed_o(group_ins_to_committed),
      .group_ins_margin_we_o(group_ins_margin_we),
      .group_ins_margin_o(group_ins_margin),
      .group_ins_config_we_o(group_ins_config_we),
      .group_ins_config_data_o(group_ins_config_data),
      .op_child_o(op_child),
      .op_parked_i(op_parked),
      .op_on_pause_list_i(op_on_pause_list),
      .unpark_valid_o(unpark_valid),
      .unpark_tiers_o(unpark_tiers),
      .add_class_valid_o(add_class_valid),
      .add_class_o(add_class),
      .drain_valid_i(drain_valid),
      .drain_child_i(drain_child),
      .drain_classes_i(drain_classes),
      .drain_taken_port_i(drain_taken_port),
      .drain_take_o(drain_take),
      .drain_commit_o(drain_commit),
      .drain_unpark_o(drain_unpark)
  );

  // ENGINES
  tu_node_list #(
      .NumParents(NumGroups),
      .NumChildren(NumSubscribers),
      .ConfigWidth(SubConfigWidth),
      .ConfigReset(SubConfigReset),
      .SharedBulk(1'b1),
      .MaxPacketBytes(Cfg.MaxPacketBytes)
  ) u_subscriber_list (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .phase_i                (phase_i),
      .init_done_i            (init_done),
      .init_valid_i           (init_valid && 32'(init_index) < NumSubscribers),
      .init_child_i           (init_index[SubWidth-1:0]),
      .pick_read_parent_i     (s2_pick.group[GroupIndexWidth-1:0]),
      .pick_parent_i          (s3_q.group[GroupIndexWidth-1:0]),
      .pick_tier_i            (s3_q.tier),
      .pick_nonempty_o        (sub_pick_nonempty),
      .pick_head_o            (sub_pick_head),
      .pick_head_live_o       (sub_pick_head_live),
      .pick_head_positive_o   (sub_pick_head_positive),
      .pick_head_strict_o     (sub_pick_head_strict),
      .pick_has_second_o      (sub_pick_has_second),
      .pick_second_o          (sub_pick_second),
      .pick_second_live_o     (sub_pick_second_live),
      .pick_second_positive_o (sub_pick_second_positive),
      .pick_second_strict_o   (sub_pick_second_strict),
      .pick_head_margin_o     (sub_pick_head_margin),
      .pick_second_margin_o   (sub_pick_second_margin),
      .pick_head_excess_o     (sub_unused_excess),
      .pick_second_excess_o   (sub_unused_second_excess),
      .parent_nonempty_o      (sub_parent_nonempty),
      .ins_read_i             (sub_ins_read),
      .ins_child_i            (sub_ins_child[SubWidth-1:0]),
      .ins_config_o           (sub_ins_config),
      .ins_busy_o             (sub_ins_busy),
      .ins_commit_i           (sub_ins_commit),
      .ins_parent_i           (map_rdata),
      .ins_set_listed_i       (sub_ins_set_listed),
      .ins_set_bulk_i         (sub_ins_set_bulk),
      .ins_to_excess_i        (sub_ins_to_excess),
      .ins_to_committed_i     (sub_ins_to_committed),
      .ins_wheel_set_i        (sub_ins_wheel_set),
      .ins_wheel_clear_i      (sub_ins_wheel_clear),
      .ins_margin_we_i        (sub_ins_margin_we),
      .ins_margin_i           (sub_ins_margin),
      .ins_config_we_i        (sub_ins_config_we),
      .ins_config_data_i      (sub_ins_config_data),
      .ins_config_mask_i      (sub_ins_config_mask),
      .ins_became_live_o      (sub_ins_became_live),
      .apply_read_valid_i     (s6_valid_q),
      .apply_read_parent_i    (s6_q.pick.group[GroupIndexWidth-1:0]),
      .apply_valid_i          (sub_apply_valid),
      .apply_child_i          (apply_q.pick.subscriber[SubWidth-1:0]),
      .apply_parent_i         (apply_q.pick.group[GroupIndexWidth-1:0]),
      .apply_tier_i           (apply_q.pick.tier),
      .apply_rotate_i         (apply_q.pick.action == ActSubRotate),
      .apply_pop_i            (apply_q.pick.action == ActSubPop),
      .apply_sent_i           (apply_sent),
      .apply_charge_i         (apply_charge),
      .apply_work_i           ({3{apply_work_left}}),
      .apply_keep_deficit_i   (apply_paused_only),
      .apply_margin_i         (apply_q.subscriber_margin),
      .apply_config_o         (sub_apply_config),
      .apply_parent_nonempty_o(sub_apply_nonempty),
      .wheel_set_i            (squash && fail_subscriber),
      .wheel_child_i          (s5_q.subscriber[SubWidth-1:0])
  );

  tu_node_list #(
      .NumParents(NumPorts),
      .NumChildren(NumGroups),
      .ConfigWidth(GroupConfigWidth),
      .ConfigReset(GroupConfigReset),
      .SharedBulk(1'b0),
      // Groups are always appended. Pushing them lowers the PIR carried on a port of
      // PIR-limited groups.
      .ResumeAtHead(1'b0),
      .MaxPacketBytes(Cfg.MaxPacketBytes)
  ) u_group_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_i(init_done),
      .init_valid_i(init_valid && 32'(init_index) < NumGroups),
      .init_child_i(init_index[GroupIndexWidth-1:0]),
      .pick_read_parent_i(s1_port[PortIndexWidth-1:0]),
      .pick_parent_i(s2_port_q[PortIndexWidth-1:0]),
      .pick_tier_i(s2_tier_q),
      .pick_nonempty_o(group_pick_nonempty),
      .pick_head_o(group_pick_head),
      .pick_head_live_o(group_pick_head_live),
      .pick_head_positive_o(group_pick_head_positive),
      .pick_head_strict_o(group_unused_strict),
      .pick_has_second_o(group_pick_has_second),
      .pick_second_o(group_pick_second),
      .pick_second_live_o(group_pick_second_live),
      .pick_second_positive_o(group_pick_second_positive),
      .pick_second_strict_o(group_unused_second_strict),
      .pick_head_margin_o(group_pick_head_margin),
      .pick_second_margin_o(group_pick_second_margin),
      .pick_head_excess_o(group_pick_head_excess),
      .pick_second_excess_o(group_pick_second_excess),
      .parent_nonempty_o(port_nonempty),
      .ins_read_i(group_ins_read),
      .ins_child_i(group_index),
      .ins_config_o(group_ins_config),
      .ins_busy_o(group_ins_busy),
      .ins_commit_i(group_ins_commit),
      .ins_parent_i(group_ins_port[PortIndexWidth-1:0]),
      .ins_set_listed_i(group_ins_set_listed),
      .ins_set_bulk_i(1'b0),
      .ins_to_excess_i(group_ins_to_excess),
      .ins_to_committed_i(group_ins_to_committed),
      .ins_wheel_set_i(group_ins_wheel_set),
      .ins_wheel_clear_i(group_ins_wheel_clear),
      .ins_margin_we_i(group_ins_margin_we),
      .ins_margin_i(group_ins_margin),
      .ins_config_we_i(group_ins_config_we),
      .ins_config_data_i(group_ins_config_data),
      .ins_config_mask_i('1),
      .ins_became_live_o(group_ins_became_live),
      .apply_read_valid_i(s6_valid_q),
      .apply_read_parent_i(s6_q.pick.port[PortIndexWidth-1:0]),
      .apply_valid_i(apply_valid_q),
      .apply_child_i(apply_q.pick.group[GroupIndexWidth-1:0]),
      .apply_parent_i(apply_q.pick.port[PortIndexWidth-1:0]),
      .apply_tier_i(apply_q.pick.port_tier),
      .apply_rotate_i(apply_q.pick.action == ActGroupRotate),
      .apply_pop_i(apply_q.pick.action == ActGroupPop),
      .apply_sent_i(apply_sent),
      .apply_charge_i(apply_charge),
      .apply_work_i(sub_apply_nonempty),
      .apply_keep_deficit_i(1'b0),
      .apply_margin_i(apply_q.group_margin),
      .apply_config_o(group_unused_config),
      .apply_parent_nonempty_o(group_unused_nonempty),
      .wheel_set_i(squash && fail_group),
      .wheel_child_i(s5_q.group[GroupIndexWidth-1:0])
  );

  // PAUSE LISTS
  tu_node_pause #(
      .NumSubscribers(NumSubscribers),
      .NumPorts(NumPorts)
  ) u_pause_lists (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_i(init_done),
      .pause_i(pause_i),
      .init_valid_i(init_valid && 32'(init_index) < NumSubscribers),
      .init_child_i(init_index[SubWidth-1:0]),
      .park_read_i(!phase_i && sub_apply_valid && apply_q.pick.action == ActServe),
      .park_valid_i(phase_i && sub_apply_valid && apply_q.pick.action == ActServe
                    && apply_paused_only),
      .park_child_i(apply_q.pick.subscriber[SubWidth-1:0]),
      .park_port_i(apply_q.pick.port),
      .park_strict_i(apply_q.pick.tier == TierStrict),
      .park_classes_i(apply_backlog & apply_tier_classes & apply_pause),
      .query_read_i(sub_ins_read),
      .query_read_child_i(sub_ins_child[SubWidth-1:0]),
      .query_child_i(op_child),
      .query_parked_o(op_parked),
      .query_listed_o(op_on_pause_list),
      .unpark_valid_i(unpark_valid),
      .activate_child_i(op_child),
      .unpark_tiers_i(unpark_tiers),
      .add_class_valid_i(add_class_valid),
      .add_class_i(add_class),
      .drain_valid_o(drain_valid),
      .drain_port_o(drain_port),
      .drain_child_o(drain_child),
      .drain_take_i(drain_take),
      .drain_classes_o(drain_classes),
      .drain_taken_port_o(drain_taken_port),
      .drain_commit_i(drain_commit),
      .drain_unpark_i(drain_unpark)
  );

  // Strict flags of groups, excess flags of subscribers and the drain port (which also
  // follows from the map) are not needed here.
  logic unused;
  assign unused = ^{control_i.enqueue_enable, control_i.tick, drain_port, sub_ins_child,
                    sub_unused_excess, sub_unused_second_excess,
                    group_ins_became_live, group_unused_strict, group_unused_second_strict,
                    group_unused_config, group_unused_nonempty};

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  a_s3_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_o |-> phase_i);

  a_one_decision_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_o |=> !s3_valid_o);

  a_s3_port_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_i && s1_valid |-> port_eligible[s1_port]);

  a_class_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_valid_q |-> s4_valid_i);

  a_no_commit_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_charge_valid_o |-> credit_ok_q && shaper_ok_q.subscriber_ok
      && shaper_ok_q.group_ok && shaper_ok_q.port_ok);

  logic s6_rsp_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_rsp_seen_q <= 1'b0;
    end else if (phase_i) begin
      s6_rsp_seen_q <= 1'b0;
    end else if (s6_valid_q && apply_rsp_valid_i) begin
      s6_rsp_seen_q <= 1'b1;
    end
  end

  a_apply_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s6_valid_q && phase_i |-> s6_rsp_seen_q || apply_rsp_valid_i);

  a_apply_response_subscriber :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s6_valid_q && apply_rsp_valid_i |-> apply_rsp_i.subscriber == s6_q.pick.subscriber);
`endif

endmodule
