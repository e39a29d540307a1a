// Merged views of one list engine: the deferred insertion write, the list apply and the pick.
module tu_node_view
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter int unsigned NumParents = 512,
    parameter int unsigned NumChildren = 4096,
    parameter bit SharedBulk = 1'b1,
    parameter int unsigned PopStages = 4,
    parameter bit ExcessView = 1'b0,  // also a view of the excess list of the pick's parent
    localparam int unsigned ParentWidth = (NumParents > 1) ? $clog2(NumParents) : 1,
    localparam int unsigned ChildWidth = (NumChildren > 1) ? $clog2(NumChildren) : 1,
    localparam int unsigned EarlyNodes = early_nodes(PopStages)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic init_done_i,

    // POPS IN FLIGHT
    input  records_t                 records_i,
    output logic     [PopStages-1:0] covered_o,  // merged by the deferred write

    // DEFERRED INSERTION WRITE
    input logic deferred_i,
    input logic [ParentWidth-1:0] deferred_parent_i,
    input logic [ChildWidth-1:0] deferred_child_i,
    input logic [2:0] deferred_link_i,
    input logic [2:0] deferred_front_i,
    input lists_t deferred_lists_i,  // with the pops before the commit, before the link
    output lists_t deferred_new_o,
    output logic [2:0] deferred_push_o,
    output logic [2:0][ChildWidth-1:0] deferred_push_next_o,  // head behind a pushed child
    input logic ins_commit_i,  // phase 0
    input logic [ParentWidth-1:0] ins_parent_i,
    input logic [2:0] ins_link_i,
    input logic [2:0] ins_front_i,
    input logic [ChildWidth-1:0] ins_child_i,
    input lists_t ins_read_i,  // phase 1, read at the commit
    output lists_t ins_lists_o,  // with the pops that stay older than the next pick

    // LIST APPLY
    input  lists_t                   apply_read_i,    // read in phase 1 of the slot before
    input  logic   [ParentWidth-1:0] apply_parent_i,
    output lists_t                   apply_lists_o,   // phase 0

    // PICK
    input lists_t pick_read_i,  // phase 1 of the slot before
    input logic [ParentWidth-1:0] parent_i,
    input tier_e tier_i,
    output logic [ChildWidth-1:0] early_head_o,  // phase 0
    output logic [ChildWidth-1:0] early_second_o,
    output logic [EarlyNodes-1:0][ChildWidth-1:0] early_nodes_o,
    output logic [EarlyNodes-1:0] head_mark_o,  // the early node the head was taken from
    output logic [EarlyNodes-1:0] second_mark_o,
    output list_t view_o,  // phase 1
    input flags_t head_flags_i,
    input flags_t second_flags_i,
    input logic [ChildWidth-1:0] link_i,  // behind the second entry
    output node_t next_o,
    output logic head_live_o,
    output logic second_live_o,
    output logic excess_nonempty_o,  // phase 1
    output logic [ChildWidth-1:0] excess_head_o,

    // LATE POP
    input logic late_pop_i,  // phase 1
    input logic [ChildWidth-1:0] late_node_i,
    input logic pick_pop_i,
    input logic apply_here_i,  // the list apply of the slot works on the parent
    output logic late_pop_o,
    output record_t late_record_o
);

  typedef logic [ChildWidth-1:0] child_t;
  typedef logic [ParentWidth-1:0] parent_t;

  // Child numbers are kept at subscriber width, so the group level uses only the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic child_t child_of(node_t node);
    return node[ChildWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic list_t merge_records(list_t list, parent_t parent, tier_e tier,
                                          logic [PopStages-1:0] skip);
    return merge_pops(list, records_i, node_t'(parent), tier, MaxPopStages'(skip));
  endfunction

  // EARLY NODES
  // Every node a view of the pick can take its head and second from. A view carries beside
  // its head, second and tail a one-hot mark of the early node each was taken from, so the
  // pick selects the sums of its head and second without comparing node numbers.
  localparam int unsigned NodeReadHead = 0;
  localparam int unsigned NodeReadSecond = 1;
  localparam int unsigned NodeDeferredHead = 2;
  localparam int unsigned NodeDeferredSecond = 3;
  localparam int unsigned NodeDeferredChild = 4;
  localparam int unsigned NodeInserted = 5;
  localparam int unsigned NodeNext = 6;  // one per record

  typedef logic [EarlyNodes-1:0] mark_t;

  typedef struct packed {
    mark_t head;
    mark_t second;
    mark_t tail;
  } marks_t;

  function automatic mark_t mark_of(int unsigned node);
    return mark_t'(1) << node;
  endfunction

  function automatic marks_t marks_appended(marks_t marks, logic nonempty, logic has_second,
                                            mark_t child);
    marks_t result;
    result = marks;
    if (!nonempty) begin
      result.head   = child;
      result.second = child;
    end else if (!has_second) begin
      result.second = child;
    end
    result.tail = child;
    return result;
  endfunction

  function automatic marks_t marks_pushed(marks_t marks, logic nonempty, mark_t child);
    marks_t result;
    result = marks;
    result.head = child;
    result.second = marks.head;
    if (!nonempty) begin
      result.tail = child;
    end
    return result;
  endfunction

  // The selection of list_after, made on the marks
  function automatic marks_t marks_after(marks_t marks, pops_t plan);
    marks_t result;
    mark_t  head;
    mark_t  youngest;
    mark_t  second_youngest;
    youngest = '0;
    second_youngest = '0;
    for (int i = 0; i < PopStages; i++) begin
      youngest[NodeNext+i] = plan.youngest[i];
      second_youngest[NodeNext+i] = plan.second_youngest[i];
    end
    head   = plan.several ? second_youngest : marks.second;
    result = marks;
    if (plan.any) begin
      if (plan.nonempty) begin
        result.head   = head;
        result.second = plan.has_second ? youngest : head;
      end else if (plan.several) begin
        result.head   = marks.tail;
        result.second = marks.tail;
      end
    end
    return result;
  endfunction

  // INSERTION READ
  // The word read in the commit phase 0 takes, in phase 1, the pops that stay older than the
  // pick of this slot, and is registered for the deferred write. The record at the list
  // apply of this phase leaves: on the insertion's parent the list apply's word replaces
  // this one, and on another parent the record is not merged here anyway.
  records_t ins_records;

  always_comb begin
    ins_records = '0;
    for (int i = 1; i < PopStages; i++) begin
      ins_records[i] = records_i[i-1];
    end
    for (int t = 0; t < 3; t++) begin
      ins_lists_o[t] =
          merge_pops(ins_read_i[t], ins_records, node_t'(deferred_parent_i), tier_e'(t), '0);
    end
  end

  // DEFERRED INSERTION WRITE
  // The pick in the slot of the commit saw an appended child in its own view, so its pop (the
  // youngest record) is merged after the append. A push is placed after that pop.
  localparam logic [PopStages-1:0] Youngest = PopStages'(1);

  marks_t deferred_marks;

  always_comb begin
    marks_t read_marks;
    mark_t  child_mark;
    child_mark = mark_of(NodeDeferredChild);
    read_marks = '{
        head: mark_of(NodeDeferredHead),
        second: mark_of(NodeDeferredSecond),
        tail: '0
    };
    deferred_marks = read_marks;
    for (int t = 0; t < 3; t++) begin
      list_t after_pop;
      list_t appended;
      pops_t plan;
      deferred_push_o[t] = deferred_front_i[t] && deferred_lists_i[t].nonempty;
      after_pop = merge_records(deferred_lists_i[t], deferred_parent_i, tier_e'(t), ~Youngest);
      deferred_push_next_o[t] = child_of(after_pop.head);
      appended = list_append(deferred_lists_i[t], node_t'(deferred_child_i));
      deferred_new_o[t] = after_pop;
      if (deferred_link_i[t] && deferred_push_o[t]) begin
        deferred_new_o[t] = list_push(after_pop, node_t'(deferred_child_i));
      end else if (deferred_link_i[t]) begin
        deferred_new_o[t] = merge_records(appended, deferred_parent_i, tier_e'(t), ~Youngest);
      end

      // Marks for the pick's tier only
      plan = pop_plan(records_i, node_t'(deferred_parent_i), tier_e'(t), MaxPopStages'(~Youngest));
      if (tier_e'(t) == tier_i && deferred_push_o[t]) begin
        deferred_marks = marks_after(read_marks, plan);
        deferred_marks = marks_pushed(deferred_marks, after_pop.nonempty, child_mark);
      end else if (tier_e'(t) == tier_i) begin
        deferred_marks = marks_appended(read_marks, deferred_lists_i[t].nonempty,
                                        deferred_lists_i[t].has_second, child_mark);
        deferred_marks = marks_after(deferred_marks, plan);
      end
    end
    for (int i = 0; i < PopStages; i++) begin
      covered_o[i] = !phase_i && deferred_i && deferred_link_i[records_i[i].tier]
          && records_i[i].parent == node_t'(deferred_parent_i);
    end
  end

  // A list read in the phase before, with the deferred write of this phase 0 or else the pops
  // in flight merged. The deferred write has merged the records of every list it links.
  function automatic logic deferred_here(parent_t parent, tier_e tier);
    return !phase_i && deferred_i && deferred_link_i[tier] && deferred_parent_i == parent;
  endfunction

  function automatic list_t merged(list_t list, parent_t parent, tier_e tier);
    if (deferred_here(parent, tier)) begin
      return deferred_new_o[tier];
    end
    return merge_records(list, parent, tier, '0);
  endfunction

  // LIST APPLY
  always_comb begin
    for (int t = 0; t < 3; t++) begin
      apply_lists_o[t] = merged(apply_read_i[t], apply_parent_i, tier_e'(t));
    end
  end

  // VIEW
  // Formed in phase 0 and used in phase 1. A child whose insertion commits in this phase 0
  // is appended, one slot ahead of the RAM. A resuming child on a nonempty list is placed by
  // the deferred write, so the picks see it one slot later.
  list_t  view_merged;
  list_t  view_early;
  list_t  view_q;
  marks_t marks_merged;
  /* verilator lint_off UNUSEDSIGNAL */
  marks_t marks_early;  // its tail is not used
  /* verilator lint_on UNUSEDSIGNAL */
  logic   next_forward;
  logic   next_forward_q;
  child_t next_child_q;

  always_comb begin
    marks_t read_marks;
    read_marks = '{head: mark_of(NodeReadHead), second: mark_of(NodeReadSecond), tail: '0};
    view_merged = merged(pick_read_i[tier_i], parent_i, tier_i);
    marks_merged = deferred_here(parent_i, tier_i) ? deferred_marks :
        marks_after(read_marks, pop_plan(records_i, node_t'(parent_i), tier_i, '0));
    view_early = view_merged;
    marks_early = marks_merged;
    next_forward = 1'b0;
    if (ins_commit_i && ins_link_i[tier_i] && ins_parent_i == parent_i
        && (!ins_front_i[tier_i] || !view_merged.nonempty)) begin
      view_early = list_append(view_merged, node_t'(ins_child_i));
      marks_early = marks_appended(marks_merged, view_merged.nonempty, view_merged.has_second,
                                   mark_of(NodeInserted));
      // The old tail's link to the new child is written only in the next phase 0.
      next_forward = view_merged.has_second && view_merged.second == view_merged.tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= '0;
      next_forward_q <= 1'b0;
      next_child_q <= '0;
    end else if (!phase_i) begin
      view_q <= view_early;
      next_forward_q <= next_forward;
      next_child_q <= ins_child_i;
    end
  end

  assign early_head_o = child_of(view_early.head);
  assign early_second_o = child_of(view_early.second);
  assign head_mark_o = marks_early.head;
  assign second_mark_o = marks_early.second;
  assign view_o = view_q;
  assign next_o = next_forward_q ? node_t'(next_child_q) : node_t'(link_i);
  assign head_live_o = node_live(head_flags_i, tier_i, SharedBulk);
  assign second_live_o = node_live(second_flags_i, tier_i, SharedBulk);

  // EXCESS VIEW
  // The excess list of the same parent, for the fallback of a committed pick. It takes
  // the same merges but not the insertion of this phase 0.
  logic   excess_nonempty_q;
  child_t excess_head_q;

  if (ExcessView) begin : gen_excess
    // Only the head of the excess view is used.
    /* verilator lint_off UNUSEDSIGNAL */
    list_t excess_merged;
    /* verilator lint_on UNUSEDSIGNAL */

    assign excess_merged = merged(pick_read_i[TierExcess], parent_i, TierExcess);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        excess_nonempty_q <= 1'b0;
        excess_head_q <= '0;
      end else if (!phase_i) begin
        excess_nonempty_q <= excess_merged.nonempty;
        excess_head_q <= child_of(excess_merged.head);
      end
    end
  end else begin : gen_no_excess
    assign excess_nonempty_q = 1'b0;
    assign excess_head_q = '0;
  end

  assign excess_nonempty_o = excess_nonempty_q;
  assign excess_head_o = excess_head_q;

  // The early nodes, for sums that the pick forms in parallel with the merges above
  always_comb begin
    early_nodes_o[NodeReadHead] = child_of(pick_read_i[tier_i].head);
    early_nodes_o[NodeReadSecond] = child_of(pick_read_i[tier_i].second);
    early_nodes_o[NodeDeferredHead] = child_of(deferred_lists_i[tier_i].head);
    early_nodes_o[NodeDeferredSecond] = child_of(deferred_lists_i[tier_i].second);
    early_nodes_o[NodeDeferredChild] = deferred_child_i;
    early_nodes_o[NodeInserted] = ins_child_i;
    for (int i = 0; i < PopStages; i++) begin
      early_nodes_o[NodeNext+i] = child_of(records_i[i].next);
    end
  end

  // LATE POP
  // A child whose last work was taken at the next level down is popped held for its
  // decision one slot after the pick, on the view of the current pick. The pop is dropped
  // when the current pick, the list apply of the slot or the next deferred write works on
  // the same list, because those would merge it out of order.
  logic late_view;

  assign late_view = records_i[0].parent == node_t'(parent_i) && records_i[0].tier == tier_i
      && view_q.nonempty && child_of(
      view_q.head
  ) == late_node_i && head_live_o;

  assign late_pop_o = late_pop_i && late_view && !records_i[0].pop && !pick_pop_i && !apply_here_i
      && !(deferred_i && deferred_parent_i == parent_i && deferred_link_i[tier_i]);

  always_comb begin
    late_record_o = records_i[0];
    late_record_o.pop = 1'b1;
    late_record_o.held = 1'b1;
    late_record_o.included = 1'b0;
    late_record_o.node = view_q.head;
    late_record_o.next = next_o;
    late_record_o.had_second = view_q.has_second;
    late_record_o.second_tail = view_q.second == view_q.tail;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  a_view_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      view_q.nonempty |-> (view_q.has_second ? view_q.head != view_q.second
      : view_q.head == view_q.tail));

  // The marks name the early node that holds the head and second of a nonempty view.
  function automatic logic marked(mark_t mark, child_t node);
    logic hit;
    hit = 1'b0;
    for (int n = 0; n < EarlyNodes; n++) begin
      hit |= mark[n] && early_nodes_o[n] == node;
    end
    return $onehot(mark) && hit;
  endfunction

  a_view_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      !phase_i && view_early.nonempty |-> marked(
      marks_early.head, child_of(view_early.head)
  ) && (!view_early.has_second || marked(
      marks_early.second, child_of(view_early.second)
  )));
`endif

endmodule
