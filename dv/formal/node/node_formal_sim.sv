// Random run of the node list proof harness under Verilator, so its checks also run in simulation.
module node_formal_sim;
  import tu_pkg::*;
  import tu_node_pkg::*;

  localparam int unsigned NumParents = 2;
  localparam int unsigned NumChildren = 4;
  localparam int unsigned Cycles = 400000;
  localparam int unsigned PhaseLength = 600;

  logic                          clk;
  logic   [     NumChildren-1:0] map_choice;
  logic                          pick_go;
  logic                          pick_parent_choice;
  logic   [                 1:0] pick_tier_choice;
  logic                          head_ready_go;
  logic                          second_ready_go;
  logic                          last_go;
  logic                          stale_pop_go;
  logic                          sent_go;
  logic                          drained_go;
  logic                          squash_go;
  logic   [                 1:0] squash_kind;
  logic                          work_go;
  logic                          keep_go;
  logic                          pir_spent_go;
  logic                          cir_spent_go;
  logic   [                13:0] length_choice;
  bound_t                        bound_choice;
  logic                          ins_go;
  logic   [                 1:0] ins_child_choice;
  logic   [                 1:0] ins_kind;
  logic   [                 1:0] ins_bits;
  logic   [NodeQuantumWidth-1:0] quantum_choice;
  logic                          strict_choice;
  logic                          hold_cir_returns;

  node_formal_tb #(
      .NumParents(NumParents),
      .NumChildren(NumChildren),
      .PopStages(4),
      .CirReturnWaits(1'b0)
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

  // STIMULUS
  // Fill and drain periods alternate, so the lists reach full and empty often. With +stress
  // the insertion channel and the picks are busy in every slot and squashes come in bursts,
  // which starves the drain of the flag queue. With +free_cir_returns a CIR return may meet
  // a decision from the excess list.
  int unsigned seed;
  logic stress;
  int unsigned full_lists;
  int unsigned empty_lists;
  int unsigned held_pops;
  int unsigned stale_pops;
  int unsigned pops_beside_links;
  int unsigned returns;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    stress = $test$plusargs("stress");
    hold_cir_returns = !$test$plusargs("free_cir_returns");
    clk = 1'b0;
    full_lists = 0;
    empty_lists = 0;
    held_pops = 0;
    stale_pops = 0;
    pops_beside_links = 0;
    returns = 0;
    map_choice = 4'($urandom());
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      logic filling;
      filling = (cycle / PhaseLength) % 2 == 0;
      pick_go = stress || $urandom_range(9) < 9;
      pick_parent_choice = 1'($urandom());
      pick_tier_choice = 2'($urandom());
      head_ready_go = $urandom_range(9) < 7;
      second_ready_go = $urandom_range(9) < 6;
      last_go = $urandom_range(9) < (filling ? 2 : 5);
      stale_pop_go = $urandom_range(9) < 7;
      sent_go = $urandom_range(9) < 8;
      drained_go = $urandom_range(9) < (filling ? 1 : 4);
      squash_go = (stress && (cycle / 16) % 8 == 0) || $urandom_range(19) == 0;
      squash_kind = stress ? 2'($urandom_range(9) < 8 ? 0 : 3) : 2'($urandom());
      work_go = $urandom_range(9) < (filling ? 9 : 5);
      keep_go = $urandom_range(9) < 2;
      pir_spent_go = $urandom_range(9) < 2;
      cir_spent_go = $urandom_range(9) < 2;
      length_choice = 14'($urandom());
      bound_choice = bound_t'($urandom());
      ins_go = stress || $urandom_range(9) < (filling ? 9 : 4);
      ins_child_choice = 2'($urandom());
      ins_kind = $urandom_range(9) < 6 ? 2'd0 : 2'($urandom());
      ins_bits = 2'($urandom());
      quantum_choice = NodeQuantumWidth'($urandom());
      strict_choice = 1'($urandom());
      #1 clk = 1'b1;
      if (u_harness.live && u_harness.phase_q) begin
        for (int p = 0; p < NumParents; p++) begin
          for (int t = 0; t < 3; t++) begin
            int unsigned members;
            members = 0;
            for (int c = 0; c < NumChildren; c++) begin
              members += u_harness.parent_of[c] == 1'(p) ? 1 : 0;
            end
            if (u_harness.lists_complete[p][t] && members >= 3 && $countones(
                    u_harness.lists_members[p][t]
                ) == members) begin
              full_lists++;
            end
            if (!u_harness.view[p][t].nonempty) begin
              empty_lists++;
            end
          end
        end
        if (u_harness.pick_pop.pop && u_harness.pick_pop.held) begin
          held_pops++;
        end
        if (u_harness.pick_pop.pop && !u_harness.pick_pop.held) begin
          stale_pops++;
        end
        if (u_harness.pick_pop.pop && u_harness.u_list.deferred_q &&
            u_harness.u_list.deferred_parent_q == u_harness.pick_parent_q) begin
          pops_beside_links++;
        end
      end
      if (u_harness.ins_commit && u_harness.ins_wheel_clear) begin
        returns++;
      end
      #1 clk = 1'b0;
    end
    $display("node harness: %0d full lists, %0d empty lists, %0d held pops, %0d stale pops",
             full_lists, empty_lists, held_pops, stale_pops);
    $display("node harness: %0d pops beside a link, %0d wheel returns", pops_beside_links, returns);
    if (full_lists == 0 || empty_lists == 0 || held_pops == 0 || stale_pops == 0 ||
        pops_beside_links == 0 || returns == 0) begin
      $display("FAIL weak traffic");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
