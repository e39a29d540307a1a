// Group and subscriber choice at S2 and S3 by bound, against the decisions in flight.
module tu_node_choose
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter  int unsigned NumGroups       = 512,
    parameter  int unsigned NumSubscribers  = 4096,
    localparam int unsigned GroupIndexWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1,
    localparam int unsigned SubWidth        = (NumSubscribers > 1) ? $clog2(NumSubscribers) : 1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      phase_i,
    input overhead_t overhead_i,

    // DECISIONS IN FLIGHT
    input logic    [FlightStages-1:0] flight_valid_i,
    input pick_t   [FlightStages-1:0] flight_i,
    input logic    [FlightStages-1:0] flight_drained_i,  // class response drained the tier
    input charge_t [FlightStages-1:0] flight_charge_i,   // bytes each decision takes off a bound
    input logic                       apply_spends_i,    // the list apply spends its subscriber

    // S2 GROUP
    input  logic                                 s2_valid_i,
    input  port_t                                s2_port_i,
    input  tier_e                                s2_tier_i,
    input  logic      [GroupIndexWidth-1:0]      group_early_head_i,     // phase 0
    input  logic      [GroupIndexWidth-1:0]      group_early_second_i,
    input  logic      [GroupEarlyNodes-1:0][GroupIndexWidth-1:0] group_early_nodes_i,
    input  logic                                 group_nonempty_i,
    input  logic      [GroupIndexWidth-1:0]      group_head_i,
    input  logic                                 group_head_live_i,
    input  flags_t                               group_head_flags_i,
    input  logic                                 group_has_second_i,
    input  logic      [GroupIndexWidth-1:0]      group_second_i,
    input  logic                                 group_second_live_i,
    input  flags_t                               group_second_flags_i,
    input  logic                                 group_pop_allowed_i,
    input  logic                                 group_clear_room_i,
    input  logic      [      NumGroups-1:0][2:0] sub_parent_nonempty_i,
    output logic                                 s2_ok_o,
    output pick_t                                s2_pick_o,
    output pick_pop_t                            s2_pop_o,

    // S3 SUBSCRIBER
    input  pick_t                    s3_i,
    input  logic      [SubWidth-1:0] sub_early_head_i,      // phase 0
    input  logic      [SubWidth-1:0] sub_early_second_i,
    input  logic      [SubEarlyNodes-1:0][SubWidth-1:0] sub_early_nodes_i,
    input  logic                     sub_nonempty_i,
    input  logic      [SubWidth-1:0] sub_head_i,
    input  logic                     sub_head_live_i,
    input  flags_t                   sub_head_flags_i,
    input  logic                     sub_has_second_i,
    input  logic      [SubWidth-1:0] sub_second_i,
    input  logic                     sub_second_live_i,
    input  flags_t                   sub_second_flags_i,
    input  logic                     sub_pop_allowed_i,
    input  logic                     sub_clear_room_i,
    input  logic                     sub_held_in_flight_i,
    output logic                     s3_ok_o,
    output pick_t                    s3_pick_o,
    output pick_pop_t                s3_pop_o,
    output logic                     s3_emptied_o           // held pop of the group's last work
);

  function automatic logic same_bulk(tier_e a, tier_e b);
    return (a == TierStrict) == (b == TierStrict);
  endfunction

  // CHARGES IN FLIGHT
  // A group is charged from S3 and a subscriber from S4. The sums for the head and the
  // second entry are formed in phase 0 from the early view and registered, so phase 1 has
  // only the compares with the bounds read from the flag RAMs.
  function automatic charge_t group_charge(group_t group);
    charge_t sum;
    sum = '0;
    for (int s = FlightS3; s <= FlightApply; s++) begin
      if (flight_valid_i[s] && flight_i[s].group == group) begin
        sum += flight_charge_i[s];
      end
    end
    return sum;
  endfunction

  function automatic charge_t subscriber_charge(subscriber_t subscriber);
    charge_t sum;
    sum = '0;
    for (int s = FlightS4; s <= FlightApply; s++) begin
      if (flight_valid_i[s] && flight_i[s].subscriber == subscriber) begin
        sum += flight_charge_i[s];
      end
    end
    return sum;
  endfunction

  charge_t min_charge;
  charge_t group_head_charge_q;
  charge_t group_second_charge_q;
  charge_t sub_head_charge_q;
  charge_t sub_second_charge_q;

  assign min_charge = charge_t'(ChargeWidth'(64) + ChargeWidth'(signed'(overhead_i)));

  // The early view comes late in phase 0 from the list's merges, so the sums are formed
  // for every node it can take its head and second from, and the view only selects by
  // node number. Equal nodes have equal sums, so a view that matches several of them
  // still selects one value.
  charge_t [GroupEarlyNodes-1:0] group_node_charge;
  logic [GroupEarlyNodes-1:0] group_head_found;
  logic [GroupEarlyNodes-1:0] group_second_found;
  charge_t group_head_charge;
  charge_t group_second_charge;
  charge_t [SubEarlyNodes-1:0] sub_node_charge;
  logic [SubEarlyNodes-1:0] sub_head_found;
  logic [SubEarlyNodes-1:0] sub_second_found;
  charge_t sub_head_charge;
  charge_t sub_second_charge;

  always_comb begin
    group_head_charge = '0;
    group_second_charge = '0;
    for (int n = 0; n < GroupEarlyNodes; n++) begin
      group_node_charge[n] = group_charge(group_t'(group_early_nodes_i[n]));
      group_head_found[n] = group_early_nodes_i[n] == group_early_head_i;
      group_second_found[n] = group_early_nodes_i[n] == group_early_second_i;
      group_head_charge |= group_head_found[n] ? group_node_charge[n] : '0;
      group_second_charge |= group_second_found[n] ? group_node_charge[n] : '0;
    end
  end

  always_comb begin
    sub_head_charge = '0;
    sub_second_charge = '0;
    for (int n = 0; n < SubEarlyNodes; n++) begin
      sub_node_charge[n] = subscriber_charge(subscriber_t'(sub_early_nodes_i[n]));
      sub_head_found[n] = sub_early_nodes_i[n] == sub_early_head_i;
      sub_second_found[n] = sub_early_nodes_i[n] == sub_early_second_i;
      sub_head_charge |= sub_head_found[n] ? sub_node_charge[n] : '0;
      sub_second_charge |= sub_second_found[n] ? sub_node_charge[n] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_head_charge_q <= '0;
      group_second_charge_q <= '0;
      sub_head_charge_q <= '0;
      sub_second_charge_q <= '0;
    end else if (!phase_i) begin
      group_head_charge_q <= group_head_charge;
      group_second_charge_q <= group_second_charge;
      sub_head_charge_q <= sub_head_charge;
      sub_second_charge_q <= sub_second_charge;
    end
  end

  function automatic logic bound_ready(bound_t bound, charge_t charge);
    return charge_t'(bound) > charge;
  endfunction

  function automatic logic bound_last(bound_t bound, charge_t charge);
    return charge_t'(bound) <= charge + min_charge;
  endfunction

  // A node's last packet before the wheel goes to its strict work, so a bulk pick passes
  // over a node with a live strict entry when the packet would be its last. The flag word
  // is read only in the fields named here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bulk_ready(flags_t flags, charge_t charge, tier_e tier);
    return bound_ready(flags.bound, charge) &&
        (tier == TierStrict || !(flags.entry[TierStrict] && flags.listed[TierStrict] &&
                                 !flags.wheel && bound_last(flags.bound, charge)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ROTATIONS AND POPS IN FLIGHT
  function automatic logic group_turning(group_t group, tier_e tier);
    logic hit;
    hit = 1'b0;
    for (int s = FlightS3; s <= FlightApply; s++) begin
      hit |= flight_valid_i[s] && flight_i[s].group == group && flight_i[s].port_tier == tier
          && (flight_i[s].action == ActGroupRotate || flight_i[s].action == ActGroupPop);
    end
    return hit;
  endfunction

  function automatic logic subscriber_turning(subscriber_t subscriber, tier_e tier);
    logic hit;
    hit = 1'b0;
    for (int s = FlightS4; s <= FlightApply; s++) begin
      hit |= flight_valid_i[s] && flight_i[s].subscriber == subscriber && flight_i[s].tier == tier
          && (flight_i[s].action == ActSubRotate || flight_i[s].action == ActSubPop);
    end
    return hit;
  endfunction

  // Subscriber pops through a group, from S4 on.
  function automatic logic group_popping(group_t group);
    logic hit;
    hit = 1'b0;
    for (int s = FlightS4; s <= FlightApply; s++) begin
      hit |= flight_valid_i[s] && flight_i[s].group == group && flight_i[s].action == ActSubPop;
    end
    return hit;
  endfunction

  // A subscriber spent by the list apply of this slot may be the last work of its group,
  // and S3 would then find the group empty.
  function automatic logic group_spending(group_t group, tier_e tier);
    return flight_valid_i[FlightApply] && apply_spends_i && flight_i[FlightApply].group == group
        && flight_i[FlightApply].port_tier == tier;
  endfunction

  // A class response that drained the tier, from S5 on.
  function automatic logic draining(subscriber_t subscriber, tier_e tier);
    logic hit;
    hit = 1'b0;
    for (int s = FlightS5; s <= FlightApply; s++) begin
      hit |= flight_valid_i[s] && flight_drained_i[s] && flight_i[s].subscriber == subscriber
          && same_bulk(flight_i[s].tier, tier);
    end
    return hit;
  endfunction

  // GROUP WITHOUT A READY SUBSCRIBER
  // When S3 finds no ready subscriber in a group, the group's next picks have decisions in
  // flight until their list applies, so S2 prefers the second group for as many slots.
  localparam int unsigned WaitSlots = FlightApply - FlightS3;

  logic waiting_q;
  group_t waiting_group_q;
  logic [$clog2(WaitSlots+1)-1:0] waiting_count_q;
  logic s3_found_none;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_group_q <= '0;
      waiting_count_q <= '0;
    end else if (phase_i) begin
      if (s3_found_none) begin
        waiting_q <= 1'b1;
        waiting_group_q <= s3_i.group;
        waiting_count_q <= $bits(waiting_count_q)'(WaitSlots);
      end else if (waiting_count_q != 0) begin
        waiting_count_q <= waiting_count_q - 1'b1;
      end else begin
        waiting_q <= 1'b0;
      end
    end
  end

  // A head group that S3 serves from a list of one entry is likely to have no work left,
  // and a late pop at S3 hides it only from the picks after this one.
  logic head_thin_in_s3;

  assign head_thin_in_s3 = flight_valid_i[FlightS3] && flight_i[FlightS3].action == ActServe
      && flight_i[FlightS3].group == group_t'(group_head_i)
      && flight_i[FlightS3].port_tier == s2_tier_i && !sub_has_second_i;

  // S2 GROUP
  // A head with a subscriber pop in flight gives way to a ready second group, because
  // until that pop is applied S3 sees the same stale subscriber and would spend the slot
  // popping it again.
  always_comb begin
    group_t head;
    group_t second;
    logic   bulk;
    logic   head_usable;
    logic   head_turning;
    logic   second_ready;
    logic   prefer_second;
    logic   excess;
    head = group_t'(group_head_i);
    second = group_t'(group_second_i);
    bulk = s2_tier_i != TierStrict;
    head_turning = group_turning(head, s2_tier_i);
    head_usable = group_head_live_i && !head_turning;
    second_ready = group_has_second_i && group_second_live_i && !group_turning(second, s2_tier_i) &&
        bulk_ready(group_second_flags_i, group_second_charge_q, s2_tier_i) &&
        (!bulk || group_second_flags_i.positive);
    prefer_second = ((group_popping(head) && !group_popping(second)) ||
                     group_spending(head, s2_tier_i) || (waiting_q && waiting_group_q == head) ||
                     head_thin_in_s3) && second_ready;
    s2_pick_o = '0;
    s2_pick_o.port = s2_port_i;
    s2_pick_o.port_tier = s2_tier_i;
    s2_pick_o.tier = s2_tier_i;
    s2_pick_o.group = head;
    s2_pick_o.action = ActServe;
    s2_pop_o = '0;
    s2_ok_o = s2_valid_i && group_nonempty_i;
    excess = group_head_flags_i.excess;
    if (head_usable && !prefer_second && bulk && !group_head_flags_i.positive) begin
      s2_pick_o.action = ActGroupRotate;
    end else if (head_usable && !prefer_second && bulk_ready(
            group_head_flags_i, group_head_charge_q, s2_tier_i
        )) begin
      s2_pop_o.pop = bound_last(group_head_flags_i.bound, group_head_charge_q) &&
          group_pop_allowed_i;
      s2_pop_o.held = 1'b1;
    end else if (second_ready) begin
      s2_pick_o.group = second;
      s2_pick_o.second = 1'b1;
      excess = group_second_flags_i.excess;
      s2_pop_o.pop = !group_head_live_i && !head_turning && group_pop_allowed_i
          && group_clear_room_i;
    end else if (!group_head_live_i && !head_turning) begin
      s2_pick_o.action = ActGroupPop;
    end else if (bulk && group_has_second_i && group_second_live_i && !group_turning(
            second, s2_tier_i
        ) && !group_second_flags_i.positive &&
            (head_turning || (head_usable && group_head_flags_i.positive))) begin
      // Behind a head in rotation, the second entry's rotation is applied once it is the
      // head. Behind a head that waits for its bucket, it takes its quantum in place.
      s2_pick_o.group  = second;
      s2_pick_o.second = !head_turning;
      s2_pick_o.action = ActGroupRotate;
    end else if (group_head_live_i && (!bulk || group_head_flags_i.positive) && bulk_ready(
            group_head_flags_i, group_head_charge_q, s2_tier_i
        )) begin
      // A head whose rotation is in flight is still served when nothing else is ready.
    end else begin
      s2_ok_o = 1'b0;
    end
    if (!s2_ok_o) begin
      s2_pop_o = '0;
    end
    // A group taken from the excess list for its own spent CIR serves its committed
    // subscribers first.
    if (s2_tier_i == TierExcess && excess
        && sub_parent_nonempty_i[s2_pick_o.group[GroupIndexWidth-1:0]][TierCommitted]) begin
      s2_pick_o.tier = TierCommitted;
    end
  end

  // S3 SUBSCRIBER
  // A head whose tier is being drained by a decision in flight also gives way.
  always_comb begin
    subscriber_t head;
    subscriber_t second;
    logic bulk;
    logic head_turning;
    logic head_usable;
    logic second_ready;
    head = subscriber_t'(sub_head_i);
    second = subscriber_t'(sub_second_i);
    bulk = s3_i.tier != TierStrict;
    head_turning = subscriber_turning(head, s3_i.tier);
    head_usable = sub_head_live_i && !head_turning && !draining(head, s3_i.tier);
    second_ready = sub_has_second_i && sub_second_live_i && !draining(second, s3_i.tier) &&
        !subscriber_turning(second, s3_i.tier) &&
        bulk_ready(sub_second_flags_i, sub_second_charge_q, s3_i.tier) &&
        (!bulk || sub_second_flags_i.positive);
    s3_pick_o = s3_i;
    s3_pick_o.subscriber = head;
    s3_pick_o.node_strict = sub_head_flags_i.strict;
    s3_pop_o = '0;
    s3_ok_o = 1'b1;
    if (s3_i.action == ActServe) begin
      s3_pick_o.second = 1'b0;
      if (!sub_nonempty_i) begin
        // A held subscriber still counts as work of the group.
        if (sub_held_in_flight_i) begin
          s3_ok_o = 1'b0;
        end else begin
          s3_pick_o.action = ActGroupPop;
        end
      end else if (head_usable && bulk && !sub_head_flags_i.positive) begin
        s3_pick_o.action = ActSubRotate;
      end else if (head_usable && bulk_ready(sub_head_flags_i, sub_head_charge_q, s3_i.tier)) begin
        s3_pop_o.pop  = bound_last(sub_head_flags_i.bound, sub_head_charge_q) && sub_pop_allowed_i;
        s3_pop_o.held = 1'b1;
      end else if (second_ready) begin
        s3_pick_o.subscriber = second;
        s3_pick_o.second = 1'b1;
        s3_pick_o.node_strict = sub_second_flags_i.strict;
        s3_pop_o.pop = !sub_head_live_i && !head_turning && sub_pop_allowed_i && sub_clear_room_i;
      end else if (!sub_head_live_i && !head_turning) begin
        s3_pick_o.action = ActSubPop;
      end else if (bulk && sub_has_second_i && sub_second_live_i && !subscriber_turning(
              second, s3_i.tier
          ) && !draining(
              second, s3_i.tier
          ) && !sub_second_flags_i.positive &&
              (head_turning || (head_usable && sub_head_flags_i.positive))) begin
        // Behind a head in rotation, the second entry's rotation is applied once it is the
        // head. Behind a head that waits for its bucket, it takes its quantum in place.
        s3_pick_o.subscriber = second;
        s3_pick_o.second = !head_turning;
        s3_pick_o.action = ActSubRotate;
      end else if (sub_head_live_i && !draining(
              head, s3_i.tier
          ) && (!bulk || sub_head_flags_i.positive) && bulk_ready(
              sub_head_flags_i, sub_head_charge_q, s3_i.tier
          )) begin
        // A head whose rotation is in flight is still served when nothing else is ready.
      end else begin
        s3_ok_o = 1'b0;
      end
    end
    if (!s3_ok_o) begin
      s3_pop_o = '0;
    end
  end

  // A held pop of the only subscriber listed leaves the group without work in that tier.
  assign s3_emptied_o = s3_ok_o && s3_i.action == ActServe && s3_pop_o.pop && s3_pop_o.held
      && !sub_has_second_i && s3_i.tier == s3_i.port_tier;

  assign s3_found_none = flight_valid_i[FlightS3] && !s3_ok_o && s3_i.action == ActServe;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // The early head and second are always among the nodes summed, and their sums match a
  // sum formed directly from the view.
  a_group_early_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !phase_i |-> |group_head_found && |group_second_found
      && group_head_charge == group_charge(group_t'(group_early_head_i))
      && group_second_charge == group_charge(group_t'(group_early_second_i)));

  a_sub_early_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !phase_i |-> |sub_head_found && |sub_second_found
      && sub_head_charge == subscriber_charge(subscriber_t'(sub_early_head_i))
      && sub_second_charge == subscriber_charge(subscriber_t'(sub_early_second_i)));
`endif

endmodule
