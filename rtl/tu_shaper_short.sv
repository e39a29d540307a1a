// Short-wait list of one shaper level, records compared with the step count every cycle.
module tu_shaper_short
  import tu_pkg::*;
#(
    parameter int unsigned RecordWidth = 13,
    parameter int unsigned Entries = 32,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ShaperTimeWidth-1:0] now_i,  // op time of a service op issued now

    // records from the arm, due within the list's reach
    input  logic                       arm_valid_i,
    input  logic [    RecordWidth-1:0] arm_record_i,
    input  logic [ShaperTimeWidth-1:0] arm_due_i,
    output logic                       arm_taken_o,

    // records moved from the wheel
    input  logic                       move_valid_i,
    input  logic [    RecordWidth-1:0] move_record_i,
    input  logic [ShaperTimeWidth-1:0] move_due_i,
    output logic                       move_taken_o,

    // an entry given up, or a move sent back to the wheel
    input  logic                       back_empty_i,   // the give-back register is empty
    input  logic                       back_ready_i,   // it is empty or sends its record now
    output logic                       back_valid_o,
    output logic [    RecordWidth-1:0] back_record_o,
    output logic [ShaperTimeWidth-1:0] back_due_o,

    // a table write makes a record due at once
    input  logic                       expire_pir_i,
    input  logic                       expire_cir_i,
    input  logic [    RecordWidth-2:0] expire_node_i,
    input  logic [ShaperTimeWidth-1:0] expire_due_i,
    output logic                       holds_pir_o,    // the expired PIR record is listed here
    output logic                       holds_cir_o,

    // the oldest ready record, PIR records first, taken by a service op
    output logic                   pop_valid_o,
    output logic [RecordWidth-1:0] pop_record_o,
    input  logic                   pop_i,
    input  logic                   stall_i        // no service op can issue this cycle
);

  // No entry is due further ahead than this, so a due step that reads as later has
  // passed by more than half the wrap of the step count.
  localparam int unsigned AheadSteps = 8;

  if (Entries < 2 || Entries != (1 << IndexWidth)) begin : gen_entries_check
    $error("Entries must be a power of two of at least 2");
  end

  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [RecordWidth-1:0] record_t;
  typedef logic [IndexWidth-1:0] index_t;

  function automatic logic due_passed(stamp_t due, stamp_t now);
    return $signed(now - due) >= 0 || $signed(due - now) > $signed(stamp_t'(AheadSteps));
  endfunction

  function automatic logic later(stamp_t due, stamp_t than);
    return $signed(due - than) > 0;
  endfunction

  // Only the kind bit of a record is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_cir(record_t record);
    return record[RecordWidth-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [Entries-1:0] valid_q;
  record_t record_q[Entries];
  stamp_t due_q[Entries];
  logic [Entries-1:0] ready_q;  // ready, registered, until taken or given up
  logic [Entries-1:0] older_q[Entries];  // [e][j]: e became ready before j
  logic [Entries-1:0] cir_entry;
  logic [Entries-1:0] ready_now;

  // READY FLAGS
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      cir_entry[e] = is_cir(record_q[e]);
      ready_now[e] = valid_q[e] && (ready_q[e] || due_passed(due_q[e], now_i));
    end
  end

  // PICK
  // The pick reads only flops. PIR records go first, and within a kind the entry that
  // became ready first.
  logic [Entries-1:0] candidates;
  logic [Entries-1:0] oldest;
  index_t pop_index;

  always_comb begin
    candidates = ((ready_q & ~cir_entry) != '0) ? (ready_q & ~cir_entry) : ready_q;
    pop_index  = '0;
    for (int e = 0; e < Entries; e++) begin
      oldest[e] = candidates[e] && (candidates & ~older_q[e] & ~(Entries'(1) << e)) == '0;
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (oldest[e]) pop_index = index_t'(e);
    end
  end

  assign pop_valid_o  = ready_q != '0;
  assign pop_record_o = record_q[pop_index];

  logic [Entries-1:0] popped;
  assign popped = pop_i ? (Entries'(1) << pop_index) : '0;

  // FREE ENTRIES
  index_t low_free;
  index_t high_free;
  logic   any_free;
  logic   two_free;

  always_comb begin
    low_free  = '0;
    high_free = '0;
    any_free  = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        low_free = index_t'(e);
        any_free = 1'b1;
      end
    end
    for (int e = 0; e < Entries; e++) begin
      if (!valid_q[e]) high_free = index_t'(e);
    end
    two_free = any_free && low_free != high_free;
  end

  // ARM PUSH
  // A full list gives up an entry due later than the push, or any CIR entry for a PIR
  // record, because the arm cannot wait.
  logic [Entries-1:0] arm_candidates;
  index_t arm_victim;
  logic arm_evict;
  logic arm_take;
  index_t arm_index;

  always_comb begin
    arm_victim = '0;
    for (int e = 0; e < Entries; e++) begin
      arm_candidates[e] = valid_q[e] && !popped[e] && (
          (!ready_now[e] && later(due_q[e], arm_due_i)) || (!is_cir(arm_record_i) && cir_entry[e]));
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (arm_candidates[e]) arm_victim = index_t'(e);
    end
  end

  assign arm_evict = arm_valid_i && !any_free && back_empty_i && arm_candidates != '0;
  assign arm_take = arm_valid_i && (any_free || arm_evict);
  assign arm_index = any_free ? low_free : arm_victim;
  assign arm_taken_o = arm_take;

  // MOVE
  // A move without a free entry takes the place of an entry due later, or else goes
  // back to the wheel, so the walk goes on to the records behind it.
  logic [Entries-1:0] move_candidates;
  index_t move_victim;
  logic move_free;
  index_t move_free_index;
  logic move_exchange;
  logic move_bounce;
  logic move_take;
  index_t move_index;

  always_comb begin
    move_victim = '0;
    for (int e = 0; e < Entries; e++) begin
      move_candidates[e] = valid_q[e] && !ready_now[e] && !popped[e] &&
          later(due_q[e], move_due_i) && (!is_cir(move_record_i) || cir_entry[e]);
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (move_candidates[e]) move_victim = index_t'(e);
    end
  end

  assign move_free = (arm_take && !arm_evict) ? two_free : any_free;
  assign move_free_index = (arm_take && !arm_evict) ? high_free : low_free;
  assign move_exchange = move_valid_i && !move_free && back_ready_i && !arm_evict
      && move_candidates != '0;
  assign move_bounce = move_valid_i && !move_free && back_ready_i && !arm_evict
      && move_candidates == '0;
  assign move_take = move_valid_i && (move_free || move_exchange);
  assign move_index = move_exchange ? move_victim : move_free_index;
  assign move_taken_o = move_take || move_bounce;

  // EXPIRY
  logic [Entries-1:0] expired;

  always_comb begin
    holds_pir_o = 1'b0;
    holds_cir_o = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      expired[e] = valid_q[e] && ((expire_pir_i && record_q[e] == {1'b0, expire_node_i})
          || (expire_cir_i && record_q[e] == {1'b1, expire_node_i}));
      if (expired[e]) begin
        if (cir_entry[e]) holds_cir_o = 1'b1;
        else holds_pir_o = 1'b1;
      end
    end
  end

  // GIVE-BACK
  // A record given back after its due step goes with the current step, because its own
  // due step can lie more than half a wrap back after a long stall, where the wheel
  // would read it as ahead.
  index_t back_index;
  stamp_t back_due;
  assign back_index = arm_evict ? arm_victim : move_victim;
  assign back_valid_o = arm_evict || move_exchange || move_bounce;
  assign back_record_o = move_bounce ? move_record_i : record_q[back_index];
  assign back_due = move_bounce ? move_due_i : expired[back_index] ? expire_due_i : due_q[back_index];
  assign back_due_o = due_passed(back_due, now_i) ? now_i : back_due;

  // STATE
  // An entry written this cycle is ready at once when its due step has passed.
  logic [Entries-1:0] written;
  logic [Entries-1:0] written_ready;
  logic [Entries-1:0] freed;
  logic [Entries-1:0] kept;
  logic [Entries-1:0] ready_next;
  logic [Entries-1:0] newly;

  always_comb begin
    written = '0;
    written_ready = '0;
    freed = popped;
    if (arm_take) begin
      written[arm_index] = 1'b1;
      written_ready[arm_index] = due_passed(arm_due_i, now_i);
    end
    if (move_take) begin
      written[move_index] = 1'b1;
      written_ready[move_index] = due_passed(move_due_i, now_i);
    end
    freed = freed | written;
    kept = ready_q & ~freed;
    ready_next = (ready_now & ~freed) | written_ready;
    newly = ready_next & ~kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
    end else begin
      ready_q <= ready_next;
      valid_q <= (valid_q & ~popped) | written;
    end
  end

  // AGE ORDER
  // A newly ready entry is younger than every entry ready before, and older than every
  // entry not yet ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '{default: '0};
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (newly[e]) begin
          for (int j = 0; j < Entries; j++) begin
            older_q[e][j] <= !kept[j] && !(newly[j] && j < e);
            if (j != e) older_q[j][e] <= kept[j] || (newly[j] && j < e);
          end
        end
      end
    end
  end

  // Records and due steps are qualified by valid_q and need no reset.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (expired[e]) due_q[e] <= expire_due_i;
    end
    if (arm_take) begin
      record_q[arm_index] <= arm_record_i;
      due_q[arm_index] <= arm_due_i;
    end
    if (move_take) begin
      record_q[move_index] <= move_record_i;
      due_q[move_index] <= move_due_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  pushes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_take && move_take |-> arm_index != move_index);

  arm_into_free_or_given_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_take && valid_q[arm_index] |-> arm_evict);

  move_into_free_or_given_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_take && valid_q[move_index] |-> move_exchange);

  one_give_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_valid_o |-> $onehot(
      {arm_evict, move_exchange, move_bounce}
  ) && (arm_evict ? back_empty_i : back_ready_i));

  exchange_for_earlier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_exchange |-> later(
      due_q[move_victim], move_due_i
  ) && !ready_now[move_victim]);

  ready_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_q & ~valid_q) == '0);

  one_oldest_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q != '0 |-> $onehot(oldest));

  pop_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_valid_o);

  // A ready record waits at most one service slot for every other entry of its kind
  // ahead of it, and a CIR record also for every PIR record taken meanwhile, apart from
  // the slots that a table command, a refresh or a full event queue takes.
  logic [7:0] waited_q[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) waited_q[e] <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (!ready_q[e] || popped[e]) waited_q[e] <= '0;
        else if (!stall_i && !(pop_i && cir_entry[e] && !cir_entry[pop_index]) && waited_q[e] != '1)
          waited_q[e] <= waited_q[e] + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_wait_bound
    ready_record_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[e]) <= Entries);
  end
`endif

endmodule
