// Proof harness of the queue manager: a free environment that keeps to the slot contract.
module qm_formal_tb
  import tu_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic         enq_go,
    input class_t       enq_class,
    input logic   [1:0] enq_length,
    input logic   [1:0] enq_color,
    input logic         s3_go,
    input logic         send_go,
    input class_t       send_class,
    input logic         squash_go,
    input logic         kill_go,
    input logic         send_port
);

  localparam tu_cfg_t Cfg = TuFormalCfg;
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned NumDescriptors = Cfg.NumDescriptors;
  localparam int unsigned ShadowWidth = $clog2(NumDescriptors);

  typedef logic [5:0] tag_t;  // handle of a packet, unique within the proof depth
  typedef logic [ShadowWidth-1:0] shadow_addr_t;
  typedef logic [ShadowWidth:0] shadow_count_t;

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

  // SHADOW QUEUES
  // One FIFO of tags per class, written at enqueue and popped at commit.
  tag_t shadow_q[NumClasses][NumDescriptors];
  length_t shadow_length_q[NumClasses][NumDescriptors];
  shadow_addr_t shadow_head_q[NumClasses];
  shadow_count_t shadow_count_q[NumClasses];
  tag_t next_tag_q;
  shadow_count_t in_use_q;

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
  shadow_count_t effective;
  logic head_known;
  link_t head;

  always_comb begin
    logic pop5;
    logic pop6;
    pop5 = s5_q.valid && s5_q.send && s5_q.class_id == send_class;
    pop6 = s6_q.valid && s6_q.send && s6_q.class_id == send_class;
    effective = shadow_count_t'(row[send_class].count) - shadow_count_t'(pop5) -
        shadow_count_t'(pop6);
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
    s4_choice.class_id = send_class;
    s4_choice.port = port_t'(send_port);
    if (send_go && 32'(send_class) < NumClasses && effective != '0 && head_known) begin
      s4_choice.send = 1'b1;
      s4_choice.pointer = head.next;
      s4_choice.length = head.next_length;
      s4_choice.link_valid = effective > shadow_count_t'(1);
    end
  end

  // DRIVE
  assign enq_valid = live && phase0 && enq_go && 32'(enq_class) < NumClasses &&
       32'(in_use_q) < NumDescriptors;
  assign enq = '{
          handle: HandleWidth'(next_tag_q),
          length: length_t'(enq_length) + 1'b1,
          queue: {subscriber_t'(0), enq_class},
          color: color_e'(enq_color == 2'd3 ? 2'd2 : enq_color)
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

  // SHADOW UPDATE
  logic commit_send;
  class_t commit_class;
  tag_t expect_tag_q;
  length_t expect_length_q;
  logic expect_dequeue_q;
  logic enq_slot_q;  // enqueue of this slot, not yet in the row during phase 1
  class_t enq_slot_class_q;

  assign commit_send  = commit_valid && s6_q.send;
  assign commit_class = s6_q.class_id;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      in_use_q <= '0;
      expect_dequeue_q <= 1'b0;
      enq_slot_q <= 1'b0;
      enq_slot_class_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        shadow_head_q[c]  <= '0;
        shadow_count_q[c] <= '0;
      end
    end else begin
      expect_dequeue_q <= commit_send;
      enq_slot_q <= enq_valid;
      enq_slot_class_q <= enq_class;
      if (commit_send) begin
        shadow_head_q[commit_class] <= shadow_head_q[commit_class] + 1'b1;
      end
      for (int c = 0; c < NumClasses; c++) begin
        shadow_count_q[c] <= shadow_count_q[c] + shadow_count_t'(enq_valid && enq_class == c) -
            shadow_count_t'(commit_send && commit_class == c);
      end
      if (enq_valid) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
      in_use_q <= in_use_q + shadow_count_t'(enq_valid) - shadow_count_t'(release_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid) begin
      shadow_q[enq_class][shadow_head_q[enq_class]+shadow_addr_t'(shadow_count_q[enq_class])] <=
          next_tag_q;
      shadow_length_q[enq_class][shadow_head_q[enq_class]+
          shadow_addr_t'(shadow_count_q[enq_class])] <= enq.length;
    end
    if (commit_send) begin
      expect_tag_q <= shadow_q[commit_class][shadow_head_q[commit_class]];
      expect_length_q <= s6_q.length;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      dequeue_when_sent : assert (dequeue_valid == expect_dequeue_q);
      release_with_dequeue : assert (release_valid == dequeue_valid);
      if (expect_dequeue_q) begin
        dequeue_in_order : assert (dequeue.handle == HandleWidth'(expect_tag_q));
        dequeue_length : assert (dequeue.length == expect_length_q);
      end
      if (commit_send) begin
        send_from_backlog : assert (shadow_count_q[commit_class] != '0);
      end
      if (live && phase0 && s4_request_q) begin
        for (int c = 0; c < NumClasses; c++) begin
          assert (shadow_count_t'(row[c].count) == shadow_count_q[c]);
          if (shadow_count_q[c] != '0) begin
            assert (row[c].head_length == shadow_length_q[c][shadow_head_q[c]]);
          end
        end
      end
      if (apply_rsp_valid) begin
        for (int c = 0; c < NumClasses; c++) begin

          assert (apply_rsp.backlog[c] == (shadow_count_q[c] !=
              shadow_count_t'(enq_slot_q && enq_slot_class_q == c)));
        end
      end
      in_use_bounded : assert (32'(in_use_q) <= NumDescriptors);
    end
  end

endmodule
