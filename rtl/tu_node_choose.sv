// Group and subscriber choice at S2 and S3 against the decisions in flight.
module tu_node_choose
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter  int unsigned NumGroups       = 512,
    parameter  int unsigned NumSubscribers  = 4096,
    localparam int unsigned GroupIndexWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1,
    localparam int unsigned SubWidth        = (NumSubscribers > 1) ? $clog2(NumSubscribers) : 1
) (
    // DECISIONS IN FLIGHT
    input logic  [FlightStages-1:0] flight_valid_i,
    input pick_t [FlightStages-1:0] flight_i,
    input logic  [FlightStages-1:0] flight_drained_i, // class response drained the tier

    // S2 GROUP
    input  logic                               s2_valid_i,
    input  port_t                              s2_port_i,
    input  tier_e                              s2_tier_i,
    input  logic                               group_nonempty_i,
    input  logic    [GroupIndexWidth-1:0]      group_head_i,
    input  logic                               group_head_live_i,
    input  logic                               group_head_positive_i,
    input  logic                               group_head_excess_i,
    input  margin_t                            group_head_margin_i,
    input  logic                               group_has_second_i,
    input  logic    [GroupIndexWidth-1:0]      group_second_i,
    input  logic                               group_second_live_i,
    input  logic                               group_second_positive_i,
    input  logic                               group_second_excess_i,
    input  margin_t                            group_second_margin_i,
    input  logic    [      NumGroups-1:0][2:0] sub_parent_nonempty_i,
    output logic                               s2_ok_o,
    output pick_t                              s2_pick_o,

    // S3 SUBSCRIBER
    input  pick_t                  s3_i,
    input  logic                   sub_nonempty_i,
    input  logic    [SubWidth-1:0] sub_head_i,
    input  logic                   sub_head_live_i,
    input  logic                   sub_head_positive_i,
    input  logic                   sub_head_strict_i,
    input  margin_t                sub_head_margin_i,
    input  logic                   sub_has_second_i,
    input  logic    [SubWidth-1:0] sub_second_i,
    input  logic                   sub_second_live_i,
    input  logic                   sub_second_positive_i,
    input  logic                   sub_second_strict_i,
    input  margin_t                sub_second_margin_i,
    output pick_t                  s3_pick_o
);

  function automatic logic same_bulk(tier_e a, tier_e b);
    return (a == TierStrict) == (b == TierStrict);
  endfunction

  // PICKS IN FLIGHT
  // Decisions picked through a node and not yet applied, for the margin rule. A group
  // counts them from S3 and a subscriber from S4.
  function automatic logic [2:0] group_in_flight(group_t group);
    logic [2:0] count;
    count = '0;
    for (int s = FlightS3; s <= FlightApply; s++) begin
      count += 3'(flight_valid_i[s] && flight_i[s].action == ActServe
                  && flight_i[s].group == group);
    end
    return count;
  endfunction

  function automatic logic [2:0] subscriber_in_flight(subscriber_t subscriber);
    logic [2:0] count;
    count = '0;
    for (int s = FlightS4; s <= FlightApply; s++) begin
      count += 3'(flight_valid_i[s] && flight_i[s].action == ActServe
                  && flight_i[s].subscriber == subscriber);
    end
    return count;
  endfunction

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

  // A margin taken at a wheel return is stale by the time the node reaches the head, so
  // when both entries are short the one with fewer picks in flight goes.
  function automatic logic margin_allows(logic [2:0] second_count, margin_t second_margin,
                                         logic [2:0] head_count);
    return second_count <= second_margin || second_count < head_count;
  endfunction

  // S2 GROUP
  // A head with a rotation or pop already in flight, or with more picks in flight than its
  // PIR margin, gives way to the second entry. So does a head with a subscriber pop in
  // flight, because until that pop is applied S3 sees the same stale subscriber and would
  // spend the slot popping it again.
  always_comb begin
    group_t head;
    group_t second;
    logic head_turning;
    logic head_short;
    logic head_popping;
    logic second_ready;
    logic [2:0] head_count;
    logic [2:0] second_count;
    logic excess;
    head = group_t'(group_head_i);
    second = group_t'(group_second_i);
    head_count = group_in_flight(head);
    second_count = group_in_flight(second);
    head_turning = group_turning(head, s2_tier_i);
    head_short = head_count > group_head_margin_i;
    head_popping = group_popping(head) && !group_popping(second);
    second_ready = group_has_second_i && group_second_live_i
        && (s2_tier_i == TierStrict || group_second_positive_i)
        && !group_turning(second, s2_tier_i) &&
        margin_allows(second_count, group_second_margin_i, head_count);
    s2_pick_o = '0;
    s2_pick_o.port = s2_port_i;
    s2_pick_o.port_tier = s2_tier_i;
    s2_pick_o.tier = s2_tier_i;
    s2_pick_o.group = head;
    s2_pick_o.action = ActServe;
    excess = group_head_excess_i;
    s2_ok_o = s2_valid_i && group_nonempty_i;
    if ((head_turning || head_short || head_popping) && second_ready) begin
      s2_pick_o.group = second;
      excess = group_second_excess_i;
    end else if (!group_head_live_i) begin
      s2_pick_o.action = ActGroupPop;
    end else if (s2_tier_i != TierStrict && !group_head_positive_i) begin
      s2_pick_o.action = ActGroupRotate;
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
    logic head_ready;
    logic head_busy;
    logic second_ready;
    logic [2:0] head_count;
    logic [2:0] second_count;
    head = subscriber_t'(sub_head_i);
    second = subscriber_t'(sub_second_i);
    head_count = subscriber_in_flight(head);
    second_count = subscriber_in_flight(second);
    head_busy = draining(head, s3_i.tier) || subscriber_turning(head, s3_i.tier) ||
        head_count > sub_head_margin_i;
    head_ready = sub_head_live_i && !head_busy && (s3_i.tier == TierStrict || sub_head_positive_i);
    second_ready = sub_has_second_i && sub_second_live_i
        && (s3_i.tier == TierStrict || sub_second_positive_i)
        && !draining(second, s3_i.tier) && !subscriber_turning(second, s3_i.tier) &&
        margin_allows(second_count, sub_second_margin_i, head_count);
    s3_pick_o = s3_i;
    s3_pick_o.subscriber = head;
    s3_pick_o.node_strict = sub_head_strict_i;
    if (s3_i.action == ActServe) begin
      if (!sub_nonempty_i) begin
        s3_pick_o.action = ActGroupPop;
      end else if (!head_ready && head_busy && second_ready) begin
        s3_pick_o.subscriber  = second;
        s3_pick_o.node_strict = sub_second_strict_i;
      end else if (!sub_head_live_i) begin
        s3_pick_o.action = ActSubPop;
      end else if (s3_i.tier != TierStrict && !sub_head_positive_i) begin
        s3_pick_o.action = ActSubRotate;
      end
    end
  end

endmodule
