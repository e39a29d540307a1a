// Strict, committed and excess child lists of one scheduling level, with node DRR state.
module tu_node_list
  import tu_pkg::*;
#(
    parameter int unsigned NumParents = 512,
    parameter int unsigned NumChildren = 4096,
    parameter int unsigned ConfigWidth = NodeQuantumWidth + 1,
    parameter logic [ConfigWidth-1:0] ConfigReset = '0,
    parameter bit SharedBulk = 1'b1,  // committed and excess listings exclude each other
    parameter bit ResumeAtHead = 1'b1,  // a wheel return or tier move may resume at the head
    parameter logic [MarginWidth-1:0] MarginReset = '1,
    parameter int unsigned MaxPacketBytes = 9216,
    localparam int unsigned ParentWidth = (NumParents > 1) ? $clog2(NumParents) : 1,
    localparam int unsigned ChildWidth = (NumChildren > 1) ? $clog2(NumChildren) : 1,
    localparam int unsigned DeficitWidth = NodeQuantumWidth + 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic init_done_i,

    // INITIALIZATION
    input logic                  init_valid_i,
    input logic [ChildWidth-1:0] init_child_i,

    // PICK
    input  logic    [ParentWidth-1:0]      pick_read_parent_i,      // phase 1 of the slot before
    input  logic    [ParentWidth-1:0]      pick_parent_i,
    input  tier_e                          pick_tier_i,
    output logic                           pick_nonempty_o,
    output logic    [ ChildWidth-1:0]      pick_head_o,
    output logic                           pick_head_live_o,
    output logic                           pick_head_positive_o,
    output logic                           pick_head_strict_o,
    output logic                           pick_has_second_o,
    output logic    [ ChildWidth-1:0]      pick_second_o,
    output logic                           pick_second_live_o,
    output logic                           pick_second_positive_o,
    output logic                           pick_second_strict_o,
    output margin_t                        pick_head_margin_o,
    output margin_t                        pick_second_margin_o,
    output logic                           pick_head_excess_o,
    output logic                           pick_second_excess_o,
    output logic    [ NumParents-1:0][2:0] parent_nonempty_o,

    // INSERTION
    input  logic                      ins_read_i,          // phase 1
    input  logic    [ ChildWidth-1:0] ins_child_i,
    output logic    [ConfigWidth-1:0] ins_config_o,        // next phase 0
    output logic                      ins_busy_o,
    input  logic                      ins_commit_i,        // phase 0
    input  logic    [ParentWidth-1:0] ins_parent_i,
    input  logic    [            2:0] ins_set_listed_i,
    input  logic                      ins_set_bulk_i,
    input  logic                      ins_to_excess_i,
    input  logic                      ins_to_committed_i,
    input  logic                      ins_wheel_set_i,
    input  logic                      ins_wheel_clear_i,
    input  logic                      ins_margin_we_i,
    input  margin_t                   ins_margin_i,
    input  logic                      ins_config_we_i,
    input  logic    [ConfigWidth-1:0] ins_config_data_i,
    input  logic    [ConfigWidth-1:0] ins_config_mask_i,
    output logic    [            2:0] ins_became_live_o,

    // APPLY
    input logic apply_read_valid_i,  // phase 1 of the slot before
    input logic [ParentWidth-1:0] apply_read_parent_i,
    input logic apply_valid_i,  // read in phase 0, commit in phase 1
    input logic [ChildWidth-1:0] apply_child_i,
    input logic [ParentWidth-1:0] apply_parent_i,
    input tier_e apply_tier_i,
    input logic apply_rotate_i,
    input logic apply_pop_i,
    input logic apply_sent_i,
    input logic signed [DeficitWidth-1:0] apply_charge_i,
    input logic [2:0] apply_work_i,  // phase 1, per tier of this level's children
    input logic apply_keep_deficit_i,
    input margin_t apply_margin_i,
    output logic [ConfigWidth-1:0] apply_config_o,  // phase 1
    output logic [2:0] apply_parent_nonempty_o,

    // SQUASH FOR PIR
    input logic                  wheel_set_i,   // phase 1
    input logic [ChildWidth-1:0] wheel_child_i
);

  typedef logic [ChildWidth-1:0] child_t;
  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef struct packed {
    logic   nonempty;
    logic   has_second;
    child_t head;
    child_t second;
    child_t tail;
  } list_t;

  localparam int unsigned StrictBit = NodeQuantumWidth;
  localparam deficit_t DeficitFloor = -deficit_t'(6 * (MaxPacketBytes + 128));

  // LIST OPERATIONS
  function automatic list_t list_append(list_t list, child_t child);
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

  function automatic list_t list_push(list_t list, child_t child);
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

  function automatic list_t list_pop(list_t list, child_t next);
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

  function automatic deficit_t quantum_of(logic [NodeQuantumWidth-1:0] quantum);
    return deficit_t'({1'b0, quantum});
  endfunction

  // Per-child state kept in RAM
  typedef struct packed {
    logic [2:0] entry;
    logic [2:0] listed;
    logic       excess;
    logic       positive;  // deficit above zero
    logic       strict;
    margin_t    margin;
    logic       wheel;
  } flags_t;

  localparam flags_t FlagsReset = '{
      entry: '0,
      listed: '0,
      excess: 1'b0,
      positive: 1'b0,
      strict: ConfigReset[StrictBit],
      margin: MarginReset,
      wheel: 1'b0
  };

  typedef list_t [2:0] lists_t;  // the three lists of one parent
  typedef logic [ParentWidth-1:0] parent_t;

  // STATE
  logic   [2:0] nonempty_q  [NumParents];  // summary for the parent's own parent
  child_t       ins_child_q;

  // Lists a child serves in. A group keeps the tiers of its subscribers' work, and while
  // its own CIR is spent its committed work is served from its port's excess list.
  function automatic logic [2:0] serving(logic [2:0] listed, logic excess);
    logic [2:0] result;
    result = listed;
    if (!SharedBulk) begin
      result[TierCommitted] = listed[TierCommitted] && !excess;
      result[TierExcess] = listed[TierExcess] || (listed[TierCommitted] && excess);
    end
    return result;
  endfunction

  function automatic logic live(logic [2:0] entry, logic [2:0] listed, logic excess, logic wheel,
                                tier_e tier);
    logic [2:0] lists;
    lists = serving(listed, excess);
    return entry[tier] && lists[tier] && !wheel;
  endfunction

  // FLAG RAMS
  // Three copies give the reads of a slot: the pick's head (phase 0) and the insertion
  // child (phase 1) on the first, the pick's second entry (phase 0) and the committed
  // head for a push (phase 1) on the second, and the apply child (phase 0) and the excess
  // head for a push (phase 1) on the third. Every write is a whole entry, the insertion
  // in phase 0 and the apply in phase 1.
  logic   [2:0] flags_re;
  child_t [2:0] flags_raddr;
  flags_t [2:0] flags_rdata;
  logic         flags_we;
  child_t       flags_waddr;
  flags_t       flags_wdata;

  tu_node_flags #(
      .NumChildren(NumChildren),
      .Width($bits(flags_t)),
      .WheelBit(0)
  ) u_flags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_i(init_done_i),
      .re_i(flags_re),
      .raddr_i(flags_raddr),
      .rdata_o(flags_rdata),
      .we_i(flags_we),
      .waddr_i(flags_waddr),
      .wdata_i(flags_wdata),
      .wheel_set_i(wheel_set_i),
      .wheel_child_i(wheel_child_i),
      .commit_i(!phase_i && ins_commit_i),
      .commit_child_i(ins_child_q)
  );

  // LIST RAMS
  // Two copies with the same writes. The first is read in phase 1 for the next pick and in
  // phase 0 for an insertion, and the second in phase 1 for the next apply. The apply
  // writes its list in phase 1. An insertion updates its flags in phase 0, when its parent
  // is first known, and links the child into the list in the next phase 0 (its deferred
  // write), so the list lags the flags by one slot. Every reader merges the writes that
  // land after its read.
  logic    [1:0] list_re;
  parent_t [1:0] list_raddr;
  lists_t  [1:0] list_rdata;
  logic          list_we;
  parent_t       list_waddr;
  lists_t        list_wdata;
  lists_t        list_wmask;

  for (genvar copy = 0; copy < 2; copy++) begin : gen_lists
    tu_node_ram #(
        .Depth(NumParents),
        .Width($bits(lists_t))
    ) u_list_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (list_re[copy]),
        .raddr_i(list_raddr[copy]),
        .rdata_o(list_rdata[copy]),
        .we_i   (list_we),
        .waddr_i(list_waddr),
        .wdata_i(list_wdata),
        .wmask_i(list_wmask)
    );
  end

  // DEFERRED INSERTION
  logic          deferred_q;
  parent_t       deferred_parent_q;
  child_t        deferred_child_q;
  logic    [2:0] deferred_link_q;
  logic    [2:0] deferred_front_q;  // resuming, pushed if the head allows
  lists_t        deferred_lists_q;  // the parent's lists before the link
  lists_t        deferred_new;
  logic    [2:0] deferred_push;
  child_t  [2:0] front_head_q;  // head whose flags were read for a push
  flags_t  [2:0] front_flags;
  logic    [2:0] front_live;

  // A resuming child is pushed ahead of a live head with a full PIR margin and is
  // otherwise appended. Pushed ahead of a head near its own PIR limit, or of a stale one,
  // it would leave S2 and S3 no ready entry and keep the siblings behind waiting past
  // their burst caps. A head changed by the apply since its flags were read also gets an
  // append.
  always_comb begin
    deferred_new = deferred_lists_q;
    for (int t = 0; t < 3; t++) begin
      front_live[t] = live(
        front_flags[t].entry,
        front_flags[t].listed,
        front_flags[t].excess,
        front_flags[t].wheel,
        tier_e'(t)
      );
      deferred_push[t] = deferred_front_q[t] && deferred_lists_q[t].nonempty
          && deferred_lists_q[t].head == front_head_q[t] && front_live[t]
          && front_flags[t].margin == '1;
      if (deferred_link_q[t]) begin
        deferred_new[t] = deferred_push[t] ? list_push(deferred_lists_q[t], deferred_child_q) :
            list_append(deferred_lists_q[t], deferred_child_q);
      end
    end
  end

  // The deferred write of this phase 0, merged into a list read in the phase before.
  function automatic list_t merge_deferred(list_t list, parent_t parent, tier_e tier);
    if (!phase_i && deferred_q && deferred_link_q[tier] && deferred_parent_q == parent) begin
      return deferred_new[tier];
    end
    return list;
  endfunction

  // PICK VIEW
  // The flags of the head and second entry are read in phase 0 from the list as the
  // deferred write of that phase leaves it, with the child of an insertion committing in
  // that phase already appended. That is the list phase 1 picks from, one slot ahead of
  // the RAM for a new child.
  list_t pick_list;
  list_t pick_list_early;
  list_t pick_list_q;
  list_t apply_list_early;
  flags_t head_flags;
  flags_t second_flags;
  flags_t ins_flags;
  flags_t apply_flags;
  logic [2:0] ins_link;
  logic [2:0] ins_front;

  always_comb begin
    pick_list_early = merge_deferred(list_rdata[0][pick_tier_i], pick_parent_i, pick_tier_i);
    // A resuming child on a nonempty list is placed by the deferred write, so the picks
    // see it one slot later.
    if (ins_commit_i && ins_link[pick_tier_i] && ins_parent_i == pick_parent_i
        && (!ins_front[pick_tier_i] || !pick_list_early.nonempty)) begin
      pick_list_early = list_append(pick_list_early, ins_child_q);
    end
  end
  assign pick_list = pick_list_q;

  assign list_re[0] = phase_i || (ins_commit_i && |ins_link);
  assign list_raddr[0] = phase_i ? pick_read_parent_i : ins_parent_i;
  assign list_re[1] = phase_i && apply_read_valid_i;
  assign list_raddr[1] = apply_read_parent_i;

  assign flags_re[0] = phase_i ? ins_read_i : 1'b1;
  assign flags_raddr[0] = phase_i ? ins_child_i : pick_list_early.head;
  assign flags_re[1] = !phase_i || (deferred_q && deferred_front_q[TierCommitted]);
  assign flags_raddr[1] = phase_i ? list_rdata[0][TierCommitted].head : pick_list_early.second;
  assign flags_re[2] = phase_i ? deferred_q && deferred_front_q[TierExcess] : apply_valid_i;
  assign flags_raddr[2] = phase_i ? list_rdata[0][TierExcess].head : apply_child_i;

  assign ins_flags = flags_rdata[0];
  assign head_flags = flags_rdata[0];
  assign second_flags = flags_rdata[1];
  assign apply_flags = flags_rdata[2];

  always_comb begin
    front_flags = '0;
    front_flags[TierCommitted] = flags_rdata[1];
    front_flags[TierExcess] = flags_rdata[2];
  end

  assign pick_nonempty_o = pick_list.nonempty;
  assign pick_head_o = pick_list.head;
  assign pick_head_live_o = live(
      head_flags.entry, head_flags.listed, head_flags.excess, head_flags.wheel, pick_tier_i
  );
  assign pick_head_positive_o = head_flags.positive;
  assign pick_head_strict_o = head_flags.strict;
  assign pick_has_second_o = pick_list.has_second;
  assign pick_second_o = pick_list.second;
  assign pick_second_live_o = live(
      second_flags.entry, second_flags.listed, second_flags.excess, second_flags.wheel, pick_tier_i
  );
  assign pick_second_positive_o = second_flags.positive;
  assign pick_second_strict_o = second_flags.strict;
  assign pick_head_margin_o = head_flags.margin;
  assign pick_second_margin_o = second_flags.margin;
  assign pick_head_excess_o = head_flags.excess;
  assign pick_second_excess_o = second_flags.excess;

  for (genvar p = 0; p < NumParents; p++) begin : gen_nonempty
    for (genvar t = 0; t < 3; t++) begin : gen_tier
      assign parent_nonempty_o[p][t] = nonempty_q[p][t];
    end
  end

  // RAMS
  logic deficit_re;
  child_t deficit_raddr;
  deficit_t deficit_rdata;
  logic deficit_we;
  child_t deficit_waddr;
  deficit_t deficit_wdata;

  logic config_re;
  logic [ConfigWidth-1:0] config_rdata;
  logic config_we;
  child_t config_waddr;
  logic [ConfigWidth-1:0] config_wdata;
  logic [ConfigWidth-1:0] config_wmask;

  logic [2:0] link_we;
  child_t [2:0] link_waddr;
  child_t [2:0] link_wdata;
  child_t [2:0] link_rdata;

  // Apply reads in phase 0 and writes in phase 1; insertion reads in phase 1 and
  // writes in the following phase 0. The bypass in tu_node_ram covers the overlap.
  assign deficit_re = phase_i ? ins_read_i : apply_valid_i;
  assign deficit_raddr = phase_i ? ins_child_i : apply_child_i;
  assign config_re = deficit_re;

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(DeficitWidth)
  ) u_deficit_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (deficit_re),
      .raddr_i(deficit_raddr),
      .rdata_o(deficit_rdata),
      .we_i   (deficit_we),
      .waddr_i(deficit_waddr),
      .wdata_i(deficit_wdata),
      .wmask_i('1)
  );

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(ConfigWidth)
  ) u_config_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (config_re),
      .raddr_i(deficit_raddr),
      .rdata_o(config_rdata),
      .we_i   (config_we),
      .waddr_i(config_waddr),
      .wdata_i(config_wdata),
      .wmask_i(config_wmask)
  );

  for (genvar t = 0; t < 3; t++) begin : gen_link
    tu_node_ram #(
        .Depth(NumChildren),
        .Width(ChildWidth)
    ) u_link_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (!phase_i && apply_valid_i && apply_tier_i == tier_e'(t)),
        .raddr_i(apply_list_early.second),
        .rdata_o(link_rdata[t]),
        .we_i   (link_we[t]),
        .waddr_i(link_waddr[t]),
        .wdata_i(link_wdata[t]),
        .wmask_i('1)
    );
  end

  assign ins_config_o   = config_rdata;
  assign apply_config_o = config_rdata;

  // INSERTION COMMIT
  child_t ins_child;
  logic [2:0] ins_listed;
  logic [2:0] ins_serving;
  logic ins_excess;
  logic ins_wheel;
  logic [2:0] ins_live_old;
  logic [2:0] ins_live_new;
  deficit_t ins_deficit;
  logic ins_deficit_write;
  logic ins_resume;
  flags_t ins_flags_new;

  assign ins_child  = ins_child_q;
  assign ins_busy_o = |ins_flags.entry || |ins_flags.listed || ins_flags.wheel;

  always_comb begin
    logic bulk;
    ins_excess = ins_to_excess_i ? 1'b1 : ins_to_committed_i ? 1'b0 : ins_flags.excess;
    ins_wheel  = ins_wheel_set_i ? 1'b1 : ins_wheel_clear_i ? 1'b0 : ins_flags.wheel;
    ins_listed = ins_flags.listed | ins_set_listed_i;
    if (SharedBulk) begin
      bulk = ins_listed[TierCommitted] || ins_listed[TierExcess] || ins_set_bulk_i;
      ins_listed[TierCommitted] = bulk && !ins_excess;
      ins_listed[TierExcess] = bulk && ins_excess;
    end
    ins_serving = serving(ins_listed, ins_excess);
    for (int t = 0; t < 3; t++) begin
      ins_live_old[t] =
          live(ins_flags.entry, ins_flags.listed, ins_flags.excess, ins_flags.wheel, tier_e'(t));
      ins_link[t] = ins_commit_i && ins_serving[t] && !ins_wheel && !ins_flags.entry[t];
      ins_live_new[t] = (ins_flags.entry[t] || ins_link[t]) && ins_serving[t] && !ins_wheel;
    end
    // A wheel return or a tier move in the middle of a DRR turn resumes the turn at the
    // head of its bulk list. Strict lists stay round robin by packet.
    ins_resume = ResumeAtHead && (ins_wheel_clear_i || ins_to_excess_i || ins_to_committed_i);
    ins_front = '0;
    ins_front[TierCommitted] = ins_resume && deficit_rdata > 0;
    ins_front[TierExcess] = ins_resume && deficit_rdata > 0;
    ins_front = ins_front & ins_link;
    ins_deficit = deficit_rdata;
    ins_deficit_write = (ins_link[TierCommitted] || ins_link[TierExcess]) && deficit_rdata <= 0;
    if (ins_deficit_write) begin
      ins_deficit = deficit_rdata + quantum_of(config_rdata[NodeQuantumWidth-1:0]);
    end
    ins_flags_new = ins_flags;
    ins_flags_new.entry = ins_flags.entry | ins_link;
    ins_flags_new.listed = ins_listed;
    ins_flags_new.excess = ins_excess;
    ins_flags_new.wheel = ins_wheel;
    ins_flags_new.margin = ins_margin_we_i ? ins_margin_i : ins_flags.margin;
    if (ins_deficit_write) begin
      ins_flags_new.positive = ins_deficit > 0;
    end
    if (ins_config_we_i && ins_config_mask_i[StrictBit]) begin
      ins_flags_new.strict = ins_config_data_i[StrictBit];
    end
  end

  assign ins_became_live_o = ins_commit_i ? ins_live_new & ~ins_live_old : '0;

  // APPLY COMMIT
  logic apply_commit;
  list_t apply_list;
  list_t apply_list_q;
  list_t apply_list_new;
  logic apply_head;
  logic apply_bulk;
  logic [2:0] apply_listed;
  logic [2:0] apply_serving;
  logic apply_work_left;
  logic apply_live_now;
  logic apply_live_after;
  logic apply_do_pop;
  logic apply_do_rotate;
  flags_t apply_flags_new;
  deficit_t apply_deficit;
  deficit_t apply_charged;
  deficit_t apply_refilled;
  child_t apply_next;

  assign apply_commit = phase_i && apply_valid_i;
  assign apply_list_early = merge_deferred(
      list_rdata[1][apply_tier_i], apply_parent_i, apply_tier_i
  );
  assign apply_list = apply_list_q;
  assign apply_next = link_rdata[apply_tier_i];
  assign apply_head = apply_list.nonempty && apply_list.head == apply_child_i;
  assign apply_bulk = apply_tier_i != TierStrict;

  always_comb begin
    deficit_t quantum;
    quantum = quantum_of(config_rdata[NodeQuantumWidth-1:0]);
    apply_listed = apply_flags.listed;
    apply_work_left = apply_work_i[apply_tier_i];
    if (!SharedBulk) begin
      // A group keeps a tier while its subscriber list of that tier holds an entry.
      apply_listed = apply_listed & apply_work_i;
    end else if (!apply_rotate_i && !apply_work_left) begin
      if (apply_bulk) begin
        apply_listed[TierCommitted] = 1'b0;
        apply_listed[TierExcess] = 1'b0;
      end else begin
        apply_listed[apply_tier_i] = 1'b0;
      end
    end
    apply_serving = serving(apply_listed, apply_flags.excess);
    if (!SharedBulk) begin
      apply_work_left = apply_serving[apply_tier_i];
    end
    apply_live_now = live(apply_flags.entry, apply_flags.listed, apply_flags.excess,
                          apply_flags.wheel, apply_tier_i);
    apply_live_after = apply_flags.entry[apply_tier_i] && apply_serving[apply_tier_i]
        && !apply_flags.wheel;
    // Both sums are formed in parallel so the rotation choice is one adder deep.
    apply_charged = deficit_rdata - (apply_bulk ? apply_charge_i : '0);
    apply_refilled = deficit_rdata - (apply_bulk ? apply_charge_i : '0) + quantum;
    apply_deficit = apply_charged;
    apply_do_pop = 1'b0;
    apply_do_rotate = 1'b0;
    if (apply_rotate_i) begin
      // A head that turned positive since its pick keeps its place and its deficit.
      if (apply_head && apply_live_now && (!apply_bulk || apply_charged <= 0)) begin
        apply_do_rotate = 1'b1;
        if (apply_bulk) begin
          apply_deficit = apply_refilled;
        end
      end else if (apply_head && !apply_live_now) begin
        apply_do_pop = 1'b1;
      end
    end else begin
      if (apply_head && !apply_live_after) begin
        apply_do_pop = 1'b1;
      end else if (apply_head && !apply_pop_i) begin
        if (!apply_bulk) begin
          apply_do_rotate = apply_sent_i;
        end else if (apply_charged <= 0) begin
          apply_do_rotate = 1'b1;
          apply_deficit   = apply_refilled;
        end
      end
      // Going idle clears a positive deficit and keeps a debt.
      if (apply_bulk && !apply_work_left && !apply_keep_deficit_i && apply_deficit > 0) begin
        apply_deficit = '0;
      end
    end
    if (!apply_valid_i) begin
      apply_do_pop = 1'b0;
      apply_do_rotate = 1'b0;
    end
    apply_list_new = apply_list;
    if (apply_do_pop) begin
      apply_list_new = list_pop(apply_list, apply_next);
    end else if (apply_do_rotate) begin
      apply_list_new = list_append(list_pop(apply_list, apply_next), apply_child_i);
    end
  end

  always_comb begin
    apply_flags_new = apply_flags;
    apply_flags_new.listed = apply_listed;
    apply_flags_new.positive = apply_deficit > 0;
    if (apply_do_pop) begin
      apply_flags_new.entry[apply_tier_i] = 1'b0;
    end
    if (apply_sent_i) begin
      apply_flags_new.margin = apply_margin_i;
    end
  end

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      apply_parent_nonempty_o[t] = nonempty_q[apply_parent_i][t];
    end
    apply_parent_nonempty_o[apply_tier_i] = apply_list_new.nonempty;
  end

  // RAM WRITES
  always_comb begin
    deficit_we = 1'b0;
    deficit_waddr = ins_child;
    deficit_wdata = ins_deficit;
    config_we = 1'b0;
    config_waddr = ins_child;
    config_wdata = ins_config_data_i;
    config_wmask = ins_config_mask_i;
    link_we = '0;
    link_waddr = '0;
    link_wdata = '0;
    flags_we = 1'b0;
    flags_waddr = ins_child;
    flags_wdata = ins_flags_new;
    list_we = 1'b0;
    list_waddr = deferred_parent_q;
    list_wdata = deferred_new;
    list_wmask = '0;
    for (int t = 0; t < 3; t++) begin
      list_wmask[t] = {$bits(list_t) {deferred_link_q[t]}};
    end
    if (init_valid_i) begin
      list_we = 32'(init_child_i) < NumParents;
      list_waddr = parent_t'(init_child_i);
      list_wdata = '0;
      list_wmask = '1;
      flags_we = 1'b1;
      flags_waddr = init_child_i;
      flags_wdata = FlagsReset;
      deficit_we = 1'b1;
      deficit_waddr = init_child_i;
      deficit_wdata = '0;
      config_we = 1'b1;
      config_waddr = init_child_i;
      config_wdata = ConfigReset;
      config_wmask = '1;
    end else if (!phase_i) begin
      list_we = deferred_q;
      flags_we = ins_commit_i;
      deficit_we = ins_commit_i && ins_deficit_write;
      config_we = ins_commit_i && ins_config_we_i;
      for (int t = 0; t < 3; t++) begin
        // A push links the child to the old head, which a later push can make second.
        link_we[t] = deferred_q && deferred_link_q[t] && deferred_lists_q[t].nonempty;
        link_waddr[t] = deferred_push[t] ? deferred_child_q : deferred_lists_q[t].tail;
        link_wdata[t] = deferred_push[t] ? deferred_lists_q[t].head : deferred_child_q;
      end
    end else begin
      list_we = apply_commit;
      list_waddr = apply_parent_i;
      list_wdata = '0;
      list_wmask = '0;
      list_wdata[apply_tier_i] = apply_list_new;
      list_wmask[apply_tier_i] = '1;
      flags_we = apply_commit;
      flags_waddr = apply_child_i;
      flags_wdata = apply_flags_new;
      deficit_we = apply_commit;
      deficit_waddr = apply_child_i;
      deficit_wdata = apply_deficit;
      if (apply_commit && apply_do_rotate && apply_list.has_second) begin
        link_we[apply_tier_i] = 1'b1;
        link_waddr[apply_tier_i] = apply_list.tail;
        link_wdata[apply_tier_i] = apply_child_i;
      end
    end
  end

  // LIST CONTROL AND ONE-BIT FLAGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_child_q <= '0;
      pick_list_q <= '0;
      apply_list_q <= '0;
      deferred_q <= 1'b0;
      deferred_parent_q <= '0;
      deferred_child_q <= '0;
      deferred_link_q <= '0;
      deferred_front_q <= '0;
      deferred_lists_q <= '0;
      front_head_q <= '0;
      for (int p = 0; p < NumParents; p++) begin
        nonempty_q[p] <= '0;
      end
    end else if (phase_i) begin
      if (ins_read_i) begin
        ins_child_q <= ins_child_i;
      end

      // The insertion's lists as read in phase 0, with the apply of this phase merged.
      if (deferred_q) begin
        for (int t = 0; t < 3; t++) begin
          front_head_q[t] <= list_rdata[0][t].head;
        end
        deferred_lists_q <= list_rdata[0];
        if (apply_commit && apply_parent_i == deferred_parent_q) begin
          deferred_lists_q[apply_tier_i] <= apply_list_new;
        end
      end
      if (apply_commit) begin
        nonempty_q[apply_parent_i][apply_tier_i] <= apply_list_new.nonempty;
      end
    end else begin
      pick_list_q <= pick_list_early;
      apply_list_q <= apply_list_early;
      deferred_q <= ins_commit_i && |ins_link;
      deferred_parent_q <= ins_parent_i;
      deferred_child_q <= ins_child;
      deferred_link_q <= ins_link;
      deferred_front_q <= ins_front;

      // A list counts as nonempty for its parent from the moment a link is decided.
      if (deferred_q) begin
        nonempty_q[deferred_parent_q] <= nonempty_q[deferred_parent_q] | deferred_link_q;
      end
      if (ins_commit_i) begin
        nonempty_q[ins_parent_i] <= nonempty_q[ins_parent_i] | ins_link
            | (deferred_q && deferred_parent_q == ins_parent_i ? deferred_link_q : '0);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  property list_shape(list_t list);
    @(posedge clk_i) disable iff (!rst_ni || !init_done_i)
        list.nonempty |-> (list.has_second ? list.head != list.second : list.head == list.tail);
  endproperty

  a_pick_list_shape :
  assert property (list_shape(pick_list));

  a_apply_list_shape :
  assert property (list_shape(apply_commit ? apply_list : '0));

  // A model of the flags with one flop per child checks that every read, with the held
  // wheel sets merged, sees the last write.
  flags_t flags_model[NumChildren];

  always_ff @(posedge clk_i) begin
    if (flags_we) begin
      flags_model[flags_waddr] <= flags_wdata;
    end
    if (phase_i && wheel_set_i) begin
      flags_model[wheel_child_i].wheel <= 1'b1;
    end
  end

  a_pick_flags_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      phase_i && pick_list.nonempty |-> head_flags == flags_model[pick_list.head]
      && (!pick_list.has_second || second_flags == flags_model[pick_list.second]));

  a_ins_flags_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      ins_commit_i |-> ins_flags == flags_model[ins_child]);

  a_apply_flags_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_flags == flags_model[apply_child_i]);

  // A copy of the list RAMs checks every merged view.
  lists_t lists_model[NumParents];

  always_ff @(posedge clk_i) begin
    if (list_we) begin
      lists_model[list_waddr] <= (lists_model[list_waddr] & ~list_wmask)
          | (list_wdata & list_wmask);
    end
  end

  list_t pick_list_expected;

  always_comb begin
    pick_list_expected = lists_model[pick_parent_i][pick_tier_i];
    if (deferred_q && deferred_link_q[pick_tier_i] && deferred_parent_q == pick_parent_i) begin
      if (!deferred_front_q[pick_tier_i] || !pick_list_expected.nonempty) begin
        pick_list_expected = list_append(pick_list_expected, deferred_child_q);
      end
    end
  end

  a_pick_list_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      phase_i |-> pick_list == pick_list_expected);

  a_apply_list_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_list == lists_model[apply_parent_i][apply_tier_i]);

  a_deferred_lists_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      !phase_i && deferred_q |-> deferred_lists_q == lists_model[deferred_parent_q]);

  a_front_flags_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      !phase_i && deferred_q |-> (!deferred_front_q[TierCommitted]
      || front_flags[TierCommitted] == flags_model[front_head_q[TierCommitted]])
      && (!deferred_front_q[TierExcess]
      || front_flags[TierExcess] == flags_model[front_head_q[TierExcess]]));

  a_front_only_bulk :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) !ins_front[TierStrict]);

  // Every head and tail carries the entry flag of its list.
  a_pick_head_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      phase_i && pick_list.nonempty |-> flags_model[pick_list.head].entry[pick_tier_i]
      && flags_model[pick_list.tail].entry[pick_tier_i]);

  a_pick_second_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      phase_i && pick_list.has_second |-> flags_model[pick_list.second].entry[pick_tier_i]);

  // A child is never linked into a list where it already has an entry.
  a_no_double_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      ins_commit_i && !phase_i |-> (ins_link & flags_model[ins_child].entry) == '0);

  a_rotate_only_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit && (apply_do_rotate || apply_do_pop) |-> apply_head);

  // An apply never lifts a deficit above one quantum. A deficit earned under a larger
  // quantum may stand above a lowered one and is charged down from there.
  a_deficit_below_quantum :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_deficit <= deficit_rdata
      || apply_deficit <= quantum_of(
      config_rdata[NodeQuantumWidth-1:0]
  ) + deficit_t'(MaxPacketBytes));

  a_deficit_above_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_deficit > DeficitFloor);

  a_insert_deficit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      ins_commit_i && !phase_i && ins_deficit_write |-> ins_deficit <= quantum_of(
      config_rdata[NodeQuantumWidth-1:0]
  ));

  a_apply_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_valid_i && !phase_i |=> apply_valid_i && $stable(
      apply_child_i
  ));
`endif

endmodule
