// Fixed sequence for the node list proof harness that takes the flag queue to its limit.
module node_fill_tb
  import tu_pkg::*;
  import tu_node_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned NumParents = 4;
  localparam int unsigned NumChildren = 16;
  localparam int unsigned TableChild = 15;  // parent 3, never listed
  localparam int unsigned ParentWidth = $clog2(NumParents);
  localparam int unsigned ChildWidth = $clog2(NumChildren);
  localparam int unsigned LastSlot = 40;

  // PICKS BY SLOT
  // Parents 0 to 2 hold three children each. The first two are activated into the strict and
  // committed lists and spend their PIR from the committed head and from the strict second
  // entry, which leaves the first stale at the head of the strict list and the second stale
  // at the head of the committed list. The third serves behind them. Slots 22 to 25 keep
  // the list apply writing, slots 26 to 31 make six stale pops, and the sends of slots 29
  // to 31 are squashed for PIR in slots 31 to 33.
  typedef struct packed {
    logic go;
    logic [ParentWidth-1:0] parent;
    tier_e tier;
    logic head_ready;
    logic stale_pop;
  } plan_t;

  function automatic plan_t plan(int unsigned slot);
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

  // SLOT COUNT
  // A slot counts from the first phase 1 after the sweep. Every choice is made in phase 1,
  // and the pick's parent and tier are chosen one slot ahead.
  logic [5:0] slot_q;
  int unsigned slot;
  plan_t now;
  plan_t next;

  always_ff @(posedge clk_i) begin
    if (!u_harness.rst_n) begin
      slot_q <= '0;
    end else if (u_harness.live && u_harness.phase_q && 32'(slot_q) < LastSlot) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign slot = 32'(slot_q) + 32'(u_harness.live && u_harness.phase_q);
  assign now  = plan(slot);
  assign next = plan(slot + 1);

  // CHOICES
  // After the activations the insertion channel writes the node table entry of an unlisted
  // child in every slot, so no phase 0 drains the flag queue.
  logic [NumChildren-1:0][ParentWidth-1:0] map_choice;
  logic activating;

  always_comb begin
    for (int c = 0; c < NumChildren; c++) begin
      map_choice[c] = c < 9 ? ParentWidth'(c / 3) : ParentWidth'(3);
    end
  end

  assign activating = slot >= 1 && slot <= 9;

  node_formal_tb #(
      .NumParents (NumParents),
      .NumChildren(NumChildren),
      .PopStages  (4)
  ) u_harness (
      .clk_i             (clk_i),
      .map_choice        (map_choice),
      .pick_go           (now.go),
      .pick_parent_choice(next.parent),
      .pick_tier_choice  (next.go ? 2'(next.tier) : 2'd0),
      .head_ready_go     (now.head_ready),
      .second_ready_go   (1'b1),
      .last_go           (1'b0),
      .stale_pop_go      (now.stale_pop),
      .sent_go           (1'b1),
      .drained_go        (1'b0),
      .squash_go         (slot >= 31 && slot <= 33),
      .squash_kind       (2'd0),
      .work_go           (1'b1),
      .keep_go           (1'b0),
      .pir_spent_go      (slot >= 15 && slot <= 20),
      .cir_spent_go      (1'b0),
      .length_choice     (14'd100),
      .bound_choice      ('0),
      .ins_go            (1'b1),
      .ins_child_choice  (activating ? ChildWidth'(slot - 1) : ChildWidth'(TableChild)),
      .ins_kind          (activating ? 2'd0 : 2'd3),
      .ins_bits          (2'b11),
      .quantum_choice    ('0),
      .strict_choice     (1'b0),
      .hold_cir_returns  (1'b1)
  );

endmodule
