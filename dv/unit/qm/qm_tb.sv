// Queue manager testbench: drives the enqueue port and the decision pipeline against a queue model.
package qm_tb_pkg;
  import tu_pkg::*;

  localparam tu_cfg_t QmUnitCfg = '{
      NumQueues: 64,
      NumClasses: 8,
      NumSubscribers: 8,
      NumGroups: 1,
      NumPorts: 16,
      NumDescriptors: 64,
      NumMeters: 1,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };

`ifdef QM_PRODUCT
  localparam tu_cfg_t QmCfg = TuProductCfg;
  localparam string ConfigName = "product";
  localparam int unsigned RandomSlots = 20000;
`elsif QM_PROOF_SIZE
  localparam tu_cfg_t QmCfg = TuFormalCfg;
  localparam string ConfigName = "proof";
  localparam int unsigned RandomSlots = 20000;
`else
  localparam tu_cfg_t QmCfg = QmUnitCfg;
  localparam string ConfigName = "unit";
  localparam int unsigned RandomSlots = 40000;
`endif
endpackage

module qm_tb
  import tu_pkg::*;
  import qm_tb_pkg::*;
#(
    parameter tu_cfg_t Cfg = QmCfg
);

  localparam int unsigned NumQueues = Cfg.NumSubscribers * ClassSlots;
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned NumSubscribers = Cfg.NumSubscribers;
  localparam int unsigned NumDescriptors = Cfg.NumDescriptors;
  localparam int unsigned DefaultSeed = 32'h0051_7e5d;
  localparam int unsigned WatchdogSlots = 400000;

  // DUT
  logic clk;
  logic rst_n;
  logic phase;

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
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .phase_i           (phase),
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

  // CLOCK AND SLOT PHASE
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= ~phase;
    end
  end

  // MODEL
  typedef struct packed {
    handle_t handle;
    length_t length;
    color_e  color;
    port_t   port;  // admitting port, which the release returns
  } packet_t;

  typedef struct packed {
    logic        valid;
    subscriber_t subscriber;
    port_t       port;
    decision_e   kind;
    class_t      class_id;
    pointer_t    pointer;
    length_t     length;
    link_t       link;
    logic        link_valid;
  } decision_t;

  typedef struct {
    int unsigned slots;             // slots with traffic before the drain
    int unsigned enqueue_percent;   // chance of an enqueue per slot
    int unsigned decision_percent;  // chance of an S3 request per slot
    int unsigned send_percent;      // chance that S4 sends when it can
    int unsigned squash_percent;    // chance that S5 squashes
    int unsigned kill_percent;      // chance that S4 is killed
    int unsigned first_queue;
    int unsigned queue_count;       // queues used, from first_queue upward
    logic        sticky_class;      // S4 keeps to the class it sent last
    int unsigned reset_slot;        // reset in mid-traffic at this slot, 0 for none
    int unsigned fill_slots;        // enqueue-only window, 0 for continuous traffic
    int unsigned drain_slots;       // decision-only window that follows it
  } traffic_t;

  packet_t model_q[NumQueues][$];
  int unsigned in_use;
  int unsigned queued;  // packets in the model queues
  int unsigned next_handle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;

  // Counters of the cases that matter to the hazards.
  int unsigned sends;
  int unsigned append_behind;
  int unsigned same_slot_meet;
  int unsigned emptied_at_visit;
  int unsigned back_to_back;
  int unsigned full_seen;
  int unsigned empty_seen;
  logic was_full;

  // Pipeline of the decisions in flight.
  logic s4_request;
  subscriber_t s4_subscriber;
  decision_t s4_decision;
  decision_t s5_decision;
  decision_t s6_decision;
  decision_t last_send;

  // Expectations raised in phase 0 and checked in phase 1 or the next phase 0.
  logic expect_dequeue;
  packet_t expect_packet;
  queue_t expect_queue;
  port_t expect_port;
  logic expect_apply;
  apply_rsp_t expect_rsp;
  logic expect_activation;
  queue_t expect_activation_queue;

  function automatic queue_t queue_number(subscriber_t subscriber, class_t class_id);
    return {subscriber, class_id};
  endfunction

  // Queues in use are numbered densely over the configured classes.
  function automatic queue_t pick_queue(traffic_t traffic);
    int unsigned index;
    index = traffic.first_queue + $urandom % traffic.queue_count;
    return queue_number(subscriber_t'(index / NumClasses), class_t'(index % NumClasses));
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("%0t qm_tb error: %s", $time, message);
    end
  endtask

  // Kept as a count, because a sum over every queue in each slot dominates the
  // run time at the product size.
  function automatic int unsigned model_total();
    return queued;
  endfunction

  // RESET
  task automatic clear_drive();
    enq_valid = 1'b0;
    enq = '0;
    s3_valid = 1'b0;
    s3_req = '0;
    link_req_valid = 1'b0;
    link_req = '0;
    s5_valid = 1'b0;
    s5_rsp = '0;
    commit_valid = 1'b0;
    commit = '0;
  endtask

  task automatic clear_model();
    for (int q = 0; q < NumQueues; q++) begin
      model_q[q].delete();
    end
    in_use = 0;
    queued = 0;
    s4_request = 1'b0;
    s4_decision = '0;
    s5_decision = '0;
    s6_decision = '0;
    last_send = '0;
    expect_dequeue = 1'b0;
    expect_apply = 1'b0;
    expect_activation = 1'b0;
  endtask

  task automatic apply_reset();
    clear_drive();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    clear_model();
    for (int unsigned waited = 0; !init_done; waited++) begin
      @(posedge clk);
      #1;
      if (enq_valid || s3_valid || commit_valid) fail("drive during initialization");
      // The sweep visits each queue row once, so twice the rows is a generous bound.
      if (waited > 2 * QmCfg.NumQueues + 100) begin
        $fatal(1, "qm_tb watchdog: initialization did not end after %0d cycles", waited);
      end
    end
    // Start on a slot boundary so phase 0 comes next.
    while (phase != 1'b1) begin
      @(posedge clk);
      #1;
    end
  endtask

  // PHASE 0
  // Order within the phase follows the queue manager: S4 reads the row as of the end of the
  // last slot, then the commit is applied, then the enqueue.
  task automatic phase0_step(traffic_t traffic, logic enqueue_on);
    int unsigned count_in_flight[ClassSlots];
    logic head_known[ClassSlots];
    pointer_t head_pointer[ClassSlots];
    length_t head_length[ClassSlots];
    int unsigned effective[ClassSlots];
    class_t eligible[$];
    queue_t queue;

    // Activation of the last slot's enqueue.
    if (activation_valid != expect_activation) begin
      fail($sformatf("activation %0b, expected %0b", activation_valid, expect_activation));
    end else if (activation_valid && activation.queue != expect_activation_queue) begin
      fail($sformatf(
           "activation of queue %0d, expected %0d", activation.queue, expect_activation_queue));
    end
    expect_activation = 1'b0;

    // S4: check the row against the model and choose a class.
    s4_decision = '0;
    if (s4_request) begin
      for (int c = 0; c < ClassSlots; c++) begin
        queue = queue_number(s4_subscriber, class_t'(c));
        if (c >= NumClasses) begin
          if (row[c] != '0) fail($sformatf("row class %0d beyond the configuration", c));
          continue;
        end
        if (32'(row[c].count) != model_q[queue].size()) begin
          fail(
              $sformatf(
              "row count of queue %0d is %0d, model %0d", queue, row[c].count, model_q[queue].size()
              ));
        end else if (row[c].count != 0 && row[c].head_length != model_q[queue][0].length) begin
          fail($sformatf("row head length of queue %0d", queue));
        end
        count_in_flight[c] = 0;
        head_known[c] = 1'b1;
        head_pointer[c] = row[c].head;
        head_length[c] = row[c].head_length;
        // Older pop first, so the younger one's link wins.
        if (s6_decision.valid && s6_decision.kind == DecSend &&
            s6_decision.subscriber == s4_subscriber && s6_decision.class_id == class_t'(c)) begin
          count_in_flight[c]++;
          head_known[c]   = s6_decision.link_valid;
          head_pointer[c] = s6_decision.link.next;
          head_length[c]  = s6_decision.link.next_length;
        end
        if (s5_decision.valid && s5_decision.kind == DecSend &&
            s5_decision.subscriber == s4_subscriber && s5_decision.class_id == class_t'(c)) begin
          count_in_flight[c]++;
          head_known[c]   = s5_decision.link_valid;
          head_pointer[c] = s5_decision.link.next;
          head_length[c]  = s5_decision.link.next_length;
        end
        effective[c] = 32'(row[c].count) - count_in_flight[c];
        if (effective[c] > 0 && head_known[c]) eligible.push_back(class_t'(c));
      end

      s4_decision.valid = 1'b1;
      s4_decision.subscriber = s4_subscriber;
      s4_decision.port = port_t'($urandom % MaxPorts);
      s4_decision.class_id = class_t'($urandom % NumClasses);
      s4_decision.kind = eligible.size() == 0 ? DecIdle : chance(50) ? DecSkip : DecRotate;
      if (eligible.size() != 0 && chance(traffic.send_percent)) begin
        class_t chosen;
        chosen = eligible[$urandom%eligible.size()];
        if (traffic.sticky_class && last_send.valid && last_send.subscriber == s4_subscriber) begin
          foreach (eligible[i]) begin
            if (eligible[i] == last_send.class_id) chosen = last_send.class_id;
          end
        end
        s4_decision.kind = DecSend;
        s4_decision.class_id = chosen;
        s4_decision.pointer = head_pointer[chosen];
        s4_decision.length = head_length[chosen];
        s4_decision.link_valid = effective[chosen] >= 2;
        link_req_valid = 1'b1;
        link_req = head_pointer[chosen];
        if (effective[chosen] == 1) emptied_at_visit++;
        if (s5_decision.valid && s5_decision.kind == DecSend &&
            s5_decision.subscriber == s4_subscriber && s5_decision.class_id == chosen) begin
          back_to_back++;
        end
      end
    end

    // S5: the descriptor of a send is read before the commit.
    if (s5_decision.valid) begin
      s5_valid = 1'b1;
      s5_rsp.kind = s5_decision.kind;
      s5_rsp.pointer = s5_decision.pointer;
    end

    // S6: commit the oldest decision.
    expect_apply   = 1'b0;
    expect_dequeue = 1'b0;
    if (s6_decision.valid) begin
      commit_valid = 1'b1;
      commit = '{
          kind: s6_decision.kind,
          tier: TierCommitted,
          subscriber: s6_decision.subscriber,
          class_id: s6_decision.class_id,
          group: '0,
          port: s6_decision.port,
          pointer: s6_decision.pointer,
          length: s6_decision.length,
          link: s6_decision.link,
          link_valid: s6_decision.link_valid,
          strict: 1'b0
      };
      if (s6_decision.kind == DecSend) begin
        queue = queue_number(s6_decision.subscriber, s6_decision.class_id);
        sends++;
        if (model_q[queue].size() == 0) begin
          fail($sformatf("send from empty model queue %0d", queue));
        end else begin
          expect_packet = model_q[queue].pop_front();
          queued--;
          expect_dequeue = 1'b1;
          expect_queue = queue;
          expect_port = s6_decision.port;
          if (expect_packet.length != s6_decision.length) begin
            fail($sformatf(
                 "queue %0d head length %0d, model %0d",
                 queue,
                 s6_decision.length,
                 expect_packet.length
                 ));
          end
          if (!s6_decision.link_valid && model_q[queue].size() != 0) append_behind++;
        end
      end
      expect_apply = 1'b1;
      expect_rsp.subscriber = s6_decision.subscriber;
      expect_rsp.backlog = '0;
      for (int c = 0; c < NumClasses; c++) begin
        expect_rsp.backlog[c] = model_q[queue_number(s6_decision.subscriber, class_t'(c))].size() !=
            0;
      end
    end

    // E4: enqueue while a descriptor is free.
    if (enqueue_on && chance(traffic.enqueue_percent) && in_use < NumDescriptors) begin
      packet_t packet;
      queue = pick_queue(traffic);
      packet.handle = next_handle++;
      packet.length = length_t'(1 + $urandom % Cfg.MaxPacketBytes);
      packet.color = color_e'($urandom % 3);
      packet.port = port_t'($urandom);
      enq_valid = 1'b1;
      enq = '{
          handle: packet.handle,
          length: packet.length,
          queue: queue,
          color: packet.color,
          port: packet.port
      };
      expect_activation = model_q[queue].size() == 0;
      expect_activation_queue = queue;
      if (s6_decision.valid && s6_decision.kind == DecSend && queue == queue_number(
              s6_decision.subscriber, s6_decision.class_id
          )) begin
        same_slot_meet++;
      end
      model_q[queue].push_back(packet);
      queued++;
      in_use++;
    end
  endtask

  // PHASE 1
  task automatic phase1_step(traffic_t traffic, logic decide_on);
    logic squash;

    // Apply results.
    if (dequeue_valid != expect_dequeue) begin
      fail($sformatf("dequeue %0b, expected %0b", dequeue_valid, expect_dequeue));
    end else if (dequeue_valid) begin
      if (dequeue.handle != expect_packet.handle || dequeue.length != expect_packet.length ||
          dequeue.color != expect_packet.color || dequeue.queue != expect_queue ||
          dequeue.port != expect_port) begin
        fail($sformatf(
             "dequeue handle %0d queue %0d, expected handle %0d queue %0d",
             dequeue.handle,
             dequeue.queue,
             expect_packet.handle,
             expect_queue
             ));
      end
    end
    if (release_valid != expect_dequeue) begin
      fail("release without a dequeue");
    end else if (release_valid) begin
      if (release_desc.queue != expect_queue || release_desc.length != expect_packet.length ||
          release_desc.port != expect_packet.port) begin
        fail("release fields");
      end
      in_use--;
    end
    if (apply_rsp_valid != expect_apply) begin
      fail($sformatf("apply response %0b, expected %0b", apply_rsp_valid, expect_apply));
    end else if (apply_rsp_valid && apply_rsp != expect_rsp) begin
      fail($sformatf(
           "backlog %b of subscriber %0d, expected %b",
           apply_rsp.backlog,
           apply_rsp.subscriber,
           expect_rsp.backlog
           ));
    end
    expect_dequeue = 1'b0;
    expect_apply   = 1'b0;

    // S4: the link read returns.
    if (s4_decision.valid && s4_decision.kind == DecSend) begin
      s4_decision.link = link;
      last_send = s4_decision;
    end

    // S5: squash, which also kills the younger decision of the same subscriber.
    squash = s5_decision.valid && chance(traffic.squash_percent);
    if (squash && s4_decision.valid && s4_decision.subscriber == s5_decision.subscriber) begin
      s4_decision.valid = 1'b0;
    end
    if (s4_decision.valid && chance(traffic.kill_percent)) begin
      s4_decision.valid = 1'b0;
    end

    // S3 request for a subscriber of the traffic's queues.
    s4_request = 1'b0;
    if (decide_on) begin
      if (chance(traffic.decision_percent)) begin
        queue_t queue;
        queue = pick_queue(traffic);
        s3_valid = 1'b1;
        s3_req = '0;
        s3_req.subscriber = queue[QueueWidth-1:ClassWidth];
        s4_request = 1'b1;
        s4_subscriber = s3_req.subscriber;
      end
    end

    // Slot boundary.
    s6_decision = squash ? '0 : s5_decision;
    s5_decision = s4_decision;
  endtask

  // CASE RUNNER
  task automatic run_case(string name, traffic_t traffic);
    int unsigned slot;
    int unsigned case_errors;
    errors = 0;
    sends = 0;
    append_behind = 0;
    same_slot_meet = 0;
    emptied_at_visit = 0;
    back_to_back = 0;
    full_seen = 0;
    empty_seen = 0;
    was_full = 1'b0;
    apply_reset();

    slot = 0;
    forever begin
      logic traffic_on;
      logic fill_window;
      traffic_on = slot < traffic.slots;
      fill_window = traffic.fill_slots == 0 ||
          slot % (traffic.fill_slots + traffic.drain_slots) < traffic.fill_slots;
      if (!traffic_on && model_total() == 0 && !s4_request && !s5_decision.valid &&
          !s6_decision.valid && !expect_activation) begin
        break;
      end
      if (slot >= WatchdogSlots) begin
        fail($sformatf("watchdog after %0d slots with %0d packets queued", slot, model_total()));
        break;
      end
      if (traffic.reset_slot != 0 && slot == traffic.reset_slot) begin
        apply_reset();
        traffic.reset_slot = 0;
      end

      @(posedge clk);
      #1;
      clear_drive();
      if (phase != 1'b0) fail("slot out of step");
      phase0_step(traffic, traffic_on && fill_window);

      @(posedge clk);
      #1;
      clear_drive();
      phase1_step(traffic,
                  traffic_on ? (traffic.fill_slots == 0 || !fill_window) : model_total() != 0);
      if (in_use == NumDescriptors && !was_full) begin
        full_seen++;
        was_full = 1'b1;
      end
      if (in_use == 0 && was_full) begin
        empty_seen++;
        was_full = 1'b0;
      end
      slot++;
    end

    @(posedge clk);
    #1;
    clear_drive();
    if (in_use != 0) fail($sformatf("%0d descriptors still in use after the drain", in_use));

    case_errors = errors;
    if (case_errors == 0) begin
      passed++;
      $display(
          "PASS %s (%s): %0d slots, %0d sends, %0d append-behind, %0d same-slot, %0d emptied, %0d back-to-back",
          name, ConfigName, slot, sends, append_behind, same_slot_meet, emptied_at_visit,
          back_to_back);
    end else begin
      failed++;
      $display("FAIL %s (%s): %0d errors", name, ConfigName, case_errors);
    end
  endtask

  // A case that must reach a hazard fails when it never did.
  task automatic require(string name, logic condition);
    if (!condition) begin
      $display("FAIL %s (%s): the case never reached its hazard", name, ConfigName);
      passed--;
      failed++;
    end
  endtask

  // CASES
  function automatic bit selected(string name);
    if (chosen_case == name) case_found = 1'b1;
    return chosen_case == "" || chosen_case == name;
  endfunction

  initial begin
    int unsigned seed;
    traffic_t traffic;
    logic case_passed;

    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    if (!$value$plusargs("CASE=%s", chosen_case)) chosen_case = "";
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    next_handle = 1;
    rst_n = 1'b1;
    clear_drive();

    // Random traffic over every queue, one enqueue and one decision per slot.
    if (selected("random_all_queues")) begin
      traffic = '{
          slots: RandomSlots,
          enqueue_percent: 100,
          decision_percent: 100,
          send_percent: 90,
          squash_percent: 5,
          kill_percent: 3,
          first_queue: 0,
          queue_count: NumSubscribers * NumClasses,
          sticky_class: 1'b0,
          reset_slot: 0,
          fill_slots: 0,
          drain_slots: 0
      };
      run_case("random_all_queues", traffic);
    end

    // One queue, enqueue and dequeue in the same and adjacent slots.
    if (selected("append_behind_one_queue")) begin
      traffic = '{
          slots: RandomSlots / 4,
          enqueue_percent: 60,
          decision_percent: 100,
          send_percent: 100,
          squash_percent: 3,
          kill_percent: 0,
          first_queue: 0,
          queue_count: 1,
          sticky_class: 1'b1,
          reset_slot: 0,
          fill_slots: 0,
          drain_slots: 0
      };
      run_case("append_behind_one_queue", traffic);
      case_passed = append_behind != 0 && same_slot_meet != 0;
      require("append_behind_one_queue", case_passed);
    end

    // Two queues of one subscriber that keep emptying at their visit.
    if (selected("empty_at_visit")) begin
      traffic = '{
          slots: RandomSlots / 4,
          enqueue_percent: 30,
          decision_percent: 100,
          send_percent: 100,
          squash_percent: 0,
          kill_percent: 0,
          first_queue: 0,
          queue_count: 2,
          sticky_class: 1'b0,
          reset_slot: 0,
          fill_slots: 0,
          drain_slots: 0
      };
      run_case("empty_at_visit", traffic);
      require("empty_at_visit", emptied_at_visit != 0);
    end

    // Every descriptor in use, then all freed, twice so the free list is used after the counter.
    if (selected("all_descriptors") && NumDescriptors <= 4096) begin
      traffic = '{
          slots: NumDescriptors * 2,
          enqueue_percent: 100,
          decision_percent: 0,
          send_percent: 0,
          squash_percent: 0,
          kill_percent: 0,
          first_queue: 0,
          queue_count: NumSubscribers * NumClasses,
          sticky_class: 1'b0,
          reset_slot: 0,
          fill_slots: 0,
          drain_slots: 0
      };
      traffic.slots = 2 * (NumDescriptors * 5 + 16);
      traffic.decision_percent = 100;
      traffic.send_percent = 100;
      traffic.fill_slots = NumDescriptors + 16;
      traffic.drain_slots = NumDescriptors * 4;
      run_case("all_descriptors", traffic);
      require("all_descriptors", full_seen >= 2 && empty_seen >= 2);
    end

    // One queue backlogged and served at one packet per slot through the S4 link loop.
    if (selected("back_to_back_one_queue")) begin
      traffic = '{
          slots: RandomSlots / 4,
          enqueue_percent: 100,
          decision_percent: 100,
          send_percent: 100,
          squash_percent: 0,
          kill_percent: 0,
          first_queue: 0,
          queue_count: 1,
          sticky_class: 1'b1,
          reset_slot: 0,
          fill_slots: 0,
          drain_slots: 0
      };
      traffic.fill_slots = NumDescriptors + 16;
      traffic.drain_slots = NumDescriptors + 16;
      run_case("back_to_back_one_queue", traffic);
      require("back_to_back_one_queue", back_to_back * 10 >= sends * 9);
    end

    // Reset with traffic in flight, then traffic again from a clean state.
    if (selected("reset_mid_traffic")) begin
      traffic = '{
          slots: RandomSlots / 4,
          enqueue_percent: 90,
          decision_percent: 90,
          send_percent: 80,
          squash_percent: 5,
          kill_percent: 5,
          first_queue: 0,
          queue_count: NumSubscribers * NumClasses,
          sticky_class: 1'b0,
          reset_slot: RandomSlots / 8,
          fill_slots: 0,
          drain_slots: 0
      };
      run_case("reset_mid_traffic", traffic);
    end

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed++;
    end
    $display("qm-tally %0d %0d", passed, failed);
    $finish;
  end

endmodule
