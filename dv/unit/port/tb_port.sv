// Unit testbench of the port dequeue unit against a cycle model of its credit, hold, pause and table rules.
module tb_port;
  import tu_pkg::*;


  localparam tu_cfg_t Cfg = TuProductCfg;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned DefaultSeed = 32'h706f_7274;  // "port"
  localparam int unsigned WatchdogCycles = 400_000;
  localparam longint CreditMax = (longint'(1) << CreditWidth) - 1;
  localparam int unsigned MaxOutputLatency = 3;
  localparam int unsigned TableLatency = 3;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phase = 1'b0;
  logic init_done;
  logic table_req_valid = 1'b0;
  table_req_t table_req = '0;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic credit_valid = 1'b0;
  port_t credit_port = '0;
  logic [CreditReturnWidth-1:0] credit_bytes = '0;
  logic credit_ready;
  logic [MaxPorts-1:0] credit_overflow;
  logic [MaxPorts-1:0][ClassSlots-1:0] pause_in = '0;
  logic [MaxPorts-1:0][ClassSlots-1:0] pause_out;
  credit_check_t credit_check = '0;
  logic credit_ok;
  logic credit_charge_valid = 1'b0;
  logic credit_hold_valid = 1'b0;
  credit_hold_t credit_hold = '0;
  logic [MaxPorts-1:0] strict_arrival = '0;
  logic [MaxPorts-1:0] port_ready;
  logic dequeue_valid = 1'b0;
  dequeue_t dequeue = '0;
  logic discard_valid = 1'b0;
  discard_t discard = '0;
  logic out_valid;
  out_desc_t out_desc;

  always #1.25 clk = ~clk;

  tu_port #(
      .Cfg(Cfg),
      .credit_check_t(credit_check_t),
      .credit_hold_t(credit_hold_t),
      .dequeue_t(dequeue_t),
      .discard_t(discard_t),
      .out_desc_t(out_desc_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .phase_i              (phase),
      .init_done_o          (init_done),
      .table_req_valid_i    (table_req_valid),
      .table_req_i          (table_req),
      .table_rsp_valid_o    (table_rsp_valid),
      .table_rsp_o          (table_rsp),
      .credit_valid_i       (credit_valid),
      .credit_port_i        (credit_port),
      .credit_bytes_i       (credit_bytes),
      .credit_ready_o       (credit_ready),
      .credit_overflow_o    (credit_overflow),
      .pause_i              (pause_in),
      .pause_o              (pause_out),
      .credit_check_i       (credit_check),
      .credit_ok_o          (credit_ok),
      .credit_charge_valid_i(credit_charge_valid),
      .credit_hold_valid_i  (credit_hold_valid),
      .credit_hold_i        (credit_hold),
      .strict_arrival_i     (strict_arrival),
      .port_ready_o         (port_ready),
      .dequeue_valid_i      (dequeue_valid),
      .dequeue_i            (dequeue),
      .discard_valid_i      (discard_valid),
      .discard_i            (discard),
      .out_valid_o          (out_valid),
      .out_o                (out_desc)
  );

  // MODEL STATE
  // Everything below is the state the unit should hold after the last clock edge.
  bit model_running;
  bit model_phase;
  longint model_credit[MaxPorts];
  bit [MaxPorts-1:0] model_overflow;
  bit model_ok;
  bit [MaxPorts-1:0] model_hold;
  int unsigned model_hold_length[MaxPorts];
  int unsigned model_hold_class[MaxPorts];
  bit [MaxPorts-1:0] model_enable;
  bit [MaxPorts-1:0][ClassSlots-1:0] model_pause_enable;
  bit [MaxPorts-1:0][ClassSlots-1:0] model_pause;

  bit table_pending;
  table_req_t table_command;
  bit table_answer_due;
  table_rsp_t table_answer;
  int unsigned table_wait;

  typedef struct {
    out_desc_t   desc;
    int unsigned cycle;
  } expect_t;

  expect_t expect_dequeue[$];
  expect_t expect_discard[$];

  int unsigned cycle_count;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;
  int unsigned beats_out;

  // STIMULUS KNOBS
  int unsigned return_percent;
  int unsigned return_max;
  int unsigned charge_percent;
  int unsigned hold_percent;
  int unsigned strict_percent;
  int unsigned pause_percent;
  int unsigned table_percent;
  int unsigned dequeue_percent;
  int unsigned discard_percent;
  bit dequeue_phase;
  bit discard_phase;
  int unsigned max_check_length;

  function automatic bit [MaxPorts-1:0][ClassSlots-1:0] expected_pause();
    return model_pause & model_pause_enable;
  endfunction

  function automatic bit expected_ready(int p);
    return model_enable[p] && model_credit[p] != 0 && !model_hold[p];
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] error: %s", cycle_count, what);
  endtask

  // The reset is asynchronous, so the model follows it without waiting for an edge.
  task automatic model_reset();
    model_running = 0;
    model_phase = 0;
    model_overflow = '0;
    model_ok = 0;
    model_hold = '0;
    model_pause = '0;
    table_pending = 0;
    table_answer_due = 0;
    expect_dequeue.delete();
    expect_discard.delete();
    for (int p = 0; p < MaxPorts; p++) begin
      model_credit[p] = 0;
      model_hold_length[p] = 0;
      model_hold_class[p] = 0;
      model_enable[p] = p < NumPorts;
      model_pause_enable[p] = '1;
    end
  endtask

  // CHECKS BEFORE THE EDGE
  task automatic check_outputs();
    bit [MaxPorts-1:0][ClassSlots-1:0] pause_expected;

    if (!rst_n) model_reset();
    if (credit_ready !== rst_n) fail("credit_ready_o");
    if (init_done !== rst_n) fail("init_done_o");

    if (credit_ok !== model_ok) fail($sformatf("credit_ok_o is %b", credit_ok));

    for (int p = 0; p < MaxPorts; p++) begin
      if (port_ready[p] !== expected_ready(p)) begin
        fail($sformatf(
             "port_ready_o[%0d] is %b, credit %0d hold %0b enable %0b",
             p,
             port_ready[p],
             model_credit[p],
             model_hold[p],
             model_enable[p]
             ));
      end
    end

    pause_expected = expected_pause();
    if (pause_out !== pause_expected) fail("pause_o");
    if (credit_overflow !== model_overflow) begin
      fail($sformatf("credit_overflow_o %h expected %h", credit_overflow, model_overflow));
    end

    // Table answer
    if (table_rsp_valid === 1'b1) begin
      if (!table_answer_due) begin
        fail("table response without a request");
      end else begin
        if (table_rsp.status !== table_answer.status) fail("table response status");
        if (table_rsp.data !== table_answer.data) fail("table response data");
        table_answer_due = 1'b0;
      end
    end else if (table_rsp_valid !== 1'b0) begin
      fail("table_rsp_valid_o unknown");
    end

    // Output bus
    if (out_valid === 1'b1) begin
      expect_t expected;
      bit found;
      found = 1'b0;
      if (out_desc.discard && expect_discard.size() != 0) begin
        expected = expect_discard.pop_front();
        found = 1'b1;
      end else if (!out_desc.discard && expect_dequeue.size() != 0) begin
        expected = expect_dequeue.pop_front();
        found = 1'b1;
      end
      beats_out++;
      if (!found) begin
        fail("unexpected beat on the output bus");
      end else if (out_desc !== expected.desc) begin
        fail($sformatf("output beat %p expected %p", out_desc, expected.desc));
      end else if (cycle_count - expected.cycle > MaxOutputLatency) begin
        fail("output beat late");
      end
    end else if (out_valid !== 1'b0) begin
      fail("out_valid_o unknown");
    end
    if (model_running == 0 && out_valid !== 1'b0) fail("output during reset");

    foreach (expect_dequeue[i]) begin
      if (cycle_count - expect_dequeue[i].cycle > MaxOutputLatency) begin
        fail("dequeue lost on the output bus");
        expect_dequeue.delete(i);
        break;
      end
    end
    foreach (expect_discard[i]) begin
      if (cycle_count - expect_discard[i].cycle > MaxOutputLatency) begin
        fail("discard lost on the output bus");
        expect_discard.delete(i);
        break;
      end
    end
    if (table_pending && table_wait > TableLatency) begin
      fail("table request not answered");
      table_pending = 1'b0;
    end
  endtask

  // MODEL UPDATE AT THE EDGE
  task automatic model_step();
    bit [MaxPorts-1:0][ClassSlots-1:0] pause_now;
    bit take;

    if (!rst_n) begin
      model_reset();
      return;
    end

    pause_now = expected_pause();
    take = credit_valid;

    // Credit check, registered at the end of phase 0
    if (!model_phase) begin
      model_ok = model_credit[credit_check.port] >= longint'(credit_check.length);
    end

    // Credit
    for (int p = 0; p < MaxPorts; p++) begin
      longint value;
      value = model_credit[p];
      model_overflow[p] = 0;
      if (take && credit_port == port_t'(p)) begin
        value += longint'(credit_bytes);
        if (value > CreditMax) begin
          value = CreditMax;
          model_overflow[p] = 1;
        end
      end
      if (credit_charge_valid && credit_check.port == port_t'(p)) begin
        value -= longint'(credit_check.length);
      end
      // Hold, judged on the state before the edge
      if (credit_hold_valid && credit_hold.port == port_t'(p) && !strict_arrival[p]) begin
        model_hold[p] = 1;
        model_hold_length[p] = 32'(credit_hold.length);
        model_hold_class[p] = 32'(credit_hold.class_id);
      end else if (model_credit[p] >= longint'(model_hold_length[p])
                   || pause_now[p][model_hold_class[p]] || strict_arrival[p]) begin
        model_hold[p] = 0;
      end
      model_credit[p] = value;
    end

    // Pause
    if (model_phase) model_pause = pause_in;

    // Table
    if (table_req_valid && table_req.table_id == TablePort) begin
      table_pending = 1;
      table_command = table_req;
      table_wait = 0;
    end else if (table_pending && model_phase) begin
      int unsigned index;
      index = 32'(table_command.index);
      table_pending = 0;
      table_answer_due = 1;
      table_answer = '0;
      if (index >= NumPorts) begin
        table_answer.status = TableBadIndex;
      end else begin
        port_entry_t entry;
        entry = '{enable: model_enable[index], pause_enable: model_pause_enable[index]};
        if (table_command.write) begin
          entry = port_entry_t'(table_command.data[$bits(port_entry_t)-1:0]);
          model_enable[index] = entry.enable;
          model_pause_enable[index] = entry.pause_enable;
        end
        table_answer.status = TableOk;
        table_answer.data[$bits(port_entry_t)-1:0] = entry;
      end
    end else if (table_pending) begin
      table_wait++;
    end

    // Output bus
    if (dequeue_valid) begin
      expect_t item;
      item.desc = '0;
      item.desc.port = dequeue.port;
      item.desc.handle = dequeue.handle;
      item.desc.length = WireLengthWidth'(dequeue.length);
      item.desc.queue = WireQueueWidth'(dequeue.queue);
      item.desc.color = dequeue.color;
      item.desc.reason = DropNone;
      item.cycle = cycle_count;
      expect_dequeue.push_back(item);
    end
    if (discard_valid) begin
      expect_t item;
      item.desc = '0;
      item.desc.port = discard.port;
      item.desc.handle = discard.handle;
      item.desc.length = discard.length;
      item.desc.queue = discard.queue;
      item.desc.color = discard.color;
      item.desc.discard = 1'b1;
      item.desc.reason = discard.reason;
      item.cycle = cycle_count;
      expect_discard.push_back(item);
    end

    model_phase   = !model_phase;
    model_running = 1;
  endtask

  // ONE CYCLE
  // Inputs are set after the falling edge, outputs are checked just before the
  // rising edge, and the model follows the edge.
  task automatic step();
    #1;
    check_outputs();
    @(posedge clk);
    model_step();
    cycle_count++;
    if (cycle_count > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      failed++;
      $display("port: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    @(negedge clk);
    phase = model_phase;
    idle_inputs();
  endtask

  task automatic idle_inputs();
    credit_valid = 1'b0;
    credit_charge_valid = 1'b0;
    credit_hold_valid = 1'b0;
    strict_arrival = '0;
    table_req_valid = 1'b0;
    dequeue_valid = 1'b0;
    discard_valid = 1'b0;
  endtask

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic dequeue_t random_dequeue();
    dequeue_t item;
    item.port   = port_t'($urandom_range(NumPorts - 1));
    item.handle = $urandom();
    item.length = length_t'($urandom_range(Cfg.MaxPacketBytes, 1));
    item.queue  = queue_t'($urandom_range(Cfg.NumQueues - 1));
    item.color  = color_e'($urandom_range(2));
    return item;
  endfunction

  function automatic discard_t random_discard();
    discard_t item;
    item.port   = port_t'($urandom_range(NumPorts - 1));
    item.handle = $urandom();
    item.length = WireLengthWidth'($urandom_range(Cfg.MaxPacketBytes, 1));
    item.queue  = WireQueueWidth'($urandom_range(Cfg.NumQueues - 1));
    item.color  = color_e'($urandom_range(2));
    item.reason = drop_reason_e'($urandom_range(9, 1));
    return item;
  endfunction

  // RANDOM TRAFFIC FOR ONE CYCLE
  task automatic drive_random();
    credit_check.port   = port_t'($urandom_range(MaxPorts - 1));
    credit_check.length = length_t'($urandom_range(max_check_length, 1));

    if (chance(return_percent) != 0) begin
      credit_valid = 1'b1;
      credit_port  = port_t'($urandom_range(MaxPorts - 1));
      credit_bytes = CreditReturnWidth'($urandom_range(return_max));
    end

    // Charges and holds come in phase 1, as the commit stage sends them.
    if (phase && model_running) begin
      if (model_credit[credit_check.port] >= longint'(credit_check.length) && chance(
              charge_percent
          ) != 0) begin
        credit_charge_valid = 1'b1;
      end else if (chance(hold_percent) != 0) begin
        credit_hold_valid = 1'b1;
        credit_hold.port = credit_check.port;
        credit_hold.length = credit_check.length;
        credit_hold.class_id = class_t'($urandom_range(ClassSlots - 1));
      end
    end

    for (int p = 0; p < MaxPorts; p++) begin
      strict_arrival[p] = chance(strict_percent) != 0 && $urandom_range(3) == 0;
    end

    if (chance(pause_percent) != 0) begin
      int unsigned port_index = $urandom_range(MaxPorts - 1);
      int unsigned class_index = $urandom_range(ClassSlots - 1);
      pause_in[port_index][class_index] = !pause_in[port_index][class_index];
    end

    if (!table_pending && !table_answer_due && chance(table_percent) != 0) begin
      table_req_valid = 1'b1;
      table_req = '0;
      table_req.table_id = ($urandom_range(3) == 0) ? TableClass : TablePort;
      table_req.index = TableIndexWidth'($urandom_range(NumPorts + 2));
      table_req.write = $urandom_range(1) != 0;
      table_req.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      // Keep most ports enabled so that credit stays visible.
      if ($urandom_range(3) != 0) table_req.data[8] = 1'b1;
    end

    if (phase == dequeue_phase && chance(dequeue_percent) != 0) begin
      dequeue_valid = 1'b1;
      dequeue = random_dequeue();
    end
    if (phase == discard_phase && chance(discard_percent) != 0) begin
      discard_valid = 1'b1;
      discard = random_discard();
    end
  endtask

  task automatic quiet_knobs();
    return_percent = 0;
    return_max = 2000;
    charge_percent = 0;
    hold_percent = 0;
    strict_percent = 0;
    pause_percent = 0;
    table_percent = 0;
    dequeue_percent = 0;
    discard_percent = 0;
    dequeue_phase = 1'b0;
    discard_phase = 1'b0;
    max_check_length = Cfg.MaxPacketBytes;
  endtask

  task automatic run_random(int unsigned cycles);
    repeat (cycles) begin
      drive_random();
      step();
    end
  endtask

  task automatic drain();
    idle_inputs();
    repeat (8) step();
    if (expect_dequeue.size() != 0 || expect_discard.size() != 0) fail("output not drained");
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // DIRECTED HELPERS
  task automatic return_credit(int p, int unsigned bytes);
    credit_valid = 1'b1;
    credit_port  = port_t'(p);
    credit_bytes = CreditReturnWidth'(bytes);
    step();
  endtask

  task automatic wait_phase(bit value);
    while (phase != value) step();
  endtask

  task automatic table_access(table_e table_id, int unsigned index, bit write, int unsigned data);
    table_req_valid = 1'b1;
    table_req = '0;
    table_req.table_id = table_id;
    table_req.index = TableIndexWidth'(index);
    table_req.write = write;
    table_req.data[31:0] = data;
    step();
    repeat (TableLatency + 1) step();
    if (table_pending || table_answer_due) fail("table access did not finish");
  endtask

  task automatic hold_port(int p, int unsigned length, int unsigned class_id, bit with_strict);
    wait_phase(1'b1);
    credit_hold_valid = 1'b1;
    credit_hold.port = port_t'(p);
    credit_hold.length = length_t'(length);
    credit_hold.class_id = class_t'(class_id);
    strict_arrival[p] = with_strict;
    step();
  endtask

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // TESTS
  task automatic test_reset_values();
    int unsigned errors_at_start = errors;
    apply_reset(3);
    step();
    for (int p = 0; p < NumPorts + 2; p++) begin
      table_access(TablePort, p, 1'b0, 0);
    end
    finish_test("reset_values", errors_at_start);
  endtask

  task automatic test_credit_random();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    return_percent = 60;
    charge_percent = 70;
    run_random(4000);
    drain();
    finish_test("credit_random", errors_at_start);
  endtask

  task automatic test_credit_saturation();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    for (int i = 0; i < 17; i++) return_credit(3, 65535);
    for (int i = 0; i < 3; i++) return_credit(3, 65535);
    if (model_credit[3] != CreditMax) fail("saturation model");
    // A charge in the cycle of a saturating return
    wait_phase(1'b1);
    credit_check.port = 3;
    credit_check.length = 9216;
    credit_charge_valid = 1'b1;
    credit_valid = 1'b1;
    credit_port = 3;
    credit_bytes = 40000;
    step();
    step();
    if (u_dut.credit_q[3] !== CreditWidth'(CreditMax - 9216)) fail("charge after saturation");
    // A return and a charge of the same port in one cycle
    wait_phase(1'b1);
    credit_check.length = 100;
    credit_charge_valid = 1'b1;
    credit_valid = 1'b1;
    credit_bytes = 60;
    step();
    step();
    finish_test("credit_saturation", errors_at_start);
  endtask

  // One credit value per port, checked against the lengths next to it and against
  // the length with each bit of the credit flipped.
  task automatic check_credit_edges(longint credits[MaxPorts]);
    apply_reset(2);
    step();
    for (int p = 0; p < MaxPorts; p++) begin
      longint remaining = credits[p];
      while (remaining > 0) begin
        int unsigned bytes = remaining > 65535 ? 65535 : int'(remaining);
        return_credit(p, bytes);
        remaining -= longint'(bytes);
      end
    end
    for (int p = 0; p < MaxPorts; p++) begin
      if (model_credit[p] != credits[p]) fail($sformatf("credit of port %0d not set", p));
    end

    for (int p = 0; p < MaxPorts; p++) begin
      length_t low = length_t'(credits[p]);
      length_t lengths[$] = '{
          low - 1'b1,
          low,
          low + 1'b1,
          '0,
          1,
          length_t'(Cfg.MaxPacketBytes),
          '1
      };
      for (int b = 0; b < LengthWidth; b++) lengths.push_back(low ^ (length_t'(1) << b));
      // Each length is driven in phase 0 and its result checked in phase 1.
      foreach (lengths[i]) begin
        wait_phase(1'b0);
        credit_check.port   = port_t'(p);
        credit_check.length = lengths[i];
        step();
        step();
      end
    end
  endtask

  task automatic test_credit_edges();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    check_credit_edges('{0, 1, 2, 3, 64, 1000, 4095, 4096, 8191, 8192, 9215, 9216, 9217, 16383,
                       16384, 16385});
    check_credit_edges('{5461, 10922, 16382, 12345, 7, 300, 1500, 21845, 65539, 524288, CreditMax,
                       32767, 32768, 65535, 65536, 15360});
    finish_test("credit_edges", errors_at_start);
  endtask

  task automatic test_credit_hold();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    apply_reset(2);
    step();
    return_credit(5, 1000);
    return_credit(6, 1000);
    return_credit(7, 1000);
    return_credit(8, 1000);

    // Released when credit covers the length
    hold_port(5, 1500, 0, 1'b0);
    repeat (4) step();
    if (port_ready[5] !== 1'b0) fail("hold did not block port 5");
    return_credit(5, 499);
    repeat (3) step();
    if (port_ready[5] !== 1'b0) fail("hold released below its length");
    return_credit(5, 1);
    repeat (3) step();
    if (port_ready[5] !== 1'b1) fail("hold not released by credit");

    // Released when the held class is paused
    hold_port(6, 9000, 2, 1'b0);
    repeat (4) step();
    pause_in[6][3] = 1'b1;
    repeat (4) step();
    if (port_ready[6] !== 1'b0) fail("hold released by another class");
    pause_in[6][2] = 1'b1;
    repeat (4) step();
    if (port_ready[6] !== 1'b1) fail("hold not released by pause");
    pause_in[6] = '0;

    // A pause whose enable is off does not release it
    table_access(TablePort, 7, 1'b1, 32'h1FB);
    hold_port(7, 9000, 2, 1'b0);
    pause_in[7][2] = 1'b1;
    repeat (6) step();
    if (port_ready[7] !== 1'b0) fail("hold released by a disabled pause");
    pause_in[7] = '0;

    // Released by a strict arrival, or never set when one comes in the same cycle
    strict_arrival[7] = 1'b1;
    step();
    repeat (2) step();
    if (port_ready[7] !== 1'b1) fail("hold not released by strict arrival");
    hold_port(8, 9000, 1, 1'b1);
    step();
    if (port_ready[8] !== 1'b1) fail("hold set despite a strict arrival");
    table_access(TablePort, 7, 1'b1, 32'h1FF);
    finish_test("credit_hold", errors_at_start);
  endtask

  task automatic test_hold_random();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    return_percent = 30;
    return_max = 600;
    charge_percent = 50;
    hold_percent = 60;
    strict_percent = 2;
    pause_percent = 3;
    run_random(6000);
    pause_in = '0;
    drain();
    finish_test("hold_random", errors_at_start);
  endtask

  task automatic test_pause_masking();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    pause_percent = 40;
    table_percent = 20;
    run_random(3000);
    pause_in = '0;
    drain();
    for (int p = 0; p < NumPorts; p++) table_access(TablePort, p, 1'b1, 32'h1FF);
    finish_test("pause_masking", errors_at_start);
  endtask

  task automatic test_port_table();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    return_credit(2, 100);
    table_access(TablePort, 2, 1'b1, 32'h0FF);
    if (port_ready[2] !== 1'b0) fail("disabled port ready");
    table_access(TablePort, 2, 1'b0, 0);
    table_access(TablePort, 2, 1'b1, 32'h155);
    if (port_ready[2] !== 1'b1) fail("enabled port not ready");
    table_access(TablePort, 2, 1'b0, 0);
    table_access(TablePort, NumPorts, 1'b1, 32'h000);
    table_access(TablePort, 32'hFFFF, 1'b0, 0);
    // Other tables get no answer
    table_access(TableClass, 2, 1'b1, 32'h000);
    table_access(TablePort, 2, 1'b1, 32'h1FF);
    finish_test("port_table", errors_at_start);
  endtask

  task automatic test_output_merge();
    int unsigned errors_at_start = errors;
    int unsigned sent;
    quiet_knobs();
    sent = beats_out;
    // Both sources every slot in the same phase, then in opposite phases
    for (int mode = 0; mode < 4; mode++) begin
      dequeue_phase   = mode[0];
      discard_phase   = mode[1];
      dequeue_percent = 100;
      discard_percent = 100;
      run_random(400);
      dequeue_percent = 50;
      discard_percent = 50;
      run_random(400);
    end
    drain();
    if (beats_out - sent < 1000) fail("too few beats in the merge test");
    finish_test("output_merge", errors_at_start);
  endtask

  task automatic test_random_mix();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    return_percent = 40;
    return_max = 3000;
    charge_percent = 60;
    hold_percent = 30;
    strict_percent = 1;
    pause_percent = 5;
    table_percent = 2;
    dequeue_percent = 70;
    discard_percent = 40;
    discard_phase = 1'b1;
    run_random(20000);
    pause_in = '0;
    drain();
    finish_test("random_mix", errors_at_start);
  endtask

  task automatic test_reset_in_traffic();
    int unsigned errors_at_start = errors;
    quiet_knobs();
    return_percent = 50;
    charge_percent = 50;
    hold_percent = 20;
    pause_percent = 10;
    dequeue_percent = 80;
    discard_percent = 80;
    for (int round = 0; round < 4; round++) begin
      run_random(500 + 137 * round);
      // Reset with traffic still driven, then traffic again in the first cycle after it
      rst_n = 1'b0;
      run_random(2 + round);
      rst_n = 1'b1;
      run_random(300);
    end
    pause_in = '0;
    drain();
    finish_test("reset_in_traffic", errors_at_start);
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
    $display("port: seed %0d", seed);
    quiet_knobs();
    idle_inputs();
    @(negedge clk);

    // Only the first case resets the unit, so a case run alone needs a reset of its own.
    if (chosen_case != "") apply_reset(3);
    if (selected("reset_values")) test_reset_values();
    if (selected("credit_random")) test_credit_random();
    if (selected("credit_saturation")) test_credit_saturation();
    if (selected("credit_edges")) test_credit_edges();
    if (selected("credit_hold")) test_credit_hold();
    if (selected("hold_random")) test_hold_random();
    if (selected("pause_masking")) test_pause_masking();
    if (selected("port_table")) test_port_table();
    if (selected("output_merge")) test_output_merge();
    if (selected("random_mix")) test_random_mix();
    if (selected("reset_in_traffic")) test_reset_in_traffic();

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed++;
    end
    $display("port: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
