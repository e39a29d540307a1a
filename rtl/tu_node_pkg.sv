// Decision types shared by the node scheduler's modules.
package tu_node_pkg;
  import tu_pkg::*;

  typedef enum logic [2:0] {
    ActServe       = 3'd0,
    ActSubRotate   = 3'd1,
    ActSubPop      = 3'd2,
    ActGroupRotate = 3'd3,
    ActGroupPop    = 3'd4
  } action_e;

  typedef struct packed {
    port_t       port;
    tier_e       port_tier;    // list of the port the group was taken from
    tier_e       tier;         // list of the group the subscriber is taken from
    group_t      group;
    subscriber_t subscriber;
    action_e     action;
    logic        second;       // the child was the second entry at the pick
    logic        node_strict;
    logic        sole;         // S3 served the head of a list without a second entry
    logic        last;         // and that pick was a last packet by its bound
    logic        fallback;     // S2 took the port's excess head in place of its committed head
  } pick_t;

  // Decisions past S2, oldest last
  localparam int unsigned FlightS3 = 0;
  localparam int unsigned FlightS4 = 1;
  localparam int unsigned FlightS5 = 2;
  localparam int unsigned FlightS6 = 3;
  localparam int unsigned FlightApply = 4;
  localparam int unsigned FlightStages = 5;

  // Bound arithmetic at the picks: a bound less up to five maximum packets in flight.
  localparam int unsigned ChargeWidth = 18;

  typedef logic [ChargeWidth-1:0] charge_t;

  // Nodes the early view of a pick takes its head and second entry from: the head and
  // second of the list read and of the deferred write's lists, the deferred child, the
  // insertion child and the next entry of every pop in flight.
  function automatic int unsigned early_nodes(int unsigned pop_stages);
    return pop_stages + 6;
  endfunction

  localparam int unsigned GroupEarlyNodes = early_nodes(FlightApply - FlightS3 + 1);
  localparam int unsigned SubEarlyNodes = early_nodes(FlightApply - FlightS4 + 1);

  // The initialization sweep visits every subscriber, group and port number, so that each
  // list engine clears both its child entries and its parents' list words.
  function automatic int unsigned init_entries(int unsigned subscribers, int unsigned groups,
                                               int unsigned ports);
    int unsigned entries;
    entries = subscribers;
    if (groups > entries) entries = groups;
    if (ports > entries) entries = ports;
    return entries;
  endfunction

  // Copy of a subscriber's strict bit and class mask read when an activation arrives
  localparam int unsigned StrictCopyWidth = ClassSlots + 1;  // strict bit, then the class mask

  // Pop made by the pick of one level
  typedef struct packed {
    logic pop;   // the pick pops the head of its list
    logic held;  // the head is the served child, otherwise a stale one
  } pick_pop_t;

  // LISTS
  // Child numbers of both levels are kept at subscriber width.
  typedef logic [SubscriberWidth-1:0] node_t;

  localparam int unsigned DeficitWidth = NodeQuantumWidth + 4;

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef struct packed {
    logic  nonempty;
    logic  has_second;
    node_t head;
    node_t second;
    node_t tail;
  } list_t;

  typedef list_t [2:0] lists_t;  // the three lists of one parent

  typedef struct packed {
    logic [2:0] entry;
    logic [2:0] listed;
    logic       excess;
    logic       positive;  // deficit above zero
    logic       strict;
    bound_t     bound;
    logic       wheel;
  } flags_t;

  localparam int unsigned WheelBit = 0;

  // Pop of a pick, carried to the list apply of its decision.
  typedef struct packed {
    logic  pop;
    logic  held;
    logic  included;     // a list write has merged it
    node_t parent;
    tier_e tier;
    node_t node;         // head popped
    node_t next;         // entry behind the second at the pick
    logic  had_second;   // the pick's view had a second entry
    logic  second_tail;  // and it was the tail
  } record_t;

  // Pops in flight of one level, the oldest last, at most from S3 to the list apply.
  localparam int unsigned MaxPopStages = FlightApply - FlightS3 + 1;

  typedef record_t [MaxPopStages-1:0] records_t;

  function automatic list_t list_append(list_t list, node_t child);
    list_t result = list;
    if (!list.nonempty) begin
      result.nonempty = 1'b1;
      result.has_second = 1'b0;
      result.head = child;
      result.second = child;
      result.tail = child;
    end else begin
      if (!list.has_second) begin
        result.has_second = 1'b1;
        result.second = child;
      end
      result.tail = child;
    end
    return result;
  endfunction

  function automatic list_t list_push(list_t list, node_t child);
    list_t result = list;
    result.head = child;
    result.second = list.head;
    result.has_second = list.nonempty;
    if (!list.nonempty) begin
      result.nonempty = 1'b1;
      result.tail = child;
    end
    return result;
  endfunction

  function automatic list_t list_pop(list_t list, node_t next);
    list_t result = list;
    if (!list.has_second) begin
      result.nonempty = 1'b0;
    end else begin
      result.head = list.second;
      if (list.second == list.tail) begin
        result.has_second = 1'b0;
      end else begin
        result.second = next;
      end
    end
    return result;
  endfunction

  // Pops of the records on one list that no list write has merged yet, oldest first. Each
  // such record pops its own node from the head of the list its pick saw, so the records
  // are never compared with the list. Which of them pop, and how the list ends after the
  // youngest pop, are known from the records alone.
  typedef struct packed {
    logic                    any;              // a record pops the list
    logic                    several;          // two or more do
    logic [MaxPopStages-1:0] youngest;         // one-hot
    logic [MaxPopStages-1:0] second_youngest;  // one-hot
    logic                    nonempty;         // after the pops, when any
    logic                    has_second;
  } pops_t;

  function automatic pops_t pop_plan(records_t records, node_t parent, tier_e tier,
                                     logic [MaxPopStages-1:0] skip);
    pops_t plan;
    logic [MaxPopStages-1:0] on;
    logic none_younger;
    logic one_younger;
    plan = '0;
    none_younger = 1'b1;
    one_younger = 1'b0;
    for (int i = 0; i < MaxPopStages; i++) begin
      on[i] = records[i].pop && records[i].parent == parent && records[i].tier == tier &&
          !records[i].included && !skip[i];
      plan.youngest[i] = on[i] && none_younger;
      plan.second_youngest[i] = on[i] && one_younger;
      one_younger = on[i] ? none_younger : one_younger;
      none_younger = none_younger && !on[i];
    end
    plan.any = |on;
    plan.several = |plan.second_youngest;
    for (int i = 0; i < MaxPopStages; i++) begin
      plan.nonempty |= plan.youngest[i] && records[i].had_second;
      plan.has_second |= plan.youngest[i] && records[i].had_second && !records[i].second_tail;
    end
    return plan;
  endfunction

  // The list after its pops. An emptied list keeps the fields that single pops in turn leave.
  function automatic list_t list_after(list_t list, pops_t plan, records_t records);
    list_t result;
    node_t head;
    node_t last_next;
    node_t second_youngest_next;
    last_next = '0;
    second_youngest_next = '0;
    for (int i = 0; i < MaxPopStages; i++) begin
      last_next |= plan.youngest[i] ? records[i].next : '0;
      second_youngest_next |= plan.second_youngest[i] ? records[i].next : '0;
    end
    head   = plan.several ? second_youngest_next : list.second;
    result = list;
    if (plan.any) begin
      result.nonempty   = plan.nonempty;
      result.has_second = plan.has_second;
      if (plan.nonempty) begin
        result.head   = head;
        result.second = plan.has_second ? last_next : head;
      end else if (plan.several) begin
        result.head   = list.tail;
        result.second = list.tail;
      end
    end
    return result;
  endfunction

  function automatic list_t merge_pops(list_t list, records_t records, node_t parent, tier_e tier,
                                       logic [MaxPopStages-1:0] skip);
    return list_after(list, pop_plan(records, parent, tier, skip), records);
  endfunction

  // Lists a child serves in. A group keeps the tiers of its subscribers' work, and while
  // its own CIR is spent its committed work is served from its port's excess list.
  function automatic logic [2:0] serving_tiers(logic [2:0] listed, logic excess, bit shared_bulk);
    logic [2:0] result;
    result = listed;
    if (!shared_bulk) begin
      result[TierCommitted] = listed[TierCommitted] && !excess;
      result[TierExcess] = listed[TierExcess] || (listed[TierCommitted] && excess);
    end
    return result;
  endfunction

  // A child is live in a list while it has an entry there, serves there and is off the wheel.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic node_live(flags_t flags, tier_e tier, bit shared_bulk);
    logic [2:0] lists;
    lists = serving_tiers(flags.listed, flags.excess, shared_bulk);
    return flags.entry[tier] && lists[tier] && !flags.wheel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A positive bucket below one byte still counts as positive.
  function automatic bound_t bound_floor(bound_t bound);
    return bound == '0 ? bound_t'(1) : bound;
  endfunction

endpackage
