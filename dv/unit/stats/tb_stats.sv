// Unit testbench of the statistics unit with random events, counter commands and a counter model.
module tb_stats #(
    parameter int unsigned Queues = 8
);
  import tu_pkg::*;

  localparam tu_cfg_t Cfg = '{
      NumQueues: Queues,
      NumClasses: 8,
      NumSubscribers: (Queues + 7) / 8,
      NumGroups: 1,
      NumPorts: 1,
      NumDescriptors: 16,
      NumMeters: 4,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };
  localparam int unsigned DefaultSeed = 32'h7374_6174;  // "stat"
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned Kinds = 3;
  localparam int unsigned Reasons = 16;
  localparam int unsigned QueueEntries = Kinds * Queues;

  typedef logic [127:0] entry_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  logic stat_valid = 1'b0;
  stat_event_t stat = '0;
  logic dequeue_valid = 1'b0;
  dequeue_t dequeue = '0;
  logic table_req_valid = 1'b0;
  table_req_t table_req = '0;
  logic table_rsp_valid;
  table_rsp_t table_rsp;

  always #5 clk = ~clk;

  tu_stats #(
      .Cfg(Cfg),
      .stat_event_t(stat_event_t),
      .dequeue_t(dequeue_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (init_done),
      .stat_valid_i     (stat_valid),
      .stat_i           (stat),
      .dequeue_valid_i  (dequeue_valid),
      .dequeue_i        (dequeue),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(table_rsp_valid),
      .table_rsp_o      (table_rsp)
  );

  // BOOKKEEPING
  int unsigned cycle_count;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] error: %s", cycle_count, what);
  endtask

  // COUNTER MODEL
  // Queue entries are kept by table 12 index, reasons by table 13 index.
  entry_t model_queue[QueueEntries];
  entry_t model_reason[Reasons];

  function automatic entry_t add_event(entry_t entry, int unsigned bytes);
    entry[63:0]   = entry[63:0] + 64'd1;
    entry[127:64] = entry[127:64] + 64'(bytes);
    return entry;
  endfunction

  task automatic model_clear();
    foreach (model_queue[i]) model_queue[i] = '0;
    foreach (model_reason[i]) model_reason[i] = '0;
  endtask

  // STIMULUS KNOBS
  int unsigned stat_percent = 90;
  int unsigned dequeue_percent = 90;
  int unsigned command_percent = 30;
  int unsigned hot_queues = Queues;  // events and commands use queues below this
  bit carry_lengths;

  // CYCLE DRIVER
  // Inputs are driven after the falling edge. The model takes the events of a
  // cycle, then a pending command if its counter has no event in that cycle, as
  // the microarchitecture orders them.
  bit stat_last;
  bit dequeue_last;
  bit command_pending;
  bit command_waiting_answer;
  table_req_t command;
  entry_t expected_answer;
  table_status_e expected_status;
  int unsigned commands_done;
  bit answer_seen;  // the configuration unit starts no command in the cycle of an answer
  bit traffic_on;

  function automatic int unsigned random_length();
    if (carry_lengths) return $urandom_range(1) ? 16'hFFFF : $urandom_range(16'hFFFF);
    case ($urandom_range(3))
      0: return 64;
      1: return $urandom_range(9216, 1);
      2: return $urandom_range(16'hFFFF);
      default: return 1500;
    endcase
  endfunction

  function automatic int unsigned command_target(table_req_t request, output bit reason_table);
    reason_table = request.table_id == TableDropCounter;
    return int'(request.index);
  endfunction

  task automatic drive_cycle();
    bit stat_now;
    bit dequeue_now;
    bit queue_event[QueueEntries];
    bit reason_event;
    stat_now = traffic_on && !stat_last && $urandom_range(99) < stat_percent;
    dequeue_now = traffic_on && !dequeue_last && $urandom_range(99) < dequeue_percent;
    stat_valid = stat_now;
    dequeue_valid = dequeue_now;
    stat = '0;
    dequeue = '0;
    foreach (queue_event[i]) queue_event[i] = 1'b0;
    reason_event = 1'b0;

    if (stat_now) begin
      int unsigned queue = $urandom_range(hot_queues - 1);
      stat.length = 16'(random_length());
      if ($urandom_range(2) == 0) begin
        stat.kind = StatEnqueue;
        stat.queue_valid = 1'b1;
        stat.queue = queue_t'(queue);
        stat.reason = DropNone;
        model_queue[queue] = add_event(model_queue[queue], stat.length);
        queue_event[queue] = 1'b1;
      end else begin
        stat.kind = StatDrop;
        stat.reason = drop_reason_e'($urandom_range(9, 1));
        stat.queue_valid = $urandom_range(4) != 0;
        stat.queue = stat.queue_valid ? queue_t'(queue) : queue_t'(Queues + $urandom_range(7));
        model_reason[stat.reason] = add_event(model_reason[stat.reason], stat.length);
        reason_event = 1'b1;
        if (stat.queue_valid) begin
          model_queue[2*Queues+queue] = add_event(model_queue[2*Queues+queue], stat.length);
          queue_event[2*Queues+queue] = 1'b1;
        end
      end
    end
    if (dequeue_now) begin
      int unsigned queue = $urandom_range(hot_queues - 1);
      dequeue.queue = queue_t'(queue);
      dequeue.length = length_t'($urandom_range(9216, 1));
      dequeue.handle = $urandom();
      model_queue[Queues+queue] = add_event(model_queue[Queues+queue], dequeue.length);
      queue_event[Queues+queue] = 1'b1;
    end
    stat_last = stat_now;
    dequeue_last = dequeue_now;

    // A pending command is taken in a cycle without an event on its RAM or, for
    // a reason counter, without a drop.
    if (command_pending) begin
      bit reason_table;
      int unsigned target = command_target(command, reason_table);
      bit blocked;
      int unsigned kind = reason_table ? 0 : target / Queues;
      if (reason_table) blocked = reason_event;
      else blocked = (kind == 0 && stat_now && stat.kind == StatEnqueue) || (kind == 1 && dequeue_now)
          || (kind == 2 && stat_now && stat.kind == StatDrop && stat.queue_valid);
      if (!blocked) begin
        expected_answer = reason_table ? model_reason[target] : model_queue[target];
        if (command.write) begin
          if (reason_table) model_reason[target] = command.data;
          else model_queue[target] = command.data;
        end else if (command.clear) begin
          if (reason_table) model_reason[target] = '0;
          else model_queue[target] = '0;
        end
        command_pending = 1'b0;
      end
    end

    // New command
    table_req_valid = 1'b0;
    table_req = '0;
    if (!command_pending && !command_waiting_answer && !answer_seen
        && $urandom_range(99) < command_percent) begin
      bit reason_table = $urandom_range(3) == 0;
      bit bad = $urandom_range(15) == 0;
      command = '0;
      command.table_id = reason_table ? TableDropCounter : TableQueueCounter;
      if (bad) begin
        command.index = reason_table ? 20'($urandom_range(20'hFFFFF, Reasons))
            : 20'($urandom_range(20'hFFFFF, QueueEntries));
      end else if (reason_table) begin
        command.index = 20'($urandom_range(Reasons - 1));
      end else begin
        command.index = 20'($urandom_range(Kinds - 1) * Queues + $urandom_range(hot_queues - 1));
      end
      case ($urandom_range(3))
        0: command.write = 1'b1;
        1: command.clear = 1'b1;
        default: ;
      endcase
      command.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (command.write && $urandom_range(1) == 0) begin
        // near a carry of bit 31 or bit 63
        command.data[63:0] = $urandom_range(1) ? 64'hFFFF_FFFF_FFFF_FFF0 : 64'h0000_0000_FFFF_FFF0;
        command.data[127:64] = $urandom_range(1) ? 64'hFFFF_FFFF_FFFF_0000
            : 64'h0000_0000_FFFF_0000 + 64'($urandom_range(16'hFFFF));
      end
      table_req_valid = 1'b1;
      table_req = command;
      command_pending = !bad;
      expected_status = bad ? TableBadIndex : TableOk;
      command_waiting_answer = 1'b1;
    end
  endtask

  // The answer is checked at the edge; a new command starts after it.
  task automatic check_answer();
    if (table_rsp_valid !== 1'b1) return;
    if (!command_waiting_answer || command_pending) begin
      fail("answer without a command");
      return;
    end
    if (table_rsp.status !== expected_status) begin
      fail($sformatf("status %0d, expected %0d", table_rsp.status, expected_status));
    end else if (expected_status == TableOk && !command.write
                 && table_rsp.data !== expected_answer) begin
      fail($sformatf("table %0d index %0d read %h, expected %h", command.table_id, command.index,
                     table_rsp.data, expected_answer));
    end
    command_waiting_answer = 1'b0;
    answer_seen = 1'b1;
    commands_done++;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    answer_seen = 1'b0;
    cycle_count++;
    if (cycle_count > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      failed++;
      $display("stats: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    check_answer();
    @(negedge clk);
  endtask

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) begin
      drive_cycle();
      next_cycle();
    end
  endtask

  task automatic settle();
    traffic_on = 1'b0;
    command_percent = 0;
    while (command_pending || command_waiting_answer) run_cycles(1);
    run_cycles(4);
  endtask

  // Reads every counter with the traffic stopped and compares it with the model.
  task automatic read_all();
    command_percent = 0;
    for (int unsigned table_id = 12; table_id <= 13; table_id++) begin
      int unsigned entries = table_id == 12 ? QueueEntries : Reasons;
      for (int unsigned index = 0; index < entries; index++) begin
        drive_cycle();
        command = '0;
        command.table_id = table_e'(table_id);
        command.index = 20'(index);
        table_req_valid = 1'b1;
        table_req = command;
        command_pending = 1'b1;
        command_waiting_answer = 1'b1;
        expected_status = TableOk;
        next_cycle();
        while (command_pending || command_waiting_answer) run_cycles(1);
        run_cycles(1);
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stat_valid = 1'b0;
    dequeue_valid = 1'b0;
    table_req_valid = 1'b0;
    command_pending = 1'b0;
    command_waiting_answer = 1'b0;
    stat_last = 1'b0;
    dequeue_last = 1'b0;
    traffic_on = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    model_clear();
    while (init_done !== 1'b1) next_cycle();
  endtask

  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  // TESTS
  task automatic test_initial_zero();
    int unsigned errors_at_start = errors;
    do_reset();
    read_all();
    finish_test("initial_zero", errors_at_start);
  endtask

  // Every event on one queue of each kind, with commands in between.
  task automatic test_one_queue();
    int unsigned errors_at_start = errors;
    hot_queues = 1;
    stat_percent = 100;
    dequeue_percent = 100;
    command_percent = 40;
    traffic_on = 1'b1;
    run_cycles(4000);
    settle();
    read_all();
    finish_test("one_queue", errors_at_start);
  endtask

  task automatic test_random();
    int unsigned errors_at_start = errors;
    hot_queues = (Queues < 4) ? Queues : 4;
    stat_percent = 70;
    dequeue_percent = 60;
    command_percent = 30;
    traffic_on = 1'b1;
    run_cycles(20000);
    hot_queues = Queues;
    command_percent = 20;
    traffic_on = 1'b1;
    run_cycles(20000);
    settle();
    read_all();
    finish_test("random", errors_at_start);
  endtask

  // Counters preloaded under a carry of bit 31 and bit 63 by the random writes,
  // with lengths that carry out of the low 16 bits.
  task automatic test_carries();
    int unsigned errors_at_start = errors;
    hot_queues = (Queues < 2) ? Queues : 2;
    carry_lengths = 1'b1;
    stat_percent = 100;
    dequeue_percent = 100;
    command_percent = 60;
    traffic_on = 1'b1;
    run_cycles(20000);
    carry_lengths = 1'b0;
    settle();
    read_all();
    finish_test("carries", errors_at_start);
  endtask

  task automatic test_reset_mid_traffic();
    int unsigned errors_at_start = errors;
    hot_queues = Queues;
    stat_percent = 90;
    dequeue_percent = 90;
    command_percent = 30;
    traffic_on = 1'b1;
    run_cycles(500);
    do_reset();
    // An event and a command in the first cycle after initialization
    traffic_on = 1'b1;
    stat_percent = 100;
    command_percent = 100;
    run_cycles(1);
    command_percent = 30;
    run_cycles(3000);
    settle();
    read_all();
    finish_test("reset_mid_traffic", errors_at_start);
  endtask

  // MAIN
  function automatic bit selected(string name);
    if (chosen_case == name) case_found = 1'b1;
    return chosen_case == "" || chosen_case == name;
  endfunction

  initial begin
    int unsigned seed;
    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("CASE=%s", chosen_case)) chosen_case = "";
    process::self().srandom(seed);
    $display("stats: seed %0d, %0d queues", seed, Queues);
    @(negedge clk);

    // Only the first case resets the unit, so a case run alone needs a reset of its own.
    if (chosen_case != "") do_reset();
    if (selected("initial_zero")) test_initial_zero();
    if (selected("one_queue")) test_one_queue();
    if (selected("random")) test_random();
    if (selected("carries")) test_carries();
    if (selected("reset_mid_traffic")) test_reset_mid_traffic();

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed++;
    end
    $display("stats: %0d commands answered", commands_done);
    $display("stats: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
