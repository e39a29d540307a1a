// Proof harness of the queue manager: a free environment that keeps to the slot contract.
module qm_formal_tb
  import tu_pkg::*;
#(
    parameter int unsigned ProofDescriptors = TuFormalCfg.NumDescriptors
) (
    input logic clk_i,

    // free choices of the environment
    input logic         enq_go,
    input class_t       enq_class,
    input logic   [1:0] enq_length,
    input logic   [3:0] enq_handle,
    input logic   [1:0] enq_color,
    input logic         s3_go,
    input logic         send_go,
    input class_t       send_class,
    input logic         squash_go,
    input logic         kill_go,
    input logic         send_port
);

  function automatic tu_cfg_t proof_cfg();
    tu_cfg_t cfg;
    cfg = TuFormalCfg;
    cfg.NumDescriptors = ProofDescriptors;
    return cfg;
  endfunction

  localparam tu_cfg_t Cfg = proof_cfg();
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned NumDescriptors = Cfg.NumDescriptors;
  localparam int unsigned DescAddrWidth = width_of(NumDescriptors);
  localparam int unsigned ClassIndexWidth = width_of(NumClasses);
  localparam int unsigned TallyWidth = $clog2(NumDescriptors + 1);

  typedef logic [TallyWidth-1:0] tally_t;
  typedef logic [DescAddrWidth-1:0] desc_addr_t;

  typedef struct packed {
    logic     valid;
    logic     send;
    class_t   class_id;
    port_t    port;
    pointer_t pointer;
    length_t  length;
    link_t    link;
    logic     link_valid;
  } decision_t;

  // RESET AND PHASE
  logic [1:0] reset_count_q = '0;
  logic rst_n;
  logic phase_q;

  assign rst_n = reset_count_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  // DUT
  logic init_done;
  logic enq_valid;
  qm_enq_t enq;
  logic activation_valid;
  activation_t activation;
  logic s3_valid;
  class_req_t s3_req;
  queue_row_t row;
  logic link_req_valid;
  logic s5_valid;
  class_rsp_t s5_rsp;
  pointer_t link_req;
  link_t link;
  logic commit_valid;
  commit_t commit;
  logic apply_rsp_valid;
  apply_rsp_t apply_rsp;
  logic dequeue_valid;
  dequeue_t dequeue;
  logic release_valid;
  release_t release_desc;

  tu_qm #(
      .Cfg(Cfg),
      .qm_enq_t(qm_enq_t),
      .activation_t(activation_t),
      .class_req_t(class_req_t),
      .class_rsp_t(class_rsp_t),
      .queue_row_t(queue_row_t),
      .link_t(link_t),
      .commit_t(commit_t),
      .apply_rsp_t(apply_rsp_t),
      .dequeue_t(dequeue_t),
      .release_t(release_t)
  ) u_qm (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .phase_i           (phase_q),
      .init_done_o       (init_done),
      .enq_valid_i       (enq_valid),
      .enq_i             (enq),
      .activation_valid_o(activation_valid),
      .activation_o      (activation),
      .s3_valid_i        (s3_valid),
      .s3_req_i          (s3_req),
      .row_o             (row),
      .link_req_valid_i  (link_req_valid),
      .link_req_i        (link_req),
      .link_o            (link),
      .s5_valid_i        (s5_valid),
      .s5_rsp_i          (s5_rsp),
      .commit_valid_i    (commit_valid),
      .commit_i          (commit),
      .apply_rsp_valid_o (apply_rsp_valid),
      .apply_rsp_o       (apply_rsp),
      .dequeue_valid_o   (dequeue_valid),
      .dequeue_o         (dequeue),
      .release_valid_o   (release_valid),
      .release_o         (release_desc)
  );

  // DECISION PIPELINE
  logic s4_request_q;
  decision_t s4_q;
  decision_t s5_q;
  decision_t s6_q;
  decision_t s4_choice;
  logic squash;
  logic kill;

  logic phase0;
  logic phase1;
  logic live;

  assign phase0 = !phase_q;
  assign phase1 = phase_q;
  assign live   = rst_n && init_done;

  // S4 CHOICE
  // The overlay of the two pops in flight follows the row coherence rule of the contract.
  tally_t effective;
  logic   head_known;
  link_t  head;

  always_comb begin
    logic pop5;
    logic pop6;
    pop5 = s5_q.valid && s5_q.send && s5_q.class_id == send_class;
    pop6 = s6_q.valid && s6_q.send && s6_q.class_id == send_class;
    effective = tally_t'(row[send_class].count) - tally_t'(pop5) - tally_t'(pop6);
    head_known = 1'b1;
    head = '{next: row[send_class].head, next_length: row[send_class].head_length};
    if (pop6) begin
      head_known = s6_q.link_valid;
      head = s6_q.link;
    end
    if (pop5) begin
      head_known = s5_q.link_valid;
      head = s5_q.link;
    end

    s4_choice = '0;
    s4_choice.valid = s4_request_q;
    s4_choice.port = port_t'(send_port);
    if (32'(send_class) < NumClasses) begin
      s4_choice.class_id = send_class;
    end
    if (send_go && 32'(send_class) < NumClasses && effective != '0 && head_known) begin
      s4_choice.send = 1'b1;
      s4_choice.pointer = head.next;
      s4_choice.length = head.next_length;
      s4_choice.link_valid = effective > tally_t'(1);
    end
  end

  // DRIVE
  tally_t in_use_q;  // taken at enqueue, returned at release

  assign enq_valid = live && phase0 && enq_go && 32'(enq_class) < NumClasses &&
       32'(in_use_q) < NumDescriptors;
  assign enq = '{
          handle: HandleWidth'(enq_handle),
          length: length_t'(enq_length) + 1'b1,
          queue: {subscriber_t'(0), enq_class},
          color: color_e'(enq_color == 2'd3 ? 2'd2 : enq_color),
          port: '0
      };

  assign s3_valid = live && phase1 && s3_go;
  assign s3_req = '0;

  assign link_req_valid = live && phase0 && s4_request_q && s4_choice.send;
  assign link_req = s4_choice.pointer;

  assign s5_valid = live && phase0 && s5_q.valid;

  always_comb begin
    s5_rsp = '0;
    s5_rsp.kind = s5_q.send ? DecSend : DecSkip;
    s5_rsp.pointer = s5_q.pointer;
  end

  assign commit_valid = live && phase0 && s6_q.valid;
  assign commit = '{
          kind: s6_q.send ? DecSend : DecSkip,
          tier: TierCommitted,
          subscriber: '0,
          class_id: s6_q.class_id,
          group: '0,
          port: s6_q.port,
          pointer: s6_q.pointer,
          length: s6_q.length,
          link: s6_q.link,
          link_valid: s6_q.link_valid,
          strict: 1'b0
      };

  assign squash = phase1 && s5_q.valid && squash_go;
  assign kill = phase1 && (squash || kill_go);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      s4_request_q <= 1'b0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
    end else if (live) begin
      if (phase0) begin
        s4_q <= s4_choice;
      end else begin
        s4_request_q <= s3_go;
        s6_q <= squash ? '0 : s5_q;
        s5_q <= kill ? '0 : '{
            valid: s4_q.valid,
            send: s4_q.send,
            class_id: s4_q.class_id,
            port: s4_q.port,
            pointer: s4_q.pointer,
            length: s4_q.length,
            link: s4_q.send ? link : '0,
            link_valid: s4_q.link_valid
        };
      end
    end
  end

  // COUNTS
  // Packets taken and not yet sent, per class, as the environment sees them.
  logic commit_send;
  logic expect_dequeue_q;
  tally_t backlog_q[NumClasses];

  assign commit_send = commit_valid && s6_q.send;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      expect_dequeue_q <= 1'b0;
      in_use_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        backlog_q[c] <= '0;
      end
    end else begin
      expect_dequeue_q <= commit_send;
      in_use_q <= in_use_q + tally_t'(enq_valid) - tally_t'(release_valid);
      for (int c = 0; c < NumClasses; c++) begin
        backlog_q[c] <= backlog_q[c] + tally_t'(enq_valid && enq_class == class_t'(c)) -
            tally_t'(commit_send && s6_q.class_id == class_t'(c));
      end
    end
  end

  // IN-FLIGHT DECISIONS
  // The first decision pops the head of its class and the second the entry behind it. In
  // phase 0 they are S6 and S5. In phase 1 they are S5 and S4, because S6 applied at the
  // phase 0 edge. Each decision without a link must find the append behind it in the link
  // record by the time it applies, so it may look only at the entries that will still be
  // there then. Entries are named by their ghost queue position, so no list is walked.
  queue_row_t rows;
  logic       first_held;
  logic       second_held;
  logic       in_use_held;
  logic       pipeline_held;
  logic       row_counts_held;

  function automatic logic holds_position(class_t class_id, pointer_t pointer, length_t length,
                                          int unsigned position);
    desc_addr_t index;
    index = desc_addr_t'(pointer);
    return 32'(pointer) < NumDescriptors && u_qm.owned_q[index] &&
        u_qm.gen_lists.ghost_queue_q[index] == {subscriber_t'(0), class_id} &&
        u_qm.gen_lists.ghost_seq_q[index] ==
        u_qm.gen_lists.deq_seq_q[0][class_id[1:0]] + (DescAddrWidth + 1)'(position) &&
        u_qm.gen_lists.ghost_desc_q[index].length == length;
  endfunction

  function automatic logic decision_holds(decision_t decision, int unsigned position,
                                          logic [1:0] window, link_t read_link);
    queue_entry_t entry;
    logic         hit;
    link_t        record_link;
    logic         holds;

    entry = rows[decision.class_id];
    hit = 1'b0;
    record_link = '0;
    for (int i = 1; i >= 0; i--) begin
      if (window[i] && u_qm.record_valid_q[i] && u_qm.record_q[i].address == decision.pointer) begin
        hit = 1'b1;
        record_link = u_qm.record_q[i].link;
      end
    end

    holds = 32'(decision.class_id) < NumClasses && 32'(entry.count) > position &&
        holds_position(decision.class_id, decision.pointer, decision.length, position) &&
        (position != 0 || decision.pointer == entry.head);
    if (decision.link_valid) begin
      holds = holds && 32'(entry.count) > position + 1 &&
          holds_position(decision.class_id, read_link.next, read_link.next_length, position + 1);
    end else begin
      holds = holds && (32'(entry.count) > position + 1) == hit &&
          (!hit || holds_position(decision.class_id, record_link.next, record_link.next_length,
                                  position + 1));
    end
    return holds;
  endfunction

  always_comb begin
    decision_t first;
    decision_t second;
    link_t first_link;
    link_t second_link;
    int unsigned second_position;
    logic [1:0] first_window;
    logic [1:0] second_window;
    tally_t owned_count;

    rows = u_qm.gen_lists.rows[0];
    first = phase0 ? s6_q : s5_q;
    second = phase0 ? s5_q : s4_q;
    first_link = first.link;
    second_link = phase0 ? s5_q.link : link;
    first_window = phase0 ? 2'b11 : 2'b01;
    second_window = phase0 ? 2'b01 : 2'b00;
    second_position = (first.valid && first.send && first.class_id == second.class_id) ? 1 : 0;

    first_held = 1'b1;
    if (first.valid && first.send) begin
      first_held = decision_holds(first, 0, first_window, first_link) && u_qm.desc_read_last_q &&
          u_qm.desc_read_pointer_q == first.pointer;
    end

    second_held = 1'b1;
    if (second.valid && second.send) begin
      second_held = decision_holds(second, second_position, second_window, second_link) &&
          (second_position == 0 || (first.link_valid && second.pointer == first_link.next));
    end

    // The enqueue of this slot reaches the row at the phase 1 edge.
    row_counts_held = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      if (backlog_q[c] != tally_t'(rows[c].count) + tally_t'(phase1 && u_qm.enq_pending_q &&
          u_qm.enq_class == class_t'(c))) begin
        row_counts_held = 1'b0;
      end
      if (live && phase0 && s4_request_q && tally_t'(row[c].count) != backlog_q[c]) begin
        row_counts_held = 1'b0;
      end
    end

    owned_count = '0;
    for (int d = 0; d < NumDescriptors; d++) begin
      owned_count = owned_count + tally_t'(u_qm.owned_q[d]);
    end
    in_use_held = in_use_q == owned_count + tally_t'(phase1 && u_qm.enq_pending_q) +
        tally_t'(phase1 && u_qm.out_pending_q);

    pipeline_held = 1'b1;
    if (!init_done && (s4_request_q || s4_q.valid || s5_q.valid || s6_q.valid ||
        expect_dequeue_q)) begin
      pipeline_held = 1'b0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (!init_done && backlog_q[c] != '0) begin
        pipeline_held = 1'b0;
      end
    end
    if (phase0 && s4_request_q != u_qm.s3_pending_q) begin
      pipeline_held = 1'b0;
    end
    if (phase0 && ((s6_q.valid && !u_qm.copy_valid_q[2]) ||
        (s5_q.valid && !u_qm.copy_valid_q[1]))) begin
      pipeline_held = 1'b0;
    end
    if (phase1 && ((s5_q.valid && !u_qm.copy_valid_q[1]) ||
        (s4_q.valid && !u_qm.copy_valid_q[0]))) begin
      pipeline_held = 1'b0;
    end
    if (32'(s4_q.class_id) >= NumClasses || 32'(s5_q.class_id) >= NumClasses ||
        32'(s6_q.class_id) >= NumClasses) begin
      pipeline_held = 1'b0;
    end
    if (phase1 && u_qm.desc_read_last_q != (s5_q.valid && s5_q.send)) begin
      pipeline_held = 1'b0;
    end
    if (phase1 && s4_q.valid != u_qm.copy_valid_q[0]) begin
      pipeline_held = 1'b0;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      dequeue_when_sent : assert (dequeue_valid == expect_dequeue_q);
      release_with_dequeue : assert (release_valid == dequeue_valid);
      if (commit_send) begin
        send_from_backlog : assert (backlog_q[s6_q.class_id[ClassIndexWidth-1:0]] != '0);
      end
      if (init_done) begin
        row_counts_match : assert (row_counts_held);
      end
      in_use_bounded : assert (32'(in_use_q) <= NumDescriptors);
      in_use_matches : assert (in_use_held);
      first_decision_held : assert (first_held);
      second_decision_held : assert (second_held);
      pipeline_matches : assert (pipeline_held);
    end
  end
`else
  dequeue_when_sent :
  assert property (@(posedge clk_i) disable iff (!rst_n) dequeue_valid == expect_dequeue_q);

  release_with_dequeue :
  assert property (@(posedge clk_i) disable iff (!rst_n) release_valid == dequeue_valid);

  send_from_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      commit_send |-> backlog_q[s6_q.class_id[ClassIndexWidth-1:0]] != '0);

  row_counts_match :
  assert property (@(posedge clk_i) disable iff (!rst_n) init_done |-> row_counts_held);

  in_use_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(in_use_q) <= NumDescriptors);

  in_use_matches :
  assert property (@(posedge clk_i) disable iff (!rst_n) in_use_held);

  first_decision_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) first_held);

  second_decision_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) second_held);

  pipeline_matches :
  assert property (@(posedge clk_i) disable iff (!rst_n) pipeline_held);
`endif

  // REACHED STATES
  // A pointer is reused once the counter has handed out every pointer and a send has
  // returned one through the free RAM.
  logic reused_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reused_q <= 1'b0;
    end else if (enq_valid && 32'(u_qm.u_free.fresh_q) == NumDescriptors) begin
      reused_q <= 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      reach_all_held : cover (32'(in_use_q) == NumDescriptors);
      reach_reused_pointer : cover (reused_q);
      reach_all_held_after_reuse : cover (32'(in_use_q) == NumDescriptors && reused_q);
      reach_append_behind_send :
      cover (u_qm.apply_send && !u_qm.commit_i.link_valid && u_qm.record_hit);
    end
  end
`endif

endmodule
