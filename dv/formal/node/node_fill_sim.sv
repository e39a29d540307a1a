// Directed run of the node list proof harness that takes the flag queue to its limit.
module node_fill_sim;
  import tu_pkg::*;
  import tu_node_pkg::*;

  localparam int unsigned NumParents = 4;
  localparam int unsigned NumChildren = 16;
  localparam int unsigned ParentWidth = $clog2(NumParents);
  localparam int unsigned ChildWidth = $clog2(NumChildren);
  localparam int unsigned Cycles = 200;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned TableChild = 15;  // parent 3, never listed

  logic                                           clk;
  logic   [     NumChildren-1:0][ParentWidth-1:0] map_choice;
  logic                                           pick_go;
  logic   [     ParentWidth-1:0]                  pick_parent_choice;
  logic   [                 1:0]                  pick_tier_choice;
  logic                                           head_ready_go;
  logic                                           second_ready_go;
  logic                                           last_go;
  logic                                           stale_pop_go;
  logic                                           sent_go;
  logic                                           drained_go;
  logic                                           squash_go;
  logic   [                 1:0]                  squash_kind;
  logic                                           work_go;
  logic                                           keep_go;
  logic                                           pir_spent_go;
  logic                                           cir_spent_go;
  logic   [                13:0]                  length_choice;
  bound_t                                         bound_choice;
  logic                                           ins_go;
  logic   [      ChildWidth-1:0]                  ins_child_choice;
  logic   [                 1:0]                  ins_kind;
  logic   [                 1:0]                  ins_bits;
  logic   [NodeQuantumWidth-1:0]                  quantum_choice;
  logic                                           strict_choice;
  logic                                           hold_cir_returns;

  node_formal_tb #(
      .NumParents (NumParents),
      .NumChildren(NumChildren),
      .PopStages  (4)
  ) u_harness (
      .clk_i             (clk),
      .map_choice        (map_choice),
      .pick_go           (pick_go),
      .pick_parent_choice(pick_parent_choice),
      .pick_tier_choice  (pick_tier_choice),
      .head_ready_go     (head_ready_go),
      .second_ready_go   (second_ready_go),
      .last_go           (last_go),
      .stale_pop_go      (stale_pop_go),
      .sent_go           (sent_go),
      .drained_go        (drained_go),
      .squash_go         (squash_go),
      .squash_kind       (squash_kind),
      .work_go           (work_go),
      .keep_go           (keep_go),
      .pir_spent_go      (pir_spent_go),
      .cir_spent_go      (cir_spent_go),
      .length_choice     (length_choice),
      .bound_choice      (bound_choice),
      .ins_go            (ins_go),
      .ins_child_choice  (ins_child_choice),
      .ins_kind          (ins_kind),
      .ins_bits          (ins_bits),
      .quantum_choice    (quantum_choice),
      .strict_choice     (strict_choice),
      .hold_cir_returns  (hold_cir_returns)
  );

  // PICKS BY SLOT
  // Parents 0 to 2 hold three children each: the first and second are activated into the
  // strict and committed lists and spend their PIR from the committed head and from the
  // strict second entry, which leaves the first stale at the head of the strict list and the
  // second stale at the head of the committed list. The third serves behind them. Slots 22
  // to 25 keep the list apply writing, slots 26 to 31 make six stale pops, and the sends of
  // slots 29 to 31 are squashed for PIR in slots 31 to 33.
  typedef struct packed {
    logic go;
    logic [ParentWidth-1:0] parent;
    tier_e tier;
    logic head_ready;
    logic stale_pop;
  } plan_t;

  function automatic plan_t plan(int slot);
    case (slot)
      12: return '{1'b1, 2'd0, TierCommitted, 1'b1, 1'b0};
      13: return '{1'b1, 2'd0, TierStrict, 1'b0, 1'b0};
      14: return '{1'b1, 2'd1, TierCommitted, 1'b1, 1'b0};
      15: return '{1'b1, 2'd1, TierStrict, 1'b0, 1'b0};
      16: return '{1'b1, 2'd2, TierCommitted, 1'b1, 1'b0};
      17: return '{1'b1, 2'd2, TierStrict, 1'b0, 1'b0};
      22: return '{1'b1, 2'd1, TierStrict, 1'b0, 1'b0};
      23: return '{1'b1, 2'd2, TierStrict, 1'b0, 1'b0};
      24: return '{1'b1, 2'd0, TierStrict, 1'b0, 1'b0};
      25: return '{1'b1, 2'd1, TierStrict, 1'b0, 1'b0};
      26: return '{1'b1, 2'd0, TierStrict, 1'b0, 1'b1};
      27: return '{1'b1, 2'd1, TierStrict, 1'b0, 1'b1};
      28: return '{1'b1, 2'd2, TierStrict, 1'b0, 1'b1};
      29: return '{1'b1, 2'd0, TierCommitted, 1'b0, 1'b1};
      30: return '{1'b1, 2'd1, TierCommitted, 1'b0, 1'b1};
      31: return '{1'b1, 2'd2, TierCommitted, 1'b0, 1'b1};
      default: return '0;
    endcase
  endfunction

  // STIMULUS
  // A slot counts from the first phase 1 after the sweep. Every choice is made in phase 1,
  // and the pick's parent and tier are chosen one slot ahead.
  int slot;
  int unsigned stale_pops;
  int unsigned wheel_sets;
  int unsigned most_taken;

  initial begin
    hold_cir_returns = 1'b1;
    clk = 1'b0;
    slot = 0;
    stale_pops = 0;
    wheel_sets = 0;
    most_taken = 0;
    for (int c = 0; c < NumChildren; c++) begin
      map_choice[c] = c < 9 ? ParentWidth'(c / 3) : ParentWidth'(3);
    end
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      plan_t now;
      plan_t next;
      if (u_harness.live && u_harness.phase_q) begin
        slot++;
      end
      now = plan(slot);
      next = plan(slot + 1);
      pick_go = now.go;
      head_ready_go = now.head_ready;
      second_ready_go = 1'b1;
      last_go = 1'b0;
      stale_pop_go = now.stale_pop;
      pick_parent_choice = next.parent;
      pick_tier_choice = next.go ? 2'(next.tier) : 2'd0;
      sent_go = 1'b1;
      drained_go = 1'b0;
      squash_go = slot >= 31 && slot <= 33;
      squash_kind = 2'd0;
      work_go = 1'b1;
      keep_go = 1'b0;
      pir_spent_go = slot >= 15 && slot <= 20;
      cir_spent_go = 1'b0;
      length_choice = 14'd100;
      bound_choice = '0;

      // Activations, then node table writes of an unlisted child in every slot
      ins_go = 1'b1;
      if (slot >= 1 && slot <= 9) begin
        ins_child_choice = ChildWidth'(slot - 1);
        ins_kind = 2'd0;
      end else begin
        ins_child_choice = ChildWidth'(TableChild);
        ins_kind = 2'd3;
      end
      ins_bits = 2'b11;
      quantum_choice = '0;
      strict_choice = 1'b0;

      #1 clk = 1'b1;
      if (u_harness.live && u_harness.phase_q) begin
        if (u_harness.pick_pop.pop && !u_harness.pick_pop.held) begin
          stale_pops++;
        end
        if (u_harness.wheel_set) begin
          wheel_sets++;
        end
      end
      if (QueueDepth - 32'(u_harness.u_list.u_flags.free_count) > most_taken) begin
        most_taken = QueueDepth - 32'(u_harness.u_list.u_flags.free_count);
      end
      #1 clk = 1'b0;
    end
    $display("node fill: %0d stale pops, %0d wheel sets, at most %0d queue entries taken",
             stale_pops, wheel_sets, most_taken);
    if (stale_pops < 5 || wheel_sets < 3) begin
      $display("FAIL sequence not reached");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
