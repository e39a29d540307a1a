// Node scheduler: port, group and subscriber choice, commit, apply and the tree map.
module tu_node_sched
  import tu_pkg::*;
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
  localparam int unsigned GroupShift = $clog2(NumSubscribers / NumGroups);
  localparam int unsigned InitCount = (NumSubscribers > NumGroups) ? NumSubscribers : NumGroups;
  localparam int unsigned InitWidth = $clog2(InitCount + 1);
  localparam int unsigned DeficitWidth = NodeQuantumWidth + 4;

  // Node configuration words: quantum, strict flag and, for subscribers, the strict class mask.
  localparam int unsigned StrictBit = NodeQuantumWidth;
  localparam int unsigned MaskLsb = NodeQuantumWidth + 1;
  localparam int unsigned GroupConfigWidth = NodeQuantumWidth + 1;
  localparam int unsigned SubConfigWidth = GroupConfigWidth + ClassSlots;
  localparam logic [NodeQuantumWidth-1:0] QuantumReset = NodeQuantumWidth'(16384);
  localparam logic [SubConfigWidth-1:0] SubConfigReset = SubConfigWidth'(QuantumReset);
  localparam logic [GroupConfigWidth-1:0] GroupConfigReset = GroupConfigWidth'(QuantumReset);
  localparam int unsigned ClassStrictBit = ClassQuantumWidth;  // strict bit of a class entry

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef enum logic [2:0] {
    ActServe       = 3'd0,
    ActSubRotate   = 3'd1,
    ActSubPop      = 3'd2,
    ActGroupRotate = 3'd3,
    ActGroupPop    = 3'd4
  } action_e;

  typedef struct packed {
    port_t       port;
    tier_e       tier;
    group_t      group;
    subscriber_t subscriber;
    action_e     action;
    logic        node_strict;
  } pick_t;

  typedef struct packed {
    pick_t       pick;
    class_rsp_t  rsp;
    class_mask_t backlog;
    class_mask_t late;     // activations seen after the class response
    deficit_t    charge;
  } record_t;

  typedef enum logic [2:0] {
    OpActivation = 3'd0,
    OpSubEvent   = 3'd1,
    OpGroupEvent = 3'd2,
    OpDrain      = 3'd3,
    OpSubTable   = 3'd4,
    OpGroupTable = 3'd5
  } op_e;

  typedef struct packed {
    op_e           kind;
    subscriber_t   subscriber;
    class_t        class_id;
    shaper_event_t event_info;
    table_req_t    request;
  } op_t;

  typedef struct packed {
    op_e           kind;
    group_t        group;
    port_t         port;
    logic [2:0]    tiers;
    shaper_event_t event_info;
    table_req_t    request;
  } group_op_t;

  function automatic logic same_bulk(tier_e a, tier_e b);
    return (a == TierStrict) == (b == TierStrict);
  endfunction

  // INITIALIZATION SWEEP
  logic [InitWidth-1:0] init_index_q;
  logic init_done_q;
  logic init_valid;

  assign init_valid  = !init_done_q;
  assign init_done_o = init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == InitWidth'(InitCount - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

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
  logic [NumPorts-1:0][2:0] port_nonempty;
  logic group_ins_read;
  logic [GroupConfigWidth-1:0] group_ins_config;
  logic group_ins_busy;
  logic group_ins_commit;
  logic group_ins_wheel_set;
  logic group_ins_wheel_clear;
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
  logic [2:0] act_count;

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

  // TREE MAP
  group_t group_port_index;
  port_t [NumGroups-1:0] group_port_q;
  logic map_re;
  subscriber_t map_raddr;
  logic [GroupIndexWidth-1:0] map_rdata;
  logic map_we;
  logic [SubWidth-1:0] map_waddr;
  logic [GroupIndexWidth-1:0] map_wdata;
  logic map_pending_q;
  group_t map_group_q;
  port_t map_port_q;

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
  logic [MaxPorts-1:0] port_eligible;
  logic [MaxPorts-1:0] port_request;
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
    port_eligible = port_work & port_ready_i & shaper_port_i.pir_ok
        & {MaxPorts{control_i.dequeue_enable && init_done_q}};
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

  // S2 GROUP
  // A head with a rotation or pop already in flight gives way to the second entry.
  logic  s2_ok;
  pick_t s2_pick;

  function automatic logic stage_turns(
      logic valid, action_e action, group_t group, subscriber_t subscriber, tier_e stage_tier,
      logic group_level, logic [SubscriberWidth-1:0] node, tier_e tier);
    logic hit;
    if (group_level) begin
      hit = (action == ActGroupRotate || action == ActGroupPop) && group == group_t'(node);
    end else begin
      hit = (action == ActSubRotate || action == ActSubPop) && subscriber == subscriber_t'(node);
    end
    return valid && hit && stage_tier == tier;
  endfunction

  function automatic logic turning(logic group_level, logic [SubscriberWidth-1:0] node,
                                   tier_e tier);
    logic hit;
    hit = stage_turns(s4_valid_q, s4_q.action, s4_q.group, s4_q.subscriber, s4_q.tier, group_level,
                      node, tier);
    hit |= stage_turns(
        s5_valid_q, s5_q.action, s5_q.group, s5_q.subscriber, s5_q.tier, group_level, node, tier
    );
    hit |= stage_turns(
        s6_valid_q,
        s6_q.pick.action,
        s6_q.pick.group,
        s6_q.pick.subscriber,
        s6_q.pick.tier,
        group_level,
        node,
        tier
    );
    hit |= stage_turns(
        apply_valid_q,
        apply_q.pick.action,
        apply_q.pick.group,
        apply_q.pick.subscriber,
        apply_q.pick.tier,
        group_level,
        node,
        tier
    );
    if (group_level) begin
      hit |= stage_turns(s3_valid_q, s3_q.action, s3_q.group, s3_q.subscriber, s3_q.tier,
                         group_level, node, tier);
    end
    return hit;
  endfunction

  always_comb begin
    logic head_turning;
    logic second_ready;
    head_turning = turning(1'b1, SubscriberWidth'(group_pick_head), s2_tier_q);
    second_ready = group_pick_has_second && group_pick_second_live
        && (s2_tier_q == TierStrict || group_pick_second_positive)
        && !turning(1'b1, SubscriberWidth'(group_pick_second), s2_tier_q);
    s2_pick = '0;
    s2_pick.port = s2_port_q;
    s2_pick.tier = s2_tier_q;
    s2_pick.group = group_t'(group_pick_head);
    s2_pick.action = ActServe;
    s2_ok = s2_valid_q && group_pick_nonempty;
    if (head_turning && second_ready) begin
      s2_pick.group = group_t'(group_pick_second);
    end else if (!group_pick_head_live) begin
      s2_pick.action = ActGroupPop;
    end else if (s2_tier_q != TierStrict && !group_pick_head_positive) begin
      s2_pick.action = ActGroupRotate;
    end
  end

  // S3 SUBSCRIBER
  // A head whose tier is being drained by a decision in flight gives way to the second entry.
  logic  s3_kill;
  pick_t s3_pick;

  function automatic logic draining(subscriber_t subscriber, tier_e tier);
    logic hit;
    hit = s5_valid_q && s4_valid_i && s4_rsp_i.tier_drained && s5_q.subscriber == subscriber
        && same_bulk(s5_q.tier, tier);
    hit |= s6_valid_q && s6_q.rsp.tier_drained && s6_q.pick.subscriber == subscriber && same_bulk(
        s6_q.pick.tier, tier
    );
    hit |= apply_valid_q && apply_q.rsp.tier_drained && apply_q.pick.subscriber == subscriber
        && same_bulk(
        apply_q.pick.tier, tier
    );
    return hit;
  endfunction

  always_comb begin
    subscriber_t head;
    subscriber_t second;
    logic head_ready;
    logic head_busy;
    logic second_ready;
    head = subscriber_t'(sub_pick_head);
    second = subscriber_t'(sub_pick_second);
    head_busy = draining(head, s3_q.tier) || turning(1'b0, head, s3_q.tier);
    head_ready = sub_pick_head_live && !head_busy
        && (s3_q.tier == TierStrict || sub_pick_head_positive);
    second_ready = sub_pick_has_second && sub_pick_second_live
        && (s3_q.tier == TierStrict || sub_pick_second_positive)
        && !draining(second, s3_q.tier) && !turning(1'b0, second, s3_q.tier);
    s3_pick = s3_q;
    s3_pick.subscriber = head;
    s3_pick.node_strict = sub_pick_head_strict;
    if (s3_q.action == ActServe) begin
      if (!sub_pick_nonempty) begin
        s3_pick.action = ActGroupPop;
      end else if (!head_ready && head_busy && second_ready) begin
        s3_pick.subscriber  = second;
        s3_pick.node_strict = sub_pick_second_strict;
      end else if (!sub_pick_head_live) begin
        s3_pick.action = ActSubPop;
      end else if (s3_q.tier != TierStrict && !sub_pick_head_positive) begin
        s3_pick.action = ActSubRotate;
      end
    end
  end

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
  // One insertion per slot: activations first, then table commands, shaper events and
  // pause drains. An op reads in phase 1, commits at subscriber level in the next phase 0
  // and at group level one slot later. A map write goes behind the activations already
  // queued, so it sees their subscribers listed and is refused.
  logic table_pending_q;
  table_req_t table_q;
  logic table_ours;
  logic act_valid;
  activation_t act_head;
  logic act_pop;
  logic act_push_ready;
  logic drain_valid;
  port_t drain_port;
  logic [SubWidth-1:0] drain_child;
  class_mask_t drain_classes;
  port_t drain_taken_port;
  logic take_table;
  logic take_activation;
  logic take_event;
  logic take_drain;
  logic op_take;
  op_t op_next;
  logic op_valid_q;
  op_t op_q;
  logic group_op_valid_q;
  group_op_t group_op_q;

  assign table_ours = table_req_i.table_id inside {TableSubscriberNode, TableGroupNode,
      TableSubscriberMap, TableGroupMap} || (table_req_i.table_id == TableClass
      && table_req_i.write);

  tu_fifo #(
      .Depth (4),
      .data_t(activation_t)
  ) u_activation_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(activation_valid_i),
      .push_ready_o(act_push_ready),
      .push_data_i (activation_i),
      .pop_valid_o (act_valid),
      .pop_ready_i (act_pop),
      .pop_data_o  (act_head),
      .count_o     (act_count)
  );

  assign take_activation = phase_i && init_done_q && act_valid;
  assign take_table = phase_i && init_done_q && !act_valid && table_pending_q;
  assign shaper_event_ready_o = phase_i && init_done_q && !take_table && !act_valid;
  assign take_event = shaper_event_ready_o && shaper_event_valid_i;
  assign take_drain = phase_i && init_done_q && !take_table && !act_valid
      && !shaper_event_valid_i && drain_valid;
  assign act_pop = take_activation;
  assign op_take = take_table || take_activation || take_event || take_drain;

  always_comb begin
    op_next = '0;
    if (take_table) begin
      op_next.request = table_q;
      if (table_q.table_id == TableGroupNode || table_q.table_id == TableGroupMap) begin
        op_next.kind = OpGroupTable;
      end else begin
        op_next.kind = OpSubTable;
        op_next.subscriber = (table_q.table_id == TableClass) ?
            subscriber_of(queue_t'(table_q.index)) : subscriber_t'(table_q.index);
      end
    end else if (take_activation) begin
      op_next.kind = OpActivation;
      op_next.subscriber = subscriber_of(act_head.queue);
      op_next.class_id = class_of(act_head.queue);
    end else if (take_event) begin
      op_next.event_info = shaper_event_i;
      if (shaper_event_i.level == LevelSubscriber) begin
        op_next.kind = OpSubEvent;
        op_next.subscriber = shaper_event_i.node;
      end else begin
        op_next.kind = OpGroupEvent;
      end
    end else begin
      op_next.kind = OpDrain;
      op_next.subscriber = subscriber_t'(drain_child);
    end
  end

  assign sub_ins_read  = op_take && op_next.kind != OpGroupEvent && op_next.kind != OpGroupTable;
  assign sub_ins_child = op_next.subscriber;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_q <= '0;
      op_valid_q <= 1'b0;
      op_q <= '0;
    end else begin
      if (table_req_valid_i && table_ours) begin
        table_pending_q <= 1'b1;
        table_q <= table_req_i;
      end else if (take_table) begin
        table_pending_q <= 1'b0;
      end
      if (phase_i) begin
        op_valid_q <= op_take;
        op_q <= op_next;
      end
    end
  end

  // SUBSCRIBER-LEVEL COMMIT
  group_t op_group;
  port_t op_port;
  class_mask_t op_strict_classes;
  class_mask_t op_pause;
  logic [1:0] op_parked;
  logic op_on_pause_list;
  logic op_class_strict;
  logic op_class_paused;
  logic act_park;
  logic [1:0] act_unpark;
  logic [1:0] drain_unpark;
  logic sub_table_index_bad;
  logic sub_table_rsp;
  table_rsp_t sub_table_rsp_data;
  logic [MaxPorts-1:0] arrival;
  group_op_t group_op_next;
  logic group_op_next_valid;

  assign op_group = group_t'(map_rdata);
  assign group_port_index = op_group;
  assign op_port = group_port_q[group_port_index[GroupIndexWidth-1:0]];
  assign op_strict_classes = sub_ins_config[StrictBit] ? '1 : sub_ins_config[MaskLsb+:ClassSlots];
  assign op_pause = pause_i[op_port];
  assign op_class_strict = op_strict_classes[op_q.class_id];
  assign op_class_paused = op_pause[op_q.class_id];
  assign sub_table_index_bad = op_q.request.table_id == TableClass
      ? 32'(op_q.request.index) >= Cfg.NumQueues
      : 32'(op_q.request.index) >= NumSubscribers;

  assign act_park = op_parked[op_class_strict?0 : 1] && op_class_paused;
  assign act_unpark = op_class_strict ? 2'b01 : 2'b10;
  assign drain_unpark[0] = op_parked[0] && |(drain_classes & op_strict_classes & ~op_pause);
  assign drain_unpark[1] = op_parked[1] && |(drain_classes & ~op_strict_classes & ~op_pause);

  always_comb begin
    deficit_t quantum;
    deficit_t quantum_floor;
    quantum = deficit_t'({1'b0, op_q.request.data[NodeQuantumWidth-1:0]});
    quantum_floor = deficit_t'(Cfg.MaxPacketBytes) + deficit_t'(control_i.overhead);

    sub_ins_commit = 1'b0;
    sub_ins_set_listed = '0;
    sub_ins_set_bulk = 1'b0;
    sub_ins_to_excess = 1'b0;
    sub_ins_to_committed = 1'b0;
    sub_ins_wheel_set = 1'b0;
    sub_ins_wheel_clear = 1'b0;
    sub_ins_config_we = 1'b0;
    sub_ins_config_data = '0;
    sub_ins_config_mask = '0;
    map_we = 1'b0;
    map_waddr = op_q.subscriber[SubWidth-1:0];
    map_wdata = op_q.request.data[GroupIndexWidth-1:0];
    sub_table_rsp = 1'b0;
    sub_table_rsp_data = '0;
    arrival = '0;

    if (!phase_i && op_valid_q) begin
      case (op_q.kind)
        OpActivation: begin
          sub_ins_commit = 1'b1;
          if (!act_park) begin
            sub_ins_set_listed[TierStrict] = op_class_strict;
            sub_ins_set_bulk = !op_class_strict;
            arrival[op_port] = op_class_strict && !op_class_paused;
          end
        end
        OpSubEvent: begin
          sub_ins_commit = 1'b1;
          case (op_q.event_info.kind)
            ShaperPirSpent: sub_ins_wheel_set = 1'b1;
            ShaperPirReturn: sub_ins_wheel_clear = 1'b1;
            ShaperCirSpent: sub_ins_to_excess = 1'b1;
            default: sub_ins_to_committed = 1'b1;
          endcase
        end
        OpDrain: begin
          sub_ins_commit = 1'b1;
          sub_ins_set_listed[TierStrict] = drain_unpark[0];
          sub_ins_set_bulk = drain_unpark[1];
          arrival[op_port] = drain_unpark[0];
        end
        OpSubTable: begin
          sub_ins_commit = 1'b1;
          sub_table_rsp = op_q.request.table_id != TableClass;
          sub_table_rsp_data.status = TableOk;
          if (sub_table_index_bad) begin
            sub_table_rsp_data.status = TableBadIndex;
          end else if (op_q.request.table_id == TableClass) begin
            sub_ins_config_we = 1'b1;
            sub_ins_config_mask[MaskLsb+int'(class_of(queue_t'(op_q.request.index)))] = 1'b1;
            sub_ins_config_data[MaskLsb+int'(class_of(queue_t'(op_q.request.index)))] =
                op_q.request.data[ClassStrictBit];
          end else if (op_q.request.table_id == TableSubscriberNode) begin
            if (!op_q.request.write) begin
              sub_table_rsp_data.data = TableDataWidth'(sub_ins_config[StrictBit:0]);
            end else if (quantum < quantum_floor) begin
              sub_table_rsp_data.status = TableBadValue;
            end else begin
              sub_ins_config_we = 1'b1;
              sub_ins_config_mask[StrictBit:0] = '1;
              sub_ins_config_data[StrictBit:0] = op_q.request.data[StrictBit:0];
            end
          end else begin
            if (!op_q.request.write) begin
              sub_table_rsp_data.data = TableDataWidth'(map_rdata);
            end else if (32'(op_q.request.data[GroupWidth-1:0]) >= NumGroups) begin
              sub_table_rsp_data.status = TableBadValue;
            end else if (sub_ins_busy || |op_parked || op_on_pause_list) begin
              sub_table_rsp_data.status = TableBusy;
            end else begin
              map_we = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Group-level work of the op, one slot later.
  always_comb begin
    group_op_next = '0;
    group_op_next.kind = op_q.kind;
    group_op_next.group = op_group;
    group_op_next.port = op_port;
    group_op_next.tiers = sub_ins_became_live;
    group_op_next.event_info = op_q.event_info;
    group_op_next.request = op_q.request;
    group_op_next_valid = 1'b0;
    if (op_valid_q) begin
      case (op_q.kind)
        OpGroupEvent: begin
          group_op_next.group = group_t'(op_q.event_info.node);
          group_op_next_valid = op_q.event_info.level == LevelGroup;
        end
        OpGroupTable: begin
          group_op_next.group = group_t'(op_q.request.index);
          group_op_next_valid = 1'b1;
        end
        OpSubTable: group_op_next_valid = 1'b0;
        default: group_op_next_valid = |sub_ins_became_live;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_op_valid_q <= 1'b0;
      group_op_q <= '0;
    end else if (!phase_i) begin
      group_op_valid_q <= group_op_next_valid;
      group_op_q <= group_op_next;
    end
  end

  // GROUP-LEVEL COMMIT
  logic group_table_rsp;
  table_rsp_t group_table_rsp_data;
  logic group_map_we;
  logic group_index_bad;
  logic [GroupIndexWidth-1:0] group_index;

  assign group_index = group_op_q.group[GroupIndexWidth-1:0];
  assign group_ins_read = phase_i && group_op_valid_q;
  assign group_index_bad = 32'(group_op_q.request.index) >= NumGroups;

  always_comb begin
    deficit_t quantum;
    deficit_t quantum_floor;
    quantum = deficit_t'({1'b0, group_op_q.request.data[NodeQuantumWidth-1:0]});
    quantum_floor = deficit_t'(Cfg.MaxPacketBytes) + deficit_t'(control_i.overhead);

    group_ins_commit = 1'b0;
    group_ins_wheel_set = 1'b0;
    group_ins_wheel_clear = 1'b0;
    group_ins_config_we = 1'b0;
    group_ins_config_data = group_op_q.request.data[GroupConfigWidth-1:0];
    group_map_we = 1'b0;
    group_table_rsp = 1'b0;
    group_table_rsp_data = '0;

    if (!phase_i && group_op_valid_q) begin
      case (group_op_q.kind)
        OpGroupEvent: begin
          group_ins_commit = 1'b1;
          group_ins_wheel_set = group_op_q.event_info.kind == ShaperPirSpent;
          group_ins_wheel_clear = group_op_q.event_info.kind == ShaperPirReturn;
        end
        OpGroupTable: begin
          group_table_rsp = 1'b1;
          group_table_rsp_data.status = TableOk;
          if (group_index_bad) begin
            group_table_rsp_data.status = TableBadIndex;
          end else if (group_op_q.request.table_id == TableGroupNode) begin
            if (!group_op_q.request.write) begin
              group_table_rsp_data.data = TableDataWidth'(group_ins_config);
            end else if (quantum < quantum_floor) begin
              group_table_rsp_data.status = TableBadValue;
            end else begin
              group_ins_commit = 1'b1;
              group_ins_config_we = 1'b1;
            end
          end else begin
            if (!group_op_q.request.write) begin
              group_table_rsp_data.data = TableDataWidth'(group_port_q[group_index]);
            end else if (32'(group_op_q.request.data[PortWidth-1:0]) >= NumPorts) begin
              group_table_rsp_data.status = TableBadValue;
            end else if (group_ins_busy || |sub_parent_nonempty[group_index]) begin
              group_table_rsp_data.status = TableBusy;
            end else begin
              group_map_we = 1'b1;
            end
          end
        end
        default: group_ins_commit = 1'b1;
      endcase
    end
  end

  assign table_rsp_valid_o = sub_table_rsp || group_table_rsp;
  assign table_rsp_o = sub_table_rsp ? sub_table_rsp_data : group_table_rsp_data;

  // STRICT ARRIVAL
  // The pulse leaves with the subscriber-level commit, and the group insertion it starts
  // is counted as strict work of its port from the next cycle. S1 can then pick the port
  // for the strict tier in the slot where the hold ends, and S2 reads the group list only
  // after that insertion has committed.
  assign strict_arrival_o = arrival;

  always_comb begin
    strict_pending = '0;
    if (group_op_valid_q && group_op_q.tiers[TierStrict] && group_op_q.kind != OpGroupEvent
        && group_op_q.kind != OpGroupTable) begin
      strict_pending[group_op_q.port] = 1'b1;
    end
  end

  // Subscriber map: intake reads in phase 0, the insertion channel in phase 1.
  assign map_re = phase_i ? sub_ins_read : map_req_valid_i;
  assign map_raddr = phase_i ? sub_ins_child : map_req_i;

  tu_node_ram #(
      .Depth(NumSubscribers),
      .Width(GroupIndexWidth)
  ) u_map_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (map_re),
      .raddr_i(map_raddr[SubWidth-1:0]),
      .rdata_o(map_rdata),
      .we_i   (init_valid ? init_index_q < InitWidth'(NumSubscribers) : map_we),
      .waddr_i(init_valid ? init_index_q[SubWidth-1:0] : map_waddr),
      .wdata_i(init_valid ? GroupIndexWidth'(init_index_q >> GroupShift) : map_wdata),
      .wmask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_port_q[g] <= port_t'(g % NumPorts);
      end
      map_pending_q <= 1'b0;
      map_group_q <= '0;
      map_port_q <= '0;
    end else begin
      if (group_map_we) begin
        group_port_q[group_index] <= group_op_q.request.data[PortWidth-1:0];
      end
      map_pending_q <= !phase_i && map_req_valid_i;
      if (map_pending_q) begin
        map_group_q <= group_t'(map_rdata);
        map_port_q  <= group_port_q[map_rdata];
      end
    end
  end

  assign map_group_o = map_group_q;
  assign map_port_o  = map_port_q;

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
      .init_done_i            (init_done_q),
      .init_valid_i           (init_valid && init_index_q < InitWidth'(NumSubscribers)),
      .init_child_i           (init_index_q[SubWidth-1:0]),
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
      .ins_config_we_i        (sub_ins_config_we),
      .ins_config_data_i      (sub_ins_config_data),
      .ins_config_mask_i      (sub_ins_config_mask),
      .ins_became_live_o      (sub_ins_became_live),
      .apply_valid_i          (sub_apply_valid),
      .apply_child_i          (apply_q.pick.subscriber[SubWidth-1:0]),
      .apply_parent_i         (apply_q.pick.group[GroupIndexWidth-1:0]),
      .apply_tier_i           (apply_q.pick.tier),
      .apply_rotate_i         (apply_q.pick.action == ActSubRotate),
      .apply_pop_i            (apply_q.pick.action == ActSubPop),
      .apply_sent_i           (apply_sent),
      .apply_charge_i         (apply_charge),
      .apply_work_left_i      (apply_work_left),
      .apply_keep_deficit_i   (apply_paused_only),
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
      .MaxPacketBytes(Cfg.MaxPacketBytes)
  ) u_group_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_i(init_done_q),
      .init_valid_i(init_valid && init_index_q < InitWidth'(NumGroups)),
      .init_child_i(init_index_q[GroupIndexWidth-1:0]),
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
      .parent_nonempty_o(port_nonempty),
      .ins_read_i(group_ins_read),
      .ins_child_i(group_index),
      .ins_config_o(group_ins_config),
      .ins_busy_o(group_ins_busy),
      .ins_commit_i(group_ins_commit),
      .ins_parent_i(group_port_q[group_index][PortIndexWidth-1:0]),
      .ins_set_listed_i       (group_op_q.kind == OpGroupEvent || group_op_q.kind == OpGroupTable
                               ? 3'b000 : group_op_q.tiers),
      .ins_set_bulk_i(1'b0),
      .ins_to_excess_i(1'b0),
      .ins_to_committed_i(1'b0),
      .ins_wheel_set_i(group_ins_wheel_set),
      .ins_wheel_clear_i(group_ins_wheel_clear),
      .ins_config_we_i(group_ins_config_we),
      .ins_config_data_i(group_ins_config_data),
      .ins_config_mask_i('1),
      .ins_became_live_o(group_ins_became_live),
      .apply_valid_i(apply_valid_q),
      .apply_child_i(apply_q.pick.group[GroupIndexWidth-1:0]),
      .apply_parent_i(apply_q.pick.port[PortIndexWidth-1:0]),
      .apply_tier_i(apply_q.pick.tier),
      .apply_rotate_i(apply_q.pick.action == ActGroupRotate),
      .apply_pop_i(apply_q.pick.action == ActGroupPop),
      .apply_sent_i(apply_sent),
      .apply_charge_i(apply_charge),
      .apply_work_left_i(sub_apply_nonempty[apply_q.pick.tier]),
      .apply_keep_deficit_i(1'b0),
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
      .init_done_i(init_done_q),
      .pause_i(pause_i),
      .init_valid_i(init_valid && init_index_q < InitWidth'(NumSubscribers)),
      .init_child_i(init_index_q[SubWidth-1:0]),
      .park_valid_i      (phase_i && sub_apply_valid && apply_q.pick.action == ActServe
                          && apply_paused_only),
      .park_child_i(apply_q.pick.subscriber[SubWidth-1:0]),
      .park_port_i(apply_q.pick.port),
      .park_strict_i(apply_q.pick.tier == TierStrict),
      .park_classes_i(apply_backlog & apply_tier_classes & apply_pause),
      .query_child_i(op_q.subscriber[SubWidth-1:0]),
      .query_parked_o(op_parked),
      .query_listed_o(op_on_pause_list),
      .unpark_valid_i(!phase_i && op_valid_q && op_q.kind == OpActivation && !act_park),
      .activate_child_i(op_q.subscriber[SubWidth-1:0]),
      .unpark_tiers_i(act_unpark),
      .add_class_valid_i(!phase_i && op_valid_q && op_q.kind == OpActivation && act_park),
      .add_class_i(op_q.class_id),
      .drain_valid_o(drain_valid),
      .drain_port_o(drain_port),
      .drain_child_o(drain_child),
      .drain_take_i(take_drain),
      .drain_classes_o(drain_classes),
      .drain_taken_port_o(drain_taken_port),
      .drain_commit_i(!phase_i && op_valid_q && op_q.kind == OpDrain),
      .drain_unpark_i(drain_unpark)
  );

  // The group level needs no second entry, and the drain port also follows from the map.
  logic unused;
  assign unused = ^{control_i.enqueue_enable, shaper_port_i.cir_ok, map_raddr, group_port_index,
                    drain_port, drain_taken_port, group_ins_became_live, act_count,
                    group_unused_strict, group_unused_second_strict, group_unused_config,
                    group_unused_nonempty};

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

  a_activation_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) activation_valid_i |-> act_push_ready);

  a_one_table_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_i && table_ours |-> !table_pending_q);

  a_table_rsp_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sub_table_rsp && group_table_rsp));

  a_map_port_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !phase_i && op_valid_q && op_q.kind == OpDrain |-> drain_taken_port == op_port);
`endif

endmodule
