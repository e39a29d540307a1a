// Unit bench of the class scheduler against a transaction-level model of the class DRR.
module tb_class;
  import tu_pkg::*;

  localparam tu_cfg_t BenchCfg = '{
      NumQueues: 128,
      NumClasses: 8,
      NumSubscribers: 16,
      NumGroups: 4,
      NumPorts: 4,
      NumDescriptors: 4096,
      NumMeters: 16,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };

  localparam int Subscribers = 16;
  localparam int Ports = 4;
  localparam int Pointers = 4096;
  localparam int DeficitLimit = (1 << ClassQuantumWidth) - 1;
  localparam int WatchdogCycles = 4_000_000;
  localparam int unsigned BenchSeed = 32'h00c1_a55e;

  typedef struct packed {
    pointer_t pointer;
    length_t  length;
  } packet_t;

  // Decision as the bench pipeline carries it from S4 to apply.
  typedef struct {
    bit         valid;
    int         subscriber;
    class_req_t request;
    class_rsp_t expected;
    int         saved_deficit[ClassSlots];
    int         saved_visit;
  } decision_t;

  // Traffic of one test.
  typedef struct {
    int slots;
    int first_subscriber;
    int subscriber_count;
    bit [ClassSlots-1:0] refill;  // classes kept backlogged
    int depth;
    int request_percent;
    int kill_percent;
    int squash_percent;
    bit node_sequence;  // squash only sends and kill every younger decision of the port
    int rotate_percent;
    int strict_tier_percent;
    int node_strict_percent;
    int pause_percent;  // chance per slot that one pause bit flips
    int config_percent;  // chance per slot of a class table write
    bit small_quanta;  // table writes only to classes 0 to 3 with small quanta
    int sizes[4];
  } traffic_t;

  // CLOCK, RESET AND SLOT PHASE
  logic clk = 1'b0;
  logic rst_n;
  logic phase;

  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= ~phase;
  end

  // DEVICE UNDER TEST
  logic                                      init_done;
  logic                                      table_req_valid;
  table_req_t                                table_req;
  logic                                      table_rsp_valid;
  table_rsp_t                                table_rsp;
  logic                                      node_taken;
  logic                                      write_done;
  logic                                      four_write_done;
  logic       [MaxPorts-1:0][ClassSlots-1:0] pause;
  logic                                      s3_valid;
  class_req_t                                s3_req;
  queue_row_t                                row;
  logic                                      link_req_valid;
  pointer_t                                  link_req;
  link_t                                     link;
  logic                                      s4_valid;
  class_rsp_t                                s4_rsp;
  logic                                      s4_kill;
  logic                                      s5_squash;
  logic                                      commit_valid;
  commit_t                                   commit;

  tu_class_sched #(
      .Cfg(BenchCfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .init_done_o      (init_done),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(table_rsp_valid),
      .table_rsp_o      (table_rsp),
      .node_taken_i     (node_taken),
      .write_done_o     (write_done),
      .pause_i          (pause),
      .s3_valid_i       (s3_valid),
      .s3_req_i         (s3_req),
      .row_i            (row),
      .link_req_valid_o (link_req_valid),
      .link_req_o       (link_req),
      .link_i           (link),
      .s4_valid_o       (s4_valid),
      .s4_rsp_o         (s4_rsp),
      .s4_kill_i        (s4_kill),
      .s5_squash_i      (s5_squash),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit)
  );

  // FOUR-CLASS COPY
  // A copy built for four classes takes the same inputs. While work and table
  // writes stay in classes 0 to 3, every output must match the eight-class build.
  // It is held in reset outside its own case, where the decisions follow the
  // eight-class build and would trip its assertions.
  function automatic tu_cfg_t four_class_cfg();
    tu_cfg_t cfg = BenchCfg;
    cfg.NumClasses = 4;
    return cfg;
  endfunction

  localparam tu_cfg_t FourClassCfg = four_class_cfg();

  logic       four_init_done;
  logic       four_table_rsp_valid;
  table_rsp_t four_table_rsp;
  logic       four_link_req_valid;
  pointer_t   four_link_req;
  logic       four_s4_valid;
  class_rsp_t four_s4_rsp;
  bit         four_enable = 1'b0;
  bit         lockstep = 1'b0;
  int         lockstep_mismatches;

  tu_class_sched #(
      .Cfg(FourClassCfg)
  ) dut_four (
      .clk_i            (clk),
      .rst_ni           (rst_n && four_enable),
      .phase_i          (phase),
      .init_done_o      (four_init_done),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(four_table_rsp_valid),
      .table_rsp_o      (four_table_rsp),
      .node_taken_i     (node_taken),
      .write_done_o     (four_write_done),
      .pause_i          (pause),
      .s3_valid_i       (s3_valid),
      .s3_req_i         (s3_req),
      .row_i            (row),
      .link_req_valid_o (four_link_req_valid),
      .link_req_o       (four_link_req),
      .link_i           (link),
      .s4_valid_o       (four_s4_valid),
      .s4_rsp_o         (four_s4_rsp),
      .s4_kill_i        (s4_kill),
      .s5_squash_i      (s5_squash),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit)
  );

  always @(negedge clk) begin
    if (lockstep && rst_n && {four_write_done, four_init_done, four_table_rsp_valid, four_table_rsp,
        four_link_req_valid, four_link_req, four_s4_valid, four_s4_rsp} !== {write_done, init_done,
        table_rsp_valid, table_rsp, link_req_valid, link_req, s4_valid, s4_rsp}) begin
      lockstep_mismatches++;
      fail("four-class build differs from the eight-class build");
    end
  end

  // QUEUE MANAGER MODEL
  packet_t lists[Subscribers][ClassSlots][$];
  bit in_flight[Subscribers][ClassSlots][$];  // link_valid of each pop not yet applied
  link_t link_memory[1 << PointerWidth];
  pointer_t free_pointers[$];

  // CLASS DRR MODEL
  int model_deficit[Subscribers][ClassSlots];
  int model_visit[Subscribers];
  int model_quantum[Subscribers][ClassSlots];
  bit model_strict[Subscribers][ClassSlots];

  // BENCH STATE
  decision_t at_s4;
  decision_t at_s5;
  decision_t at_s6;
  int errors;
  int passed_tests;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;
  int failed_tests;
  longint sent_bytes[ClassSlots];
  int sent_packets[ClassSlots];
  int skips;
  int sends;
  int paused_sends;
  int cycles;
  bit table_pending;
  bit table_write_pending;
  int table_subscriber;
  int table_class;
  int table_quantum;
  bit table_strict;
  int table_responses;
  table_rsp_t last_table_rsp;
  pointer_t link_request_q;
  int trace_class[$];

  // NODE SCHEDULER
  // The node scheduler takes each class write node_delay cycles after its request, at the
  // earliest in the cycle after it. It waits for write_done in the block, but here it may
  // also come first, so that the answer is checked in either order. node_seen records a
  // take since the last answer.
  int node_delay = 1;
  int node_countdown;
  bit node_seen;
  int write_dones;

  always @(posedge clk) begin
    if (rst_n && write_done) write_dones++;
  end

  always @(posedge clk) begin
    node_taken <= 1'b0;
    if (node_taken) node_seen = 1'b1;
    if (!rst_n) begin
      node_countdown = 0;
    end else if (table_req_valid && table_req.table_id == TableClass && table_req.write
        && !table_req.check) begin
      node_countdown = node_delay - 1;
      if (node_countdown == 0) node_taken <= 1'b1;
    end else if (node_countdown > 0) begin
      node_countdown--;
      if (node_countdown == 0) node_taken <= 1'b1;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", cycles);
      $display("class: %0d passed, %0d failed", passed_tests, failed_tests + 1);
      $fatal(1);
    end
  end

  function automatic int recip_of(int quantum);
    return int'(((64'd1 << ClassRecipShift) + 64'(quantum) - 1) / 64'(quantum));
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("  error at cycle %0d: %s", cycles, message);
  endfunction

  // SLOT TIMING
  // Inputs change just after a clock edge and outputs are sampled just before the next.
  task automatic next_cycle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic idle_inputs();
    table_req_valid = 1'b0;
    s3_valid = 1'b0;
    s4_kill = 1'b0;
    s5_squash = 1'b0;
    commit_valid = 1'b0;
  endtask

  task automatic reset_bench();
    idle_inputs();
    table_req = '0;
    s3_req = '0;
    row = '0;
    link = '0;
    commit = '0;
    pause = '0;
    rst_n = 1'b0;
    for (int s = 0; s < Subscribers; s++) begin
      model_visit[s] = 0;
      for (int c = 0; c < ClassSlots; c++) begin
        lists[s][c].delete();
        in_flight[s][c].delete();
        model_deficit[s][c] = 0;
        model_quantum[s][c] = 1536;
        model_strict[s][c]  = 1'b0;
      end
    end
    free_pointers.delete();
    for (int p = 0; p < Pointers; p++) free_pointers.push_back(pointer_t'(p));
    at_s4.valid = 1'b0;
    at_s5.valid = 1'b0;
    at_s6.valid = 1'b0;
    errors = 0;
    skips = 0;
    sends = 0;
    paused_sends = 0;
    table_pending = 1'b0;
    table_write_pending = 1'b0;
    table_responses = 0;
    trace_class.delete();
    for (int c = 0; c < ClassSlots; c++) begin
      sent_bytes[c]   = 0;
      sent_packets[c] = 0;
    end
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    while (!init_done) next_cycle();
    while (!phase) next_cycle();
  endtask

  // QUEUES
  function automatic void enqueue(int subscriber, int class_id, int length);
    packet_t packet;
    int size = lists[subscriber][class_id].size();
    if (free_pointers.size() == 0) return;
    packet.pointer = free_pointers.pop_front();
    packet.length  = length_t'(length);
    if (size > 0) begin
      link_memory[lists[subscriber][class_id][size-1].pointer] = '{
          next: packet.pointer,
          next_length: packet.length
      };
    end
    lists[subscriber][class_id].push_back(packet);
  endfunction

  function automatic int effective_size(int subscriber, int class_id);
    return lists[subscriber][class_id].size() - in_flight[subscriber][class_id].size();
  endfunction

  function automatic queue_row_t row_of(int subscriber);
    queue_row_t result = '0;
    for (int c = 0; c < ClassSlots; c++) begin
      int size = lists[subscriber][c].size();
      result[c].count = count_t'(size);
      if (size > 0) begin
        result[c].head = lists[subscriber][c][0].pointer;
        result[c].head_length = lists[subscriber][c][0].length;
        result[c].tail = lists[subscriber][c][size-1].pointer;
      end
    end
    return result;
  endfunction

  // CLASS DRR MODEL
  // Written from the class policy. Strict classes go first, highest number first, then
  // DRR from the visit pointer with the rounds of an empty round trip done at once.
  function automatic void model_decide(input int s, input class_req_t request,
                                       input class_mask_t paused, output class_rsp_t expected,
                                       output int deficit[ClassSlots], output int visit);
    int size[ClassSlots];
    int head_length[ClassSlots];
    pointer_t head[ClassSlots];
    bit ready[ClassSlots];
    bit backlog[ClassSlots];
    bit in_tier[ClassSlots];
    bit strict_only;
    int served = -1;
    int best_rounds;
    int chosen = -1;
    bit ahead;
    class_mask_t ready_after;
    class_mask_t active_after;
    class_mask_t paused_classes;

    expected = '0;
    expected.kind = DecIdle;
    strict_only = request.tier == TierStrict && !request.node_strict;
    for (int c = 0; c < ClassSlots; c++) begin
      int pops = in_flight[s][c].size();
      bit known = pops == 0 || in_flight[s][c][pops-1];
      deficit[c] = model_deficit[s][c];
      size[c] = effective_size(s, c);
      backlog[c] = size[c] > 0;
      ready[c] = backlog[c] && known && !paused[c];
      in_tier[c] = !strict_only || model_strict[s][c];
      head_length[c] = 0;
      head[c] = '0;
      if (ready[c]) begin
        head_length[c] = int'(lists[s][c][pops].length);
        head[c] = lists[s][c][pops].pointer;
      end
    end
    visit = model_visit[s];

    if (request.rotate) begin
      expected.kind = DecRotate;
    end else begin
      for (int c = 0; c < ClassSlots; c++) begin
        if (ready[c] && model_strict[s][c]) served = c;
      end
      if (served < 0 && !strict_only) begin
        if (ready[visit] && !model_strict[s][visit] && deficit[visit] >= head_length[visit]) begin
          served = visit;
        end else begin
          best_rounds = 1 << 30;
          for (int step = 1; step <= ClassSlots; step++) begin
            int c = (visit + step) % ClassSlots;
            if (ready[c] && !model_strict[s][c]) begin
              int need = head_length[c] - deficit[c];
              int rounds = (need + model_quantum[s][c] - 1) / model_quantum[s][c];
              if (rounds < 1) rounds = 1;
              if (rounds < best_rounds) begin
                best_rounds = rounds;
                chosen = c;
              end
            end
          end
          if (chosen >= 0) begin
            ahead = 1'b1;
            for (int step = 1; step <= ClassSlots; step++) begin
              int c = (visit + step) % ClassSlots;
              if (ready[c] && !model_strict[s][c]) begin
                if (c == chosen) begin
                  deficit[c] += best_rounds * model_quantum[s][c];
                  ahead = 1'b0;
                end else begin
                  deficit[c] += (ahead ? best_rounds : best_rounds - 1) * model_quantum[s][c];
                end
              end
            end
            visit = chosen;
            if (best_rounds == 1) begin
              served = chosen;
            end else begin
              expected.kind = DecSkip;
              expected.class_id = class_t'(chosen);
            end
          end
        end
      end

      if (served >= 0) begin
        int pops = in_flight[s][served].size();
        expected.kind = DecSend;
        expected.class_id = class_t'(served);
        expected.pointer = head[served];
        expected.length = length_t'(head_length[served]);
        expected.link_valid = size[served] >= 2;
        expected.strict = model_strict[s][served];
        if (expected.link_valid) begin
          expected.link = '{
              next: lists[s][served][pops+1].pointer,
              next_length: lists[s][served][pops+1].length
          };
        end
        if (model_strict[s][served] || size[served] == 1) begin
          deficit[served] = 0;
        end else begin
          deficit[served] -= head_length[served];
          if (deficit[served] > DeficitLimit) deficit[served] = DeficitLimit;
        end
      end
    end

    // Tier summary after the decision
    for (int c = 0; c < ClassSlots; c++) begin
      ready_after[c] = ready[c] && in_tier[c];
      active_after[c] = backlog[c] && !paused[c] && in_tier[c];
      paused_classes[c] = backlog[c] && paused[c] && in_tier[c];
    end
    if (served >= 0) begin
      ready_after[served]  = in_tier[served] && size[served] >= 2;
      active_after[served] = in_tier[served] && size[served] >= 2;
    end
    expected.tier_drained = ready_after == '0;
    expected.tier_paused = ready_after == '0 && active_after == '0 && paused_classes != '0;
    expected.paused_classes = paused_classes;
  endfunction

  function automatic void compare_response(decision_t decision);
    class_rsp_t expected = decision.expected;
    class_rsp_t actual = s4_rsp;
    bit same;
    same = actual.kind == expected.kind && actual.tier_drained == expected.tier_drained
        && actual.tier_paused == expected.tier_paused
        && actual.paused_classes == expected.paused_classes;
    if (expected.kind == DecSend || expected.kind == DecSkip) begin
      same &= actual.class_id == expected.class_id;
    end
    if (expected.kind == DecSend) begin
      same &= actual.pointer == expected.pointer && actual.length == expected.length
          && actual.link_valid == expected.link_valid && actual.strict == expected.strict;
      if (expected.link_valid) same &= actual.link == expected.link;
    end
    if (!same) begin
      fail($sformatf(
           "subscriber %0d: expected %s class %0d length %0d drained %0d paused %0d, got %s class %0d length %0d drained %0d paused %0d",
           decision.subscriber,
           expected.kind.name(),
           expected.class_id,
           expected.length,
           expected.tier_drained,
           expected.tier_paused,
           actual.kind.name(),
           actual.class_id,
           actual.length,
           actual.tier_drained,
           actual.tier_paused
           ));
    end
  endfunction

  // TABLE ACCESS
  task automatic table_command(int index, bit write, int quantum, bit strict);
    class_entry_t entry;
    entry = '0;
    entry.quantum = ClassQuantumWidth'(quantum);
    entry.strict = strict;
    entry.recip = ClassRecipWidth'(recip_of(quantum));
    table_req = '{
        table_id: TableClass,
        index: TableIndexWidth'(index),
        write: write,
        clear: 1'b0,
        check: 1'b0,
        data: TableDataWidth'(entry)
    };
    table_req_valid = 1'b1;
    table_pending = 1'b1;
    table_write_pending = write && index < ClassSlots * Subscribers;
    table_subscriber = index / ClassSlots;
    table_class = index % ClassSlots;
    table_quantum = quantum;
    table_strict = strict;
  endtask

  function automatic void table_response();
    if (!table_pending) fail("table response without a request");
    table_responses++;
    last_table_rsp = table_rsp;
    if (table_write_pending && table_rsp.status == TableOk) begin
      model_quantum[table_subscriber][table_class] = table_quantum;
      model_strict[table_subscriber][table_class]  = table_strict;
    end
    table_pending = 1'b0;
    table_write_pending = 1'b0;
  endfunction

  // One command with traffic stopped, answered within a few cycles.
  task automatic table_access(int index, bit write, int quantum, bit strict);
    int waited = 0;
    next_cycle();
    table_command(index, write, quantum, strict);
    next_cycle();
    table_req_valid = 1'b0;
    while (!table_rsp_valid && waited < 20) begin
      next_cycle();
      waited++;
    end
    if (!table_rsp_valid) fail("no table response");
    else table_response();
    next_cycle();
    if (table_rsp_valid) fail("second table response");
    while (!phase) next_cycle();
  endtask

  task automatic set_class(int subscriber, int class_id, int quantum, bit strict);
    table_access(subscriber * ClassSlots + class_id, 1'b1, quantum, strict);
  endtask

  // DECISION PIPELINE
  // One slot of the node scheduler and queue manager around the class scheduler.
  task automatic run_slot(traffic_t traffic, bit new_request, int subscriber, class_req_t request);
    bit squash;
    bit kill;
    int deficit[ClassSlots];
    int visit;
    class_mask_t paused;

    // PHASE 0
    next_cycle();
    table_req_valid = 1'b0;
    s3_valid = 1'b0;
    s4_kill = 1'b0;
    s5_squash = 1'b0;
    if (phase) fail("slot out of step");
    if (table_rsp_valid) table_response();

    if (at_s4.valid) begin
      row = row_of(at_s4.subscriber);
      paused = pause[at_s4.request.port];
      model_decide(at_s4.subscriber, at_s4.request, paused, at_s4.expected, deficit, visit);
    end

    // S6 apply
    if (at_s6.valid) begin
      commit_valid = 1'b1;
      commit = '0;
      commit.kind = at_s6.expected.kind;
      commit.subscriber = subscriber_t'(at_s6.subscriber);
      commit.class_id = at_s6.expected.class_id;
      commit.pointer = at_s6.expected.pointer;
      commit.length = at_s6.expected.length;
      if (at_s6.expected.kind == DecSend) begin
        int c = int'(at_s6.expected.class_id);
        packet_t packet = lists[at_s6.subscriber][c].pop_front();
        void'(in_flight[at_s6.subscriber][c].pop_front());
        if (packet.pointer != at_s6.expected.pointer) fail("applied pointer is not the head");
        free_pointers.push_back(packet.pointer);
        sent_bytes[c] += longint'(packet.length);
        sent_packets[c]++;
      end
    end

    // S5 response
    if (s4_valid != at_s5.valid)
      fail($sformatf("s4_valid_o %0d, expected %0d", s4_valid, at_s5.valid));
    else if (at_s5.valid) compare_response(at_s5);

    #0.5;
    if (at_s4.valid) begin
      bit expect_link = at_s4.expected.kind == DecSend;
      if (link_req_valid != expect_link) fail("link request valid differs");
      else if (expect_link && link_req != at_s4.expected.pointer)
        fail("link request pointer differs");
    end else if (link_req_valid) begin
      fail("link request without a decision");
    end
    link_request_q = link_req;

    // A squash also kills the younger decision of the same subscriber. In the node
    // scheduler's sequence only a send is squashed, for the credit of its port, and
    // every younger decision of that port is killed, including the S3 request.
    squash = at_s5.valid && $urandom_range(99) < traffic.squash_percent;
    if (traffic.node_sequence) begin
      squash &= at_s5.expected.kind == DecSend;
      kill = at_s4.valid && squash && at_s5.request.port == at_s4.request.port;
      new_request &= !(squash && at_s5.request.port == request.port);
    end else begin
      kill = at_s4.valid && ($urandom_range(99) < traffic.kill_percent ||
                             (squash && at_s5.subscriber == at_s4.subscriber));
    end
    if (squash) begin
      model_deficit[at_s5.subscriber] = at_s5.saved_deficit;
      model_visit[at_s5.subscriber]   = at_s5.saved_visit;
      if (at_s5.expected.kind == DecSend) begin
        void'(in_flight[at_s5.subscriber][at_s5.expected.class_id].pop_back());
      end
    end
    if (at_s4.valid && !kill) begin
      at_s4.saved_deficit = model_deficit[at_s4.subscriber];
      at_s4.saved_visit = model_visit[at_s4.subscriber];
      model_deficit[at_s4.subscriber] = deficit;
      model_visit[at_s4.subscriber] = visit;
      if (at_s4.expected.kind == DecSend) begin
        in_flight[at_s4.subscriber][at_s4.expected.class_id].push_back(at_s4.expected.link_valid);
        if (paused[at_s4.expected.class_id]) paused_sends++;
        trace_class.push_back(int'(at_s4.expected.class_id));
        sends++;
      end
      if (at_s4.expected.kind == DecSkip) begin
        skips++;
        trace_class.push_back(-1);
      end
    end

    // PHASE 1
    next_cycle();
    commit_valid = 1'b0;
    if (table_rsp_valid) table_response();
    link = link_memory[link_request_q];
    s4_kill = kill;
    s5_squash = squash;
    s3_valid = new_request;
    s3_req = request;

    // Pause flips and class table writes during traffic
    if ($urandom_range(99) < traffic.pause_percent) begin
      int port = $urandom_range(Ports - 1);
      int class_id = $urandom_range(ClassSlots - 1);
      pause[port][class_id] = ~pause[port][class_id];
    end
    table_req_valid = 1'b0;
    if (!table_pending && $urandom_range(99) < traffic.config_percent) begin
      int s = traffic.first_subscriber + $urandom_range(traffic.subscriber_count - 1);
      int quantum = $urandom_range(1) != 0 ? $urandom_range(64, 600) : $urandom_range(64, 65536);
      if (traffic.small_quanta) begin
        table_command(s * ClassSlots + $urandom_range(3), 1'b1, $urandom_range(64, 300), 1'b0);
      end else begin
        table_command(s * ClassSlots + $urandom_range(ClassSlots - 1), 1'b1, quantum,
                      $urandom_range(9) == 0);
      end
    end

    // Keep the chosen classes backlogged
    for (
        int s = traffic.first_subscriber;
        s < traffic.first_subscriber + traffic.subscriber_count;
        s++
    ) begin
      for (int c = 0; c < ClassSlots; c++) begin
        if (traffic.refill[c]) begin
          while (effective_size(s, c) < traffic.depth &&
                 free_pointers.size() > 0) begin enqueue(s, c, traffic.sizes[$urandom_range(3)]);
              end
        end
      end
    end

    // Advance the bench pipeline at the end of the slot
    at_s6 = at_s5;
    at_s6.valid = at_s5.valid && !squash;
    at_s5 = at_s4;
    at_s5.valid = at_s4.valid && !kill;
    at_s4.valid = new_request;
    at_s4.subscriber = int'(request.subscriber);
    at_s4.request = request;
  endtask

  function automatic class_req_t random_request(traffic_t traffic);
    class_req_t request = '0;
    int s = traffic.first_subscriber + $urandom_range(traffic.subscriber_count - 1);
    request.subscriber = subscriber_t'(s);
    request.port = port_t'(s % Ports);
    request.group = group_t'(s / Ports);
    request.tier = $urandom_range(99) < traffic.strict_tier_percent ? TierStrict : TierCommitted;
    request.node_strict = $urandom_range(99) < traffic.node_strict_percent;
    request.rotate = $urandom_range(99) < traffic.rotate_percent;
    return request;
  endfunction

  task automatic run_traffic(traffic_t traffic);
    for (int slot = 0; slot < traffic.slots; slot++) begin
      bit issue = $urandom_range(99) < traffic.request_percent;
      run_slot(traffic, issue, 0, random_request(traffic));
    end
    drain(traffic);
  endtask

  // Three empty slots carry the last decisions through apply.
  task automatic drain(traffic_t traffic);
    traffic_t quiet = traffic;
    quiet.refill = '0;
    quiet.kill_percent = 0;
    quiet.squash_percent = 0;
    quiet.pause_percent = 0;
    quiet.config_percent = 0;
    repeat (3) run_slot(quiet, 1'b0, 0, '0);
    while (table_pending) begin
      next_cycle();
      if (table_rsp_valid) table_response();
    end
    while (!phase) next_cycle();
  endtask

  function automatic traffic_t quiet_traffic(int subscriber);
    traffic_t traffic;
    traffic.slots = 0;
    traffic.first_subscriber = subscriber;
    traffic.subscriber_count = 1;
    traffic.refill = '0;
    traffic.depth = 0;
    traffic.request_percent = 100;
    traffic.kill_percent = 0;
    traffic.squash_percent = 0;
    traffic.node_sequence = 1'b0;
    traffic.rotate_percent = 0;
    traffic.strict_tier_percent = 0;
    traffic.node_strict_percent = 0;
    traffic.pause_percent = 0;
    traffic.config_percent = 0;
    traffic.small_quanta = 1'b0;
    traffic.sizes = '{64, 500, 1500, 9216};
    return traffic;
  endfunction

  function automatic class_req_t request_for(int subscriber, tier_e tier);
    class_req_t request = '0;
    request.subscriber = subscriber_t'(subscriber);
    request.port = port_t'(subscriber % Ports);
    request.tier = tier;
    return request;
  endfunction

  task automatic finish_test(string name, bit extra_ok);
    if (errors == 0 && extra_ok) begin
      passed_tests++;
      $display("PASS %s", name);
    end else begin
      failed_tests++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
  endtask

  // TESTS
  // The rounds of a skip use ceil(a / q) = floor((a - 1) * recip / 2^31) + 1 with
  // recip = ceil(2^31 / q). Checked for every quantum and every shortfall up to a
  // maximum packet, which bounds the shortfall.
  task automatic test_recip_exact();
    longint mismatches = 0;
    for (longint quantum = 64; quantum <= 65536; quantum++) begin
      longint recip = ((64'd1 << ClassRecipShift) + quantum - 1) / quantum;
      for (longint need = 1; need <= longint'(BenchCfg.MaxPacketBytes); need++) begin
        longint rounds = (((need - 1) * recip) >> ClassRecipShift) + 1;
        if (rounds != (need + quantum - 1) / quantum) mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%0d reciprocal mismatches", mismatches));
    finish_test("recip_exact", 1'b1);
  endtask

  task automatic test_table_access();
    bit ok = 1'b1;
    reset_bench();
    table_access(3 * ClassSlots + 5, 1'b0, 64, 1'b0);
    ok &= last_table_rsp.status == TableOk
        && last_table_rsp.data == TableDataWidth'({ClassRecipWidth'(recip_of(
        1536
    )), 6'b0, 1'b0, ClassQuantumWidth'(1536)});
    table_access(3 * ClassSlots + 5, 1'b1, 4000, 1'b1);
    ok &= last_table_rsp.status == TableOk;
    table_access(3 * ClassSlots + 5, 1'b0, 64, 1'b0);
    ok &= last_table_rsp.data == TableDataWidth'({ClassRecipWidth'(recip_of(
        4000
    )), 6'b0, 1'b1, ClassQuantumWidth'(4000)});
    table_access(3 * ClassSlots + 4, 1'b0, 64, 1'b0);
    ok &= last_table_rsp.data[ClassQuantumWidth-1:0] == ClassQuantumWidth'(1536);
    table_access(Subscribers * ClassSlots, 1'b0, 64, 1'b0);
    ok &= last_table_rsp.status == TableBadIndex;
    table_access(32'hffff, 1'b1, 64, 1'b0);
    ok &= last_table_rsp.status == TableBadIndex;
    ok &= table_responses == 6;
    finish_test("table_access", ok);
  endtask

  // A class write is answered only after the node scheduler has taken it, whether the take
  // comes before or after the class scheduler writes the entry. Reads are not held.
  task automatic test_answer_after_node();
    int delays[5] = '{1, 2, 3, 7, 14};
    bit ok = 1'b1;
    reset_bench();
    write_dones = 0;
    foreach (delays[i]) begin
      node_delay = delays[i];
      node_seen  = 1'b0;
      table_access(2 * ClassSlots + 1, 1'b1, 1000 + 64 * i, i % 2 == 0);
      ok &= last_table_rsp.status == TableOk && node_seen;
      node_seen = 1'b0;
      table_access(2 * ClassSlots + 1, 1'b0, 64, 1'b0);
      ok &= last_table_rsp.data[ClassQuantumWidth-1:0] == ClassQuantumWidth'(1000 + 64 * i)
          && !node_seen;
    end
    node_delay = 1;
    ok &= table_responses == 2 * $size(delays) && write_dones == $size(delays);
    finish_test("answer_after_node", ok);
  endtask

  // Quanta 1:3, heads of 64, 500, 1,500 and 9,216 B, one subscriber every slot.
  task automatic test_drr_share();
    traffic_t traffic = quiet_traffic(0);
    real ratio;
    reset_bench();
    set_class(0, 1, 1500, 1'b0);
    set_class(0, 5, 4500, 1'b0);
    traffic.slots  = 60000;
    traffic.refill = 8'b0010_0010;
    traffic.depth  = 6;
    run_traffic(traffic);
    ratio = real'(sent_bytes[5]) / real'(sent_bytes[1]);
    $display("  bytes %0d : %0d, ratio %f", sent_bytes[1], sent_bytes[5], ratio);
    finish_test("drr_share", ratio > 2.97 && ratio < 3.03);
  endtask

  // The same share with sends squashed for port credit as the node scheduler does it.
  task automatic test_drr_share_squashed();
    traffic_t traffic = quiet_traffic(0);
    real ratio;
    reset_bench();
    set_class(0, 1, 1500, 1'b0);
    set_class(0, 5, 4500, 1'b0);
    traffic.slots = 60000;
    traffic.refill = 8'b0010_0010;
    traffic.depth = 6;
    traffic.squash_percent = 20;
    traffic.node_sequence = 1'b1;
    run_traffic(traffic);
    ratio = real'(sent_bytes[5]) / real'(sent_bytes[1]);
    $display("  bytes %0d : %0d, ratio %f, %0d skips", sent_bytes[1], sent_bytes[5], ratio, skips);
    finish_test("drr_share_squashed", ratio > 2.97 && ratio < 3.03 && skips > 1000);
  endtask

  // A 9,216 B head behind a 64 B quantum costs exactly one empty decision.
  task automatic test_jumbo_small_quantum();
    traffic_t traffic = quiet_traffic(1);
    bit ok;
    reset_bench();
    set_class(1, 2, 64, 1'b0);
    for (int packet = 0; packet < 20; packet++) enqueue(1, 2, 9216);
    for (int slot = 0; slot < 60; slot++) run_slot(traffic, 1'b1, 0, request_for(1, TierCommitted));
    drain(traffic);
    ok = skips == 20 && sends == 20;
    for (int index = 0; index + 1 < trace_class.size(); index += 2) begin
      ok &= trace_class[index] == -1 && trace_class[index+1] == 2;
    end
    $display("  %0d skips, %0d sends", skips, sends);
    finish_test("jumbo_small_quantum", ok);
  endtask

  // Strict classes 6 and 7 above DRR classes, in the committed and the strict tier.
  task automatic test_strict_priority();
    traffic_t traffic = quiet_traffic(2);
    bit ok = 1'b1;
    reset_bench();
    set_class(2, 6, 1536, 1'b1);
    set_class(2, 7, 1536, 1'b1);
    for (int packet = 0; packet < 10; packet++) begin
      enqueue(2, 0, 500);
      enqueue(2, 3, 1500);
      enqueue(2, 6, 64);
      enqueue(2, 7, 64);
    end
    for (int slot = 0; slot < 25; slot++) begin
      run_slot(traffic, 1'b1, 0, request_for(2, slot % 3 == 0 ? TierStrict : TierCommitted));
    end
    drain(traffic);
    for (int index = 0; index < 20; index++) ok &= trace_class[index] == (index < 10 ? 7 : 6);
    for (int slot = 0; slot < 6; slot++) run_slot(traffic, 1'b1, 0, request_for(2, TierStrict));
    drain(traffic);
    ok &= trace_class.size() == 23;
    $display("  %0d sends", sends);
    finish_test("strict_priority", ok);
  endtask

  // A class paused in the middle of its burst is skipped and later resumes.
  task automatic test_pause();
    traffic_t traffic = quiet_traffic(3);
    bit ok = 1'b1;
    int ahead;
    reset_bench();
    set_class(3, 0, 9000, 1'b0);
    traffic.refill = 8'b0000_0011;
    traffic.depth  = 4;
    traffic.sizes  = '{64, 500, 1500, 1500};
    for (int slot = 0; slot < 3; slot++) run_slot(traffic, 1'b1, 0, request_for(3, TierCommitted));
    pause[3][0] = 1'b1;
    for (int slot = 0; slot < 200; slot++)
      run_slot(traffic, 1'b1, 0, request_for(3, TierCommitted));
    pause[3][1] = 1'b1;
    for (int slot = 0; slot < 20; slot++) run_slot(traffic, 1'b1, 0, request_for(3, TierCommitted));
    ahead = sent_packets[0];
    pause[3] = '0;
    for (int slot = 0; slot < 200; slot++)
      run_slot(traffic, 1'b1, 0, request_for(3, TierCommitted));
    drain(traffic);
    ok &= paused_sends == 0 && sent_packets[0] > ahead;
    finish_test("pause", ok);
  endtask

  // A class empties exactly at its visit, then refills.
  task automatic test_empty_at_visit();
    traffic_t traffic = quiet_traffic(4);
    reset_bench();
    set_class(4, 0, 9000, 1'b0);
    set_class(4, 1, 600, 1'b0);
    for (int round = 0; round < 30; round++) begin
      enqueue(4, 0, 1500);
      enqueue(4, 0, 1500);
      for (int packet = 0; packet < 3; packet++) enqueue(4, 1, 500);
      for (int slot = 0; slot < 8; slot++) begin
        run_slot(traffic, 1'b1, 0, request_for(4, TierCommitted));
      end
    end
    drain(traffic);
    finish_test("empty_at_visit", sends == 150);
  endtask

  // A class sends its last packet and gets a new one while the pop is in flight, so
  // its head is unknown for two decisions while the other class is paused.
  task automatic test_unknown_head();
    traffic_t traffic = quiet_traffic(11);
    int unknown = 0;
    reset_bench();
    for (int packet = 0; packet < 3; packet++) enqueue(11, 0, 500);
    pause[11%Ports][0] = 1'b1;
    traffic.refill = 8'b0000_0010;
    traffic.depth = 1;
    for (int slot = 0; slot < 40; slot++) begin
      run_slot(traffic, 1'b1, 0, request_for(11, TierCommitted));
      if (at_s5.valid && at_s5.expected.kind == DecIdle && !at_s5.expected.tier_paused) unknown++;
    end
    drain(traffic);
    $display("  %0d sends, %0d decisions with an unknown head", sends, unknown);
    finish_test("unknown_head", unknown > 10 && sent_packets[0] == 0);
  endtask

  // One subscriber every slot with small quanta and pause flips, so skips meet each other.
  task automatic test_back_to_back();
    traffic_t traffic = quiet_traffic(5);
    reset_bench();
    for (int c = 0; c < ClassSlots; c++) set_class(5, c, 64 + 97 * c, 1'b0);
    traffic.slots = 30000;
    traffic.refill = 8'b1011_0111;
    traffic.depth = 3;
    traffic.pause_percent = 20;
    traffic.sizes = '{64, 1500, 4000, 9216};
    run_traffic(traffic);
    $display("  %0d sends, %0d skips", sends, skips);
    finish_test("back_to_back", skips > 1000);
  endtask

  task automatic test_kills_squashes();
    traffic_t traffic = quiet_traffic(6);
    reset_bench();
    for (int c = 0; c < ClassSlots; c++) begin
      for (int s = 6; s < 9; s++) set_class(s, c, 64 + 301 * c, c == 7);
    end
    traffic.subscriber_count = 3;
    traffic.slots = 30000;
    traffic.refill = 8'b1111_0101;
    traffic.depth = 3;
    traffic.kill_percent = 15;
    traffic.squash_percent = 15;
    traffic.pause_percent = 5;
    run_traffic(traffic);
    $display("  %0d sends, %0d skips", sends, skips);
    finish_test("kills_squashes", sends > 10000);
  endtask

  task automatic test_random_long();
    traffic_t traffic = quiet_traffic(0);
    reset_bench();
    traffic.subscriber_count = Subscribers;
    traffic.slots = 150000;
    traffic.refill = 8'b1110_1011;
    traffic.depth = 2;
    traffic.request_percent = 90;
    traffic.kill_percent = 5;
    traffic.squash_percent = 5;
    traffic.rotate_percent = 5;
    traffic.strict_tier_percent = 20;
    traffic.node_strict_percent = 20;
    traffic.pause_percent = 10;
    traffic.config_percent = 3;
    traffic.sizes = '{64, 500, 1500, 9216};
    run_traffic(traffic);
    $display("  %0d sends, %0d skips", sends, skips);
    finish_test("random_long", sends > 50000);
  endtask

  // One subscriber every slot with class table writes landing under it.
  task automatic test_config_under_traffic();
    traffic_t traffic = quiet_traffic(9);
    reset_bench();
    traffic.slots = 40000;
    traffic.refill = 8'b1111_1111;
    traffic.depth = 2;
    traffic.pause_percent = 5;
    traffic.config_percent = 40;
    run_traffic(traffic);
    $display("  %0d sends, %0d skips, %0d table writes", sends, skips, table_responses);
    finish_test("config_under_traffic", table_responses > 1000);
  endtask

  // Quantum writes land while skips of the same subscriber are in flight.
  task automatic test_config_meets_skip();
    traffic_t traffic = quiet_traffic(10);
    reset_bench();
    for (int c = 0; c < 4; c++) set_class(10, c, 64 + 40 * c, 1'b0);
    traffic.slots = 40000;
    traffic.refill = 8'b0000_1111;
    traffic.depth = 2;
    traffic.pause_percent = 40;
    traffic.config_percent = 100;
    traffic.small_quanta = 1'b1;
    traffic.sizes = '{9216, 9216, 4000, 9216};
    run_traffic(traffic);
    $display("  %0d sends, %0d skips, %0d table writes", sends, skips, table_responses);
    finish_test("config_meets_skip", skips > 5000);
  endtask

  // Four classes with two strict, under kills, squashes, rotations, pause flips and
  // quantum writes, with the four-class copy in lockstep.
  task automatic test_four_classes();
    traffic_t traffic = quiet_traffic(12);
    four_enable = 1'b1;
    reset_bench();
    lockstep = 1'b1;
    lockstep_mismatches = 0;
    for (int s = 12; s < 16; s++) begin
      for (int c = 0; c < 4; c++) set_class(s, c, 64 + 457 * c, c == 0 || (c == 3 && s == 13));
    end
    traffic.subscriber_count = 4;
    traffic.slots = 30000;
    traffic.refill = 8'b0000_1111;
    traffic.depth = 2;
    traffic.request_percent = 90;
    traffic.kill_percent = 5;
    traffic.squash_percent = 5;
    traffic.rotate_percent = 5;
    traffic.strict_tier_percent = 20;
    traffic.node_strict_percent = 20;
    traffic.pause_percent = 10;
    traffic.config_percent = 10;
    traffic.small_quanta = 1'b1;
    traffic.sizes = '{64, 500, 1500, 9216};
    run_traffic(traffic);
    lockstep = 1'b0;
    four_enable = 1'b0;
    $display("  %0d sends, %0d skips, %0d lockstep mismatches", sends, skips, lockstep_mismatches);
    finish_test("four_classes", sends > 10000 && skips > 100);
  endtask

  function automatic bit selected(string name);
    if (chosen_case == name) case_found = 1'b1;
    return chosen_case == "" || chosen_case == name;
  endfunction

  initial begin
    void'($urandom(BenchSeed));
    if (!$value$plusargs("CASE=%s", chosen_case)) chosen_case = "";
    passed_tests = 0;
    failed_tests = 0;
    cycles = 0;
    if (selected("recip_exact")) test_recip_exact();
    if (selected("table_access")) test_table_access();
    if (selected("answer_after_node")) test_answer_after_node();
    if (selected("drr_share")) test_drr_share();
    if (selected("drr_share_squashed")) test_drr_share_squashed();
    if (selected("jumbo_small_quantum")) test_jumbo_small_quantum();
    if (selected("strict_priority")) test_strict_priority();
    if (selected("pause")) test_pause();
    if (selected("empty_at_visit")) test_empty_at_visit();
    if (selected("unknown_head")) test_unknown_head();
    if (selected("back_to_back")) test_back_to_back();
    if (selected("kills_squashes")) test_kills_squashes();
    if (selected("config_under_traffic")) test_config_under_traffic();
    if (selected("config_meets_skip")) test_config_meets_skip();
    if (selected("random_long")) test_random_long();
    if (selected("four_classes")) test_four_classes();

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed_tests++;
    end
    $display("class: %0d passed, %0d failed", passed_tests, failed_tests);
    $finish;
  end

endmodule
