// Unit testbench of the shaper wheel against a model of due order, due steps and lateness.
module tb_wheel;
  import tu_pkg::*;

  localparam int unsigned Entries = 4096;
  localparam int unsigned NodeWidth = width_of(Entries);
  localparam int unsigned RecordWidth = NodeWidth + 1;  // {waits for CIR, node}
  localparam int unsigned Records = 2 * Entries;
  localparam int unsigned StepCycles = 8;
  localparam int unsigned SlotSteps = 4;
  localparam int unsigned ReachSlots = 4032;
  localparam int unsigned ShortEntries = 32;
  localparam int unsigned VisitDelay = 10;  // visit to the next push of the same record
  localparam int unsigned LagLimitCycles = 808;  // lag bound plus one step of resolution
  localparam int unsigned DefaultSeed = 32'h7768_6c21;
  localparam longint WatchdogCycles = 64'd8_000_000;  // per case
  localparam longint RewriteWalkCycles = 3 * Records + 32;  // three walks and their slot cycles
  localparam longint OverdueSlots = 1 << 16;  // lag at which the scanner turns overdue

  typedef logic [ShaperTimeWidth-1:0] stamp_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  stamp_t now = '0;
  logic push_valid = 1'b0;
  logic [RecordWidth-1:0] push_record = '0;
  stamp_t push_due = '0;
  logic expire_valid = 1'b0;
  logic [NodeWidth-1:0] expire_node = '0;
  logic expire_pir = 1'b0;
  logic expire_cir = 1'b0;
  stamp_t expire_due = '0;
  logic move_valid;
  logic [RecordWidth-1:0] move_record;
  stamp_t move_due;
  logic move_ready = 1'b0;
  logic busy;
  logic expiry_ready;

  always #1.25 clk = ~clk;

  tu_shaper_wheel #(
      .Entries(Entries)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .now_i         (now),
      .push_valid_i  (push_valid),
      .push_record_i (push_record),
      .push_due_i    (push_due),
      .expire_valid_i(expire_valid),
      .expire_node_i (expire_node),
      .expire_pir_i  (expire_pir),
      .expire_cir_i  (expire_cir),
      .expire_due_i  (expire_due),
      .move_valid_o  (move_valid),
      .move_record_o (move_record),
      .move_due_o    (move_due),
      .move_ready_i  (move_ready),
      .busy_o        (busy),
      .expiry_ready_o(expiry_ready)
  );

  // The short-wait list, driven on its own by short_list_order
  stamp_t short_now = '0;
  logic short_push = 1'b0;
  logic [RecordWidth-1:0] short_push_record = '0;
  stamp_t short_push_due = '0;
  logic short_taken;
  logic short_pop_valid;
  logic [RecordWidth-1:0] short_pop_record;
  logic short_pop = 1'b0;
  logic short_stall = 1'b0;

  tu_shaper_short #(
      .RecordWidth(RecordWidth),
      .Entries(ShortEntries)
  ) u_short (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .now_i        (short_now),
      .arm_valid_i  (short_push),
      .arm_record_i (short_push_record),
      .arm_due_i    (short_push_due),
      .arm_taken_o  (short_taken),
      .move_valid_i (1'b0),
      .move_record_i('0),
      .move_due_i   ('0),
      .move_taken_o (),
      .back_empty_i (1'b1),
      .back_ready_i (1'b1),
      .back_valid_o (),
      .back_record_o(),
      .back_due_o   (),
      .expire_pir_i (1'b0),
      .expire_cir_i (1'b0),
      .expire_node_i('0),
      .expire_due_i ('0),
      .holds_pir_o  (),
      .holds_cir_o  (),
      .pop_valid_o  (short_pop_valid),
      .pop_record_o (short_pop_record),
      .pop_i        (short_pop),
      .stall_i      (short_stall)
  );

  // The returns of one level (arm, list and wheel), driven on their own by the
  // returns cases
  stamp_t returns_now = '0;
  logic returns_arm = 1'b0;
  logic [RecordWidth-1:0] returns_arm_record = '0;
  stamp_t returns_arm_due = '0;
  logic returns_pop_valid;
  logic [RecordWidth-1:0] returns_pop_record;
  logic returns_pop = 1'b0;
  logic returns_stall = 1'b0;  // no service slot in this cycle
  logic returns_busy;

  // The arm is told that each record is due at once, so its stamp is the due step.
  tu_shaper_returns #(
      .Entries(Entries),
      .ShortEntries(ShortEntries)
  ) u_returns (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .now_i          (returns_now),
      .arm_valid_i    (returns_arm),
      .arm_record_i   (returns_arm_record),
      .arm_stamp_i    (returns_arm_due),
      .arm_now_i      (1'b1),
      .arm_step_i     ('0),
      .arm_recip_i    ('0),
      .arm_shortfall_i('0),
      .expire_pir_i   (1'b0),
      .expire_cir_i   (1'b0),
      .expire_node_i  ('0),
      .expire_due_i   ('0),
      .pop_valid_o    (returns_pop_valid),
      .pop_record_o   (returns_pop_record),
      .pop_i          (returns_pop),
      .stall_i        (returns_stall),
      .busy_o         (returns_busy)
  );

  // MODEL
  // Steps and slots are unwrapped here, and only their low bits reach the wheel.
  typedef enum logic [1:0] {
    Free,
    OnWheel,
    Listed,
    Pending
  } where_e;

  typedef struct {
    int unsigned record;
    longint due;
  } listed_t;

  typedef struct {
    longint at;
    int unsigned record;
    longint due;  // a due step, -1 to draw one at the push, or -2 - k for k steps after the push
  } pending_t;

  longint cycle_count;
  longint now_step;
  where_e where[Records];
  longint due_of[Records];
  bit late_push[Records];
  int unsigned wait_low[Records];
  int unsigned wait_high[Records];
  int unsigned slot_count[longint];  // records pushed ahead of the scanner, by due slot
  listed_t short_list[$];
  pending_t pending[$];
  longint last_push;
  longint last_expiry;
  longint case_start_cycle;
  longint moved_at[Records];  // cycle of the latest move of each record
  bit stall_push;  // pushes made now are exempt from the order and lateness checks
  int unsigned overdue_cycles;  // cycles with the scanner's overdue bit set
  int unsigned dropped_walks;  // out-of-turn walks dropped with both entries taken
  int forced_node;  // node whose records are expired once the wheel takes an expiry
  bit forced_pir;
  bit forced_cir;
  bit forced_batch;  // the forced expiry waits only for expiry_ready, as in a batch

  // STIMULUS KNOBS
  bit closed_loop;  // a visited record is pushed again
  int unsigned push_gap;  // cycles from one push to the next, 1 for back to back
  int unsigned hold_percent;  // cycles with move_ready low while the list has room
  int unsigned visit_gap;  // cycles from one visit to the next
  int unsigned expiry_gap;  // 0 for no expiries
  int unsigned expiry_near_percent;  // expiries aimed at records due in the next two slots
  int unsigned run_percent;  // pushes that start a run of back-to-back pushes
  int unsigned run_length;  // longest run
  int unsigned run_left;

  // RESULTS
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;
  int unsigned moves;
  int unsigned pushes;
  int unsigned expiries;
  int unsigned held;  // cycles with a move offered and the list full or held
  longint worst_slot_lateness;  // cycles after the start of the due slot, for records pushed ahead
  longint worst_step_margin;  // steps from the move to the due step, smallest
  longint lateness_limit;  // checked when not negative

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] error: %s", cycle_count, what);
  endtask

  function automatic longint slot_of(longint step);
    return step / SlotSteps;
  endfunction

  function automatic stamp_t wrapped(longint step);
    return stamp_t'(step);
  endfunction

  task automatic count_remove(longint slot);
    if (!slot_count.exists(slot) || slot_count[slot] == 0) begin
      fail($sformatf("model slot count of slot %0d", slot));
      return;
    end
    slot_count[slot]--;
    if (slot_count[slot] == 0) slot_count.delete(slot);
  endtask

  task automatic model_reset();
    for (int r = 0; r < Records; r++) begin
      where[r] = Free;
      late_push[r] = 1'b0;
    end
    slot_count.delete();
    short_list.delete();
    pending.delete();
    now_step = 0;
    last_push = -100;
    last_expiry = -1000;
  endtask

  task automatic quiet_knobs();
    closed_loop = 1'b0;
    push_gap = 2;
    hold_percent = 0;
    visit_gap = 2;
    expiry_gap = 0;
    expiry_near_percent = 0;
    run_percent = 0;
    run_length = 0;
    run_left = 0;
    lateness_limit = -1;
    forced_node = -1;
    forced_batch = 1'b0;
  endtask

  // PUSH, MOVE AND EXPIRY
  // A push is taken in every cycle, so the model follows it when it is driven.
  task automatic drive_push(int unsigned record, longint due);
    if (where[record] == OnWheel || where[record] == Listed) begin
      fail($sformatf("bench pushed record %0d twice", record));
    end
    push_valid = 1'b1;
    push_record = RecordWidth'(record);
    push_due = wrapped(due);
    where[record] = OnWheel;
    due_of[record] = due;
    late_push[record] = stall_push || slot_of(due) <= slot_of(now_step) + 1;
    if (!late_push[record]) slot_count[slot_of(due)]++;
    last_push = cycle_count;
    pushes++;
  endtask

  task automatic take_move();
    int unsigned record;
    longint due;
    longint slot;
    longint lateness;
    longint first;

    record = int'(move_record);
    if (where[record] != OnWheel) begin
      fail($sformatf("record %0d moved while not on the wheel", record));
      return;
    end
    due = due_of[record];
    slot = slot_of(due);
    // A record due long ago may come with the current step as its due step.
    if (move_due !== wrapped(due) && !(due < now_step && move_due === wrapped(now_step))) begin
      fail($sformatf("record %0d moved with due %0d, expected %0d", record, move_due, wrapped(due)));
    end
    if (slot > slot_of(now_step) + 1) begin
      fail($sformatf("record %0d due in slot %0d moved in slot %0d", record, slot, slot_of(now_step)));
    end
    if (!late_push[record]) begin
      count_remove(slot);
      if (slot_count.first(first) && first < slot) begin
        fail($sformatf("record %0d of slot %0d moved while slot %0d still holds %0d", record, slot,
                       first, slot_count[first]));
      end
      lateness = (now_step - slot * SlotSteps) * StepCycles;
      if (lateness > worst_slot_lateness) worst_slot_lateness = lateness;
      if (due - now_step < worst_step_margin) worst_step_margin = due - now_step;
      if (lateness_limit >= 0 && lateness > lateness_limit) begin
        fail($sformatf("record %0d moved %0d cycles into its due slot", record, lateness));
      end
    end
    where[record] = Listed;
    short_list.push_back('{record: record, due: due});
    moved_at[record] = cycle_count;
    moves++;
  endtask

  // A table write makes the node's linked records due at its step, wherever they are.
  task automatic drive_expiry(int unsigned node, bit pir, bit cir);
    expire_valid = 1'b1;
    expire_node = NodeWidth'(node);
    expire_pir = pir;
    expire_cir = cir;
    expire_due = wrapped(now_step);
    for (int kind = 0; kind < 2; kind++) begin
      int unsigned record;
      if (kind == 0 ? !pir : !cir) continue;
      record = kind * Entries + node;
      if (where[record] == OnWheel) begin
        if (!late_push[record]) count_remove(slot_of(due_of[record]));
        late_push[record] = 1'b1;
        due_of[record] = now_step;
      end
      foreach (short_list[e]) if (short_list[e].record == record) short_list[e].due = now_step;
      foreach (pending[e]) if (pending[e].record == record) pending[e].due = now_step;
    end
    last_expiry = cycle_count;
    expiries++;
  endtask

  function automatic longint draw_due(int unsigned record);
    return now_step + longint'($urandom_range(wait_high[record], wait_low[record]));
  endfunction

  // ONE CYCLE
  // Inputs are set after the falling edge and outputs are sampled just before the
  // rising edge. The list model takes one visit per visit_gap cycles.
  task automatic drive_inputs();
    push_valid = 1'b0;
    expire_valid = 1'b0;
    expire_pir = 1'b0;
    expire_cir = 1'b0;
    if (!rst_n) return;

    if (pending.size() != 0 && pending[0].at <= cycle_count
        && (cycle_count - last_push >= longint'(push_gap) || run_left != 0)) begin
      pending_t item = pending.pop_front();
      longint due = item.due;
      if (due == -1) due = draw_due(item.record);
      else if (due < -1) due = now_step - 2 - due;
      drive_push(item.record, due);
      if (run_left != 0) run_left--;
      else if ($urandom_range(99) < run_percent) run_left = $urandom_range(run_length, 1);
    end

    // The level expires at the wheel only the linked records that are on it, as the arm
    // and the list hold the others, and sends no table command while the wheel is busy.
    if (expiry_gap != 0 && cycle_count - last_expiry >= longint'(expiry_gap) && !busy) begin
      int unsigned node = $urandom_range(Entries - 1);
      bit near = $urandom_range(99) < expiry_near_percent;
      bit pir;
      bit cir;
      for (int attempt = 0; near && attempt < 64; attempt++) begin
        int unsigned record = $urandom_range(Records - 1);
        if (where[record] == OnWheel && slot_of(due_of[record]) <= slot_of(now_step) + 2) begin
          node = record % Entries;
          break;
        end
      end
      // A record pushed in this cycle is still in the arm.
      pir = where[node] == OnWheel && !(push_valid && push_record == RecordWidth'(node));
      cir = where[Entries+node] == OnWheel
          && !(push_valid && push_record == RecordWidth'(Entries + node));
      if (pir && cir && $urandom_range(1) == 0) begin
        if ($urandom_range(1) == 0) pir = 1'b0;
        else cir = 1'b0;
      end
      if (pir || cir) drive_expiry(node, pir, cir);
    end
    if (forced_node >= 0 && (forced_batch ? expiry_ready : !busy) && !expire_valid) begin
      drive_expiry(forced_node, forced_pir, forced_cir);
      forced_node = -1;
    end

    move_ready = short_list.size() < ShortEntries && $urandom_range(99) >= hold_percent;
  endtask

  // Pending pushes are kept in order of their cycle.
  task automatic queue_push(int unsigned record, longint at, longint due);
    int position = pending.size();
    while (position > 0 && pending[position-1].at > at) position--;
    where[record] = Pending;
    pending.insert(position, '{at: at, record: record, due: due});
  endtask

  task automatic visit();
    if (cycle_count % visit_gap != 0) return;
    foreach (short_list[e]) begin
      if (short_list[e].due <= now_step) begin
        int unsigned record = short_list[e].record;
        short_list.delete(e);
        where[record] = Free;
        if (closed_loop) queue_push(record, cycle_count + VisitDelay, -1);
        break;
      end
    end
  endtask

  task automatic step();
    drive_inputs();
    #1;
    if (rst_n && move_valid && move_ready) take_move();
    if (rst_n && move_valid && !move_ready) held++;
    if (rst_n && u_dut.overdue_q) overdue_cycles++;
    if (rst_n && u_dut.lookup_walk && u_dut.extra_full) dropped_walks++;
    @(posedge clk);
    cycle_count++;
    if (cycle_count - case_start_cycle > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      failed++;
      $display("wheel: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    @(negedge clk);
    if (rst_n) begin
      visit();
      if (cycle_count % StepCycles == 0) now_step++;
      now = wrapped(now_step);
    end
  endtask

  task automatic run(longint cycles);
    for (longint c = 0; c < cycles; c++) step();
  endtask

  // Runs until every record has left the wheel and the list, with no new pushes.
  task automatic drain(longint limit);
    bit saved_loop = closed_loop;
    longint start = cycle_count;
    closed_loop = 1'b0;
    while (cycle_count - start < limit) begin
      bit remaining = short_list.size() != 0 || pending.size() != 0;
      for (int r = 0; r < Records && !remaining; r++) remaining = where[r] == OnWheel;
      if (!remaining) break;
      run(256);
    end
    closed_loop = saved_loop;
    for (int r = 0; r < Records; r++) begin
      if (where[r] == OnWheel) begin
        fail($sformatf("record %0d due %0d (now %0d) never moved", r, due_of[r], now_step));
      end
    end
    pending.delete();
    hold_percent = 0;
    run(64);
    if (move_valid) fail("a move is offered with the wheel empty");
  endtask

  task automatic apply_reset(int unsigned cycles);
    #0.3 rst_n = 1'b0;
    model_reset();
    now = '0;
    push_valid = 1'b0;
    expire_valid = 1'b0;
    move_ready = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_case();
    errors = 0;
    moves = 0;
    pushes = 0;
    expiries = 0;
    held = 0;
    overdue_cycles = 0;
    dropped_walks = 0;
    worst_slot_lateness = -1_000_000;
    worst_step_margin = 1_000_000;
    quiet_knobs();
    stall_push = 1'b0;
    case_start_cycle = cycle_count;
    for (int r = 0; r < Records; r++) moved_at[r] = -1;
    apply_reset(3);
  endtask

  task automatic finish_case(string name);
    $display("%s: %0d pushes, %0d moves, %0d expiries, %0d cycles, %0d held, worst %0d cycles into the due slot, smallest margin %0d steps",
             name, pushes, moves, expiries, cycle_count, held, worst_slot_lateness, worst_step_margin);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  task automatic set_waits(int unsigned first, int unsigned count, int unsigned low, int unsigned high);
    for (int unsigned r = first; r < first + count; r++) begin
      wait_low[r]  = low;
      wait_high[r] = high;
    end
  endtask

  // CASES
  // The load of the mixed port: 3,596 nodes at 10 Mb/s wait about 3,360 steps for a
  // 64 B packet and 500 at 120 Mb/s about 280 steps. Every record must reach the list
  // before its due step. The list visits a due record in every cycle here, so that a
  // full list, which the return bound counts apart, makes no record late.
  task automatic test_mixed_port();
    start_case();
    closed_loop = 1'b1;
    visit_gap = 1;
    set_waits(0, 3596, 3300, 3420);
    set_waits(3596, 500, 270, 290);
    for (int unsigned r = 0; r < 4096; r++) begin
      queue_push(r, 2 * r, -2 - longint'($urandom_range(wait_high[r], 8)));
    end
    run(600_000);
    if (worst_step_margin < 1) fail($sformatf("a record reached the list %0d steps late", -worst_step_margin + 1));
    drain(200_000);
    finish_case("mixed_port");
  endtask

  // Every record but a few probes due past the reach, pushed back to back, so one
  // stretch of 250 slots holds 32 far records each. Probes due right behind the
  // stretch must be moved within the lag bound.
  task automatic test_far_all();
    longint stretch_end;
    start_case();
    push_gap = 1;
    for (int unsigned r = 0; r < 8000; r++) begin
      queue_push(r, r, now_step + 17_000 + longint'($urandom_range(40_000)));
    end
    stretch_end = slot_of(now_step) + 8000 / 32 + 2 + ReachSlots;
    for (int unsigned r = 8000; r < Records; r++) begin
      queue_push(r, 8000 + 2 * (r - 8000),
                 (stretch_end + (r - 8000) / 8) * SlotSteps + longint'($urandom_range(3)));
    end
    lateness_limit = LagLimitCycles;
    drain(600_000);
    finish_case("far_all");
  endtask

  // Back-to-back pushes into one slot: a burst with one due step, bursts into the
  // scanner's own slot while it detaches, and arm pushes into a slot while the
  // scanner re-pushes far records into it.
  task automatic test_same_slot();
    longint target;
    start_case();
    push_gap = 1;
    for (int unsigned r = 0; r < 300; r++) queue_push(r, r, now_step + 200);
    run(2_000);
    hold_percent = 20;
    for (int round = 0; round < 8; round++) begin
      int unsigned base = 300 + 40 * round;
      run(StepCycles * SlotSteps - (cycle_count % (StepCycles * SlotSteps)) + round);
      for (int unsigned r = base; r < base + 40; r++) begin
        queue_push(r, cycle_count + (r - base), now_step + longint'($urandom_range(7)));
      end
      run(600);
    end
    hold_percent = 0;

    // Far records re-pushed into one slot as the arm pushes into it.
    target = now_step + 17_200;
    for (int unsigned r = 1000; r < 1500; r++) queue_push(r, cycle_count + 2 * (r - 1000), target);
    run(1_000 + (ReachSlots - 2) * SlotSteps * StepCycles);
    for (int unsigned r = 2000; r < 2400; r++) queue_push(r, cycle_count + (r - 2000), target);
    drain(400_000);
    finish_case("same_slot");
  endtask

  // Table expiries every 64 to 100 cycles, aimed mostly at records being walked, with
  // the list holding the scanner on a word.
  task automatic test_expiry_walk();
    longint dense;
    start_case();
    closed_loop = 1'b1;
    run_percent = 5;
    run_length = 24;
    hold_percent = 40;
    visit_gap = 4;
    expiry_gap = 64;
    expiry_near_percent = 80;
    set_waits(0, Records, 8, 3000);
    dense = now_step + 400;
    for (int unsigned r = 0; r < 2000; r++) queue_push(r, r, dense + longint'($urandom_range(8)));
    for (int unsigned r = 2000; r < 2600; r++) queue_push(r, r, now_step + 17_000 + longint'($urandom_range(2000)));
    for (int unsigned r = 4096; r < 5096; r++) queue_push(r, r, -1);
    for (int round = 0; round < 200; round++) begin
      run(1_000);
      expiry_gap = 64 + $urandom_range(36);
    end
    expiry_gap = 0;
    drain(400_000);
    finish_case("expiry_walk");
  endtask

  // The 20-bit step count and the 18-bit slot number wrap under traffic. The wheel is
  // empty while the step count is run forward two steps per cycle.
  task automatic test_wrap();
    longint target;
    start_case();
    target = (longint'(1) << ShaperTimeWidth) - 3_000;
    while (now_step < target) begin
      @(negedge clk);
      cycle_count++;
      now_step += 2;
      now = wrapped(now_step);
    end
    closed_loop = 1'b1;
    set_waits(0, Records, 8, 20_000);
    for (int unsigned r = 0; r < 3000; r++) queue_push(r, cycle_count + 2 * r, -1);
    for (int unsigned r = 4096; r < 4196; r++) queue_push(r, cycle_count + 2 * r, now_step + 20_000);
    run(300_000);
    drain(400_000);
    finish_case("wrap");
  endtask

  // Resets in mid-traffic, with a push in the first cycle after each. The RAMs keep
  // their words across a reset, so a stale record would come out as unknown.
  task automatic test_reset_mid();
    start_case();
    for (int round = 0; round < 3; round++) begin
      closed_loop = 1'b1;
      push_gap = 1 + round % 2;
      hold_percent = 10;
      set_waits(0, Records, 8, 6_000);
      for (int unsigned r = 0; r < 2000; r++) queue_push(r, cycle_count + r, -1);
      for (int unsigned r = 4096; r < 4596; r++) queue_push(r, cycle_count + 2 * r, now_step + 17_000);
      run(30_000 + 7_919 * round);
      apply_reset(2 + round);
      closed_loop = 1'b1;
      queue_push(5000 + round, 0, 500);
      queue_push(7000 + round, 1, 3);
    end
    drain(200_000);
    finish_case("reset_mid");
  endtask

  // A full short-wait list: records due at once are pushed late into the scanner's
  // slot while the list visits one record every 8 cycles.
  task automatic test_full_list();
    start_case();
    closed_loop = 1'b1;
    push_gap = 1;
    visit_gap = 8;
    hold_percent = 10;
    set_waits(0, 3000, 0, 12);
    set_waits(3000, 1000, 13, 400);
    for (int unsigned r = 0; r < 4000; r++) queue_push(r, r, -1);
    run(200_000);
    drain(200_000);
    finish_case("full_list");
  endtask

  // Runs of back-to-back arm pushes while the scanner walks far records, so its
  // re-pushes and detaches wait for the read stage.
  task automatic test_arm_runs();
    start_case();
    push_gap = 1;
    for (int unsigned r = 0; r < 6000; r++) begin
      queue_push(r, 2 * r, now_step + 17_000 + longint'($urandom_range(30_000)));
    end
    run(12_000 + (ReachSlots - 2) * SlotSteps * StepCycles);
    closed_loop = 1'b1;
    set_waits(6000, 2192, 8, 900);
    for (int unsigned r = 6000; r < Records; r++) queue_push(r, cycle_count + (r - 6000), -1);
    run(150_000);
    drain(400_000);
    finish_case("arm_runs");
  endtask

  // Everything at once on random waits from short to far.
  task automatic test_random();
    start_case();
    closed_loop = 1'b1;
    push_gap = 1;
    hold_percent = 15;
    visit_gap = 2;
    expiry_gap = 200;
    expiry_near_percent = 30;
    set_waits(0, Records, 8, 40_000);
    for (int unsigned r = 0; r < Records; r++) begin
      if ($urandom_range(3) != 0) queue_push(r, 3 * r, -1);
    end
    run(400_000);
    expiry_gap = 0;
    drain(400_000);
    finish_case("random");
  endtask

  // WHEEL TERMS OF THE INTERFACE
  // A rate write of a record at the far end of a crowded slot while the scanner walks
  // another crowded slot. Slot A holds the PIR records of every node and slot B the
  // CIR records, and the CIR record of node 0, pushed first, is the last one in B's
  // list. It must move within three walks of the level's records after the expiry.
  task automatic test_crowded_rewrite();
    longint due_a;
    longint due_b;
    longint expired_at;
    longint taken;
    start_case();
    visit_gap = 1;
    push_gap = 1;
    due_a = now_step + 1_600;
    due_b = due_a + 600;
    for (int unsigned r = Entries; r < Records; r++) queue_push(r, r - Entries, due_b);
    for (int unsigned r = 0; r < Entries; r++) queue_push(r, Entries + r, due_a);
    while (now_step < due_a - SlotSteps || moves < 100) step();
    if (where[Entries] != OnWheel) fail("the rewritten record left the wheel early");
    forced_node = 0;
    forced_pir  = 1'b0;
    forced_cir  = 1'b1;
    while (forced_node >= 0) step();
    expired_at = last_expiry;
    while (where[Entries] == OnWheel && cycle_count - expired_at < 4 * RewriteWalkCycles) step();
    taken = moved_at[Entries] - expired_at;
    if (where[Entries] == OnWheel || taken > RewriteWalkCycles) begin
      fail($sformatf("the rewritten record moved %0d cycles after its expiry, bound %0d",
                     where[Entries] == OnWheel ? -1 : taken, RewriteWalkCycles));
    end
    $display("crowded_rewrite: record moved %0d cycles after its expiry", taken);
    drain(200_000);
    finish_case("crowded_rewrite");
  endtask

  // The short-wait list takes no record for 2^19 + 2^15 steps, with arm pushes during
  // the stall. The 3,000 records due before
  // the stall must all move within two cycles each, three per slot they span and the
  // lag bound after it ends, and the wheel must then keep the lag bound again.
  task automatic test_long_stall();
    longint stall_steps;
    longint released_at;
    longint latest;
    start_case();
    visit_gap = 2;
    for (int unsigned r = 0; r < 3000; r++) queue_push(r, r, now_step + 40 + longint'(r % 800));
    run(3_200);
    stall_steps = (longint'(1) << 19) + (longint'(1) << 15);
    hold_percent = 100;
    stall_push = 1'b1;
    visit_gap = 1 << 30;
    for (longint c = 0; c < stall_steps * StepCycles; c++) begin
      if (c % 9_973 == 0 && c / 9_973 < 400) begin
        queue_push(4096 + int'(c / 9_973), cycle_count, -2 - longint'($urandom_range(16_000, 8)));
      end
      step();
    end
    visit_gap = 2;
    hold_percent = 0;
    released_at = cycle_count;
    while (cycle_count - released_at < 20_000) begin
      bit left = 1'b0;
      for (int unsigned r = 0; r < 3000 && !left; r++) left = where[r] == OnWheel;
      if (!left) break;
      step();
    end
    latest = 0;
    for (int unsigned r = 0; r < 3000; r++) begin
      if (where[r] == OnWheel) fail($sformatf("record %0d due before the stall never moved", r));
      else if (moved_at[r] - released_at > latest) latest = moved_at[r] - released_at;
    end
    if (latest > 2 * 3000 + 3 * 200 + LagLimitCycles) begin
      fail($sformatf("records due before the stall moved up to %0d cycles after it", latest));
    end
    if (overdue_cycles == 0) fail("the scanner never turned overdue");
    $display("long_stall: records due before the stall moved within %0d cycles of its end, overdue for %0d cycles",
             latest, overdue_cycles);
    stall_push = 1'b0;
    drain(600_000);
    run(250_000);
    closed_loop = 1'b1;
    set_waits(5000, 600, 100, 3000);
    for (int unsigned r = 5000; r < 5600; r++) queue_push(r, cycle_count + 3 * (r - 5000), -1);
    lateness_limit = LagLimitCycles;
    run(60_000);
    drain(200_000);
    finish_case("long_stall");
  endtask

  // Expiries of a shadow batch while the list holds the walk on a word. Eight nodes
  // with both records in eight different far slots are expired one after another, each
  // as soon as the wheel can take one, so the two out-of-turn walk entries fill up and
  // later walks are dropped. Every expiry must be taken within a few cycles, and every
  // expired record must move with its new due step within one revolution and the lag
  // bound after the list takes records again.
  task automatic test_batch_expiry();
    localparam int Nodes = 8;
    longint asked;
    longint slowest;
    longint released_at;
    longint latest;
    start_case();
    visit_gap = 2;
    push_gap = 1;
    for (int unsigned r = 0; r < 2000; r++) queue_push(r, r, now_step + 200 + longint'(r % 8));
    for (int n = 0; n < Nodes; n++) begin
      for (int unsigned k = 0; k < 40; k++) begin
        int unsigned node = 2048 + 64 * n + k;
        queue_push(node, 2000 + 80 * n + 2 * k, now_step + 3_000 + 400 * n);
        queue_push(Entries + node, 2001 + 80 * n + 2 * k, now_step + 5_000 + 400 * n);
      end
    end
    while (moves < 40) step();
    hold_percent = 100;
    visit_gap = 1 << 30;
    run(200);
    if (!(move_valid && !move_ready)) fail("the walk is not held");
    slowest = 0;
    for (int n = 0; n < Nodes; n++) begin
      forced_node = 2048 + 64 * n + 7;
      forced_pir = 1'b1;
      forced_cir = 1'b1;
      forced_batch = 1'b1;
      asked = cycle_count;
      while (forced_node >= 0 && cycle_count - asked < 1_000) step();
      if (forced_node >= 0) fail($sformatf("expiry %0d not taken in 1,000 cycles", n));
      if (last_expiry - asked > slowest) slowest = last_expiry - asked;
      run(24);
    end
    forced_node = -1;
    if (slowest > 8) fail($sformatf("an expiry waited %0d cycles for the wheel", slowest));
    if (dropped_walks == 0) fail("no out-of-turn walk was dropped");
    run(2_000);
    hold_percent = 0;
    visit_gap = 2;
    released_at = cycle_count;
    run(140_000);
    latest = 0;
    for (int n = 0; n < Nodes; n++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int unsigned record = kind * Entries + 2048 + 64 * n + 7;
        if (where[record] == OnWheel) fail($sformatf("expired record %0d never moved", record));
        else if (moved_at[record] - released_at > latest) latest = moved_at[record] - released_at;
      end
    end
    if (latest > 4096 * SlotSteps * StepCycles + LagLimitCycles) begin
      fail($sformatf("an expired record moved %0d cycles after the hold ended", latest));
    end
    $display("batch_expiry: slowest expiry %0d cycles, %0d walks dropped, expired records moved within %0d cycles of the hold",
             slowest, dropped_walks, latest);
    drain(200_000);
    finish_case("batch_expiry");
  endtask

  // MAIN
  function automatic bit selected(string name);
    if (chosen_case == name) case_found = 1'b1;
    return chosen_case == "" || chosen_case == name;
  endfunction

  // Entries 0 to 9 and 20 to 29 of the short-wait list hold records due at step D and
  // entries 10 to 19 records due at D + 1. One record is taken every other cycle, so the
  // records due at D + 1 are ready while ten due at D still wait. Every record taken
  // must be due no later than any other record in the list that is ready.
  task automatic test_short_list_order();
    localparam longint FirstDue = 40;
    listed_t held_entries[$];
    longint short_step;
    int unsigned taken;
    start_case();
    short_step = FirstDue - 6;
    short_now = wrapped(short_step);
    for (int unsigned e = 0; e < 30; e++) begin
      longint due = (e >= 10 && e < 20) ? FirstDue + 1 : FirstDue;
      short_push = 1'b1;
      short_push_record = RecordWidth'(e);
      short_push_due = wrapped(due);
      held_entries.push_back('{record: e, due: due});
      #0.1;
      if (!short_taken) fail("short-wait list full early");
      @(negedge clk);
    end
    short_push = 1'b0;
    taken = 0;
    for (int c = 0; c < 8 * 60 && held_entries.size() != 0; c++) begin
      if (c % StepCycles == 0) begin
        short_step++;
        short_now = wrapped(short_step);
      end
      short_pop = 1'b0;
      short_stall = c % 2 != 0;
      #0.1;
      if (c % 2 == 0 && short_pop_valid) begin
        int index = -1;
        foreach (held_entries[k]) if (held_entries[k].record == short_pop_record) index = k;
        if (index < 0) begin
          fail($sformatf("record %0d taken that is not in the list", short_pop_record));
        end else begin
          if (held_entries[index].due > short_step) begin
            fail($sformatf("record %0d taken before its due step", short_pop_record));
          end
          foreach (held_entries[k]) begin
            if (held_entries[k].due <= short_step && held_entries[k].due < held_entries[index].due) begin
              fail($sformatf("record %0d due %0d taken ahead of record %0d due %0d", short_pop_record,
                             held_entries[index].due, held_entries[k].record, held_entries[k].due));
              break;
            end
          end
          held_entries.delete(index);
        end
        short_pop = 1'b1;
        taken++;
      end
      @(negedge clk);
      cycle_count++;
    end
    short_pop = 1'b0;
    short_stall = 1'b0;
    if (held_entries.size() != 0) fail($sformatf("%0d records never taken", held_entries.size()));
    moves = taken;
    finish_case("short_list_order");
  endtask

  // RETURNS CASES
  // The bench arms records with their due steps and takes a ready record in every
  // odd cycle, as the level's service slots do, while the step count changes in even
  // cycles. A record due at step d must be
  // taken within 2 + 2 x k cycles of the first cycle of d, where k counts the records
  // due no later than d that were taken in between.
  typedef struct {
    int unsigned record;
    longint due;
  } armed_t;

  armed_t arm_queue[$];  // armed in order, one per cycle
  longint returns_due[Records];
  bit returns_waiting[Records];
  longint taken_cycle[$];
  longint taken_due[$];
  int unsigned taken_record[$];
  int unsigned returns_taken;
  longint returns_worst;

  longint returns_base;  // cycle count at the start of the case
  bit returns_hold;  // no record is taken
  bit returns_check_cir;  // CIR records are checked against the bound too
  bit returns_pir_first;  // a PIR record counts only PIR records ahead of it

  task automatic returns_start();
    start_case();
    returns_now = '0;
    returns_base = cycle_count;
    returns_hold = 1'b0;
    returns_check_cir = 1'b1;
    returns_pir_first = 1'b0;
    arm_queue.delete();
    taken_cycle.delete();
    taken_due.delete();
    taken_record.delete();
    for (int r = 0; r < Records; r++) returns_waiting[r] = 1'b0;
    returns_taken = 0;
    returns_worst = -1_000_000;
  endtask

  task automatic returns_take(int unsigned record);
    longint ready_cycle;
    longint lateness;
    int unsigned ahead;
    if (!returns_waiting[record]) begin
      fail($sformatf("record %0d taken that was not armed", record));
      return;
    end
    returns_waiting[record] = 1'b0;
    if (returns_due[record] > now_step) begin
      fail($sformatf("record %0d due %0d taken at step %0d", record, returns_due[record], now_step));
    end
    ready_cycle = returns_base + returns_due[record] * StepCycles;
    ahead = 0;
    foreach (taken_cycle[k]) begin
      if (taken_cycle[k] >= ready_cycle && taken_due[k] <= returns_due[record]
          && !(returns_pir_first && record < Entries && taken_record[k] >= Entries))
        ahead++;
    end
    lateness = cycle_count - ready_cycle;
    if (lateness > returns_worst) returns_worst = lateness;
    if ((record < Entries || returns_check_cir) && lateness > 2 + 2 * longint'(ahead)) begin
      fail($sformatf("record %0d due %0d taken %0d cycles after its due step with %0d ahead", record,
                     returns_due[record], lateness, ahead));
    end
    taken_cycle.push_back(cycle_count);
    taken_due.push_back(returns_due[record]);
    taken_record.push_back(record);
    returns_taken++;
  endtask

  // One cycle: an arm push from the queue, and a take in every odd cycle.
  task automatic returns_cycle();
    returns_arm = 1'b0;
    returns_pop = 1'b0;
    if (arm_queue.size() != 0) begin
      armed_t item = arm_queue.pop_front();
      returns_arm = 1'b1;
      returns_arm_record = RecordWidth'(item.record);
      returns_arm_due = wrapped(item.due);
      returns_due[item.record] = item.due;
      returns_waiting[item.record] = 1'b1;
      pushes++;
    end
    returns_stall = (cycle_count - returns_base) % 2 == 0 || returns_hold;
    #1;
    if (!returns_stall && returns_pop_valid) begin
      returns_pop = 1'b1;
      returns_take(int'(returns_pop_record));
    end
    @(posedge clk);
    cycle_count++;
    @(negedge clk);
    if ((cycle_count - returns_base) % StepCycles == 0) now_step++;
    returns_now = wrapped(now_step);
  endtask

  task automatic returns_run_until(longint step);
    while (now_step < step) returns_cycle();
  endtask

  task automatic returns_drain();
    longint limit = cycle_count + 20_000;
    bit remaining = 1'b1;
    while (remaining && cycle_count < limit) begin
      returns_cycle();
      remaining = arm_queue.size() != 0;
      for (int r = 0; r < Records && !remaining; r++) remaining = returns_waiting[r];
    end
    for (int r = 0; r < Records; r++) begin
      if (returns_waiting[r]) fail($sformatf("record %0d due %0d never taken", r, returns_due[r]));
    end
    moves = returns_taken;
    worst_slot_lateness = returns_worst;
    returns_pop = 1'b0;
    returns_arm = 1'b0;
    #0.3 rst_n = 1'b0;
    returns_now = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Record X due at step D waits on the wheel while the arm fills the short-wait list
  // with 32 records due at D + 1 to D + 3, before the scanner reaches X's slot. X must
  // take the place of one of them and be taken at D.
  task automatic test_full_list_ahead();
    localparam longint Due = 400;
    returns_start();
    arm_queue.push_back('{record: 0, due: Due});
    returns_run_until(Due - 6);
    for (int unsigned r = 1; r <= ShortEntries; r++) begin
      arm_queue.push_back('{record: r, due: Due + 1 + (r % 3)});
    end
    returns_run_until(Due + 8);
    returns_drain();
    finish_case("full_list_ahead");
  endtask

  // Twenty-eight records due at D - 1 fill most of the list from slot d - 1. In slot d,
  // record X due at D is armed first and 28 records due at D + 3 after it, so the walk
  // offers those 28 first and finds the list full. X must not wait behind them, and
  // every record is checked against the bound.
  task automatic test_walk_behind_held();
    localparam longint Due = 400;
    returns_start();
    for (int unsigned r = 0; r < 28; r++) arm_queue.push_back('{record: r, due: Due - 1});
    arm_queue.push_back('{record: 100, due: Due});
    for (int unsigned r = 200; r < 228; r++) arm_queue.push_back('{record: r, due: Due + 3});
    returns_run_until(Due + 8);
    returns_drain();
    finish_case("walk_behind_held");
  endtask

  // The arm fills the list with records due 7 steps ahead, and then pushes a record due
  // one step ahead, which must take the place of one of them rather than go onto the
  // wheel as a late push.
  task automatic test_arm_into_full_list();
    localparam longint Due = 400;
    returns_start();
    returns_run_until(Due - 7);
    for (int unsigned r = 0; r < ShortEntries; r++) arm_queue.push_back('{record: r, due: Due});
    while (arm_queue.size() != 0) returns_cycle();
    repeat (4) returns_cycle();
    arm_queue.push_back('{record: 100, due: now_step + 1});
    returns_run_until(Due + 8);
    returns_drain();
    finish_case("arm_into_full_list");
  endtask

  // The list is full of ready CIR records that are not taken. A PIR record armed with a
  // wait of one step must take the place of one of them and be taken at its due step
  // ahead of them, and the CIR record given up must come back.
  task automatic test_pir_over_cir();
    localparam longint Due = 400;
    returns_start();
    returns_check_cir = 1'b0;
    returns_pir_first = 1'b1;
    returns_hold = 1'b1;
    returns_run_until(Due - 7);
    for (int unsigned r = 0; r < ShortEntries; r++) begin
      arm_queue.push_back('{record: Entries + r, due: now_step + 1});
    end
    returns_run_until(Due);
    arm_queue.push_back('{record: 100, due: now_step + 1});
    repeat (6) returns_cycle();
    returns_hold = 1'b0;
    returns_run_until(Due + 8);
    returns_drain();
    finish_case("pir_over_cir");
  endtask

  // Eight records due at D wait on the wheel while the arm pushes a record due at D + 3
  // in each of 40 cycles, starting as the scanner takes their slot. The arm pushes
  // must not hold the moves, so the eight are taken at D.
  task automatic test_arm_run_moves();
    localparam longint Due = 400;
    returns_start();
    for (int unsigned r = 0; r < 8; r++) arm_queue.push_back('{record: r, due: Due});
    returns_run_until(Due - SlotSteps);
    while (cycle_count - returns_base < (Due - SlotSteps) * StepCycles - 6) returns_cycle();
    for (int unsigned r = 100; r < 140; r++) arm_queue.push_back('{record: r, due: Due + 3});
    returns_run_until(Due + 8);
    returns_drain();
    finish_case("arm_run_moves");
  endtask

  // The short-wait list alone. A ready record is not taken while the step count runs
  // on by more than half its wrap, and must then still be offered. A record pushed
  // with a due step that long ago must be ready at once, and one due a few steps
  // ahead must not.
  task automatic test_short_overdue();
    localparam longint HalfWrap = longint'(1) << (ShaperTimeWidth - 1);
    longint short_step;
    start_case();
    short_stall = 1'b0;
    short_pop = 1'b0;
    short_step = 20;
    short_now = wrapped(short_step);
    short_push = 1'b1;
    short_push_record = RecordWidth'(5);
    short_push_due = wrapped(22);
    @(negedge clk);
    short_push = 1'b0;
    short_step = 23;
    short_now = wrapped(short_step);
    repeat (4) @(negedge clk);
    if (!short_pop_valid) fail("a record due at step 22 is not ready at step 23");
    short_step += HalfWrap + 1_000;
    short_now = wrapped(short_step);
    repeat (4) @(negedge clk);
    if (!short_pop_valid || short_pop_record != RecordWidth'(5)) begin
      fail("a record ready for more than half the wrap of the step count is no longer offered");
    end
    short_pop = short_pop_valid;
    @(negedge clk);
    short_pop = 1'b0;

    short_push = 1'b1;
    short_push_record = RecordWidth'(6);
    short_push_due = wrapped(short_step - HalfWrap - 500);
    @(negedge clk);
    short_push_record = RecordWidth'(7);
    short_push_due = wrapped(short_step + 3);
    @(negedge clk);
    short_push = 1'b0;
    #0.1;
    if (!short_pop_valid || short_pop_record != RecordWidth'(6)) begin
      fail("a record pushed with a due step more than half a wrap ago is not ready");
    end
    short_pop = short_pop_valid;
    @(negedge clk);
    short_pop = 1'b0;
    #0.1;
    if (short_pop_valid) fail("a record due three steps ahead is offered");
    short_step += 3;
    short_now = wrapped(short_step);
    @(negedge clk);
    #0.1;
    if (!short_pop_valid || short_pop_record != RecordWidth'(7)) fail("a record due now is not offered");
    short_pop = short_pop_valid;
    @(negedge clk);
    short_pop = 1'b0;
    finish_case("short_overdue");
  endtask

  initial begin
    int unsigned seed;
    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("CASE=%s", chosen_case)) chosen_case = "";
    process::self().srandom(seed);
    $display("wheel: seed %0d", seed);
    cycle_count = 0;
    model_reset();
    quiet_knobs();
    @(negedge clk);

    if (selected("mixed_port")) test_mixed_port();
    if (selected("far_all")) test_far_all();
    if (selected("same_slot")) test_same_slot();
    if (selected("expiry_walk")) test_expiry_walk();
    if (selected("wrap")) test_wrap();
    if (selected("reset_mid")) test_reset_mid();
    if (selected("full_list")) test_full_list();
    if (selected("arm_runs")) test_arm_runs();
    if (selected("random")) test_random();
    if (selected("short_list_order")) test_short_list_order();
    if (selected("full_list_ahead")) test_full_list_ahead();
    if (selected("arm_run_moves")) test_arm_run_moves();
    if (selected("walk_behind_held")) test_walk_behind_held();
    if (selected("arm_into_full_list")) test_arm_into_full_list();
    if (selected("pir_over_cir")) test_pir_over_cir();
    if (selected("short_overdue")) test_short_overdue();
    if (selected("crowded_rewrite")) test_crowded_rewrite();
    if (selected("long_stall")) test_long_stall();
    if (selected("batch_expiry")) test_batch_expiry();

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed++;
    end
    $display("wheel: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
