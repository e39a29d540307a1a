// Timer wheel of one shaper level, with one linked list of records per slot of four steps.
module tu_shaper_wheel
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    parameter int unsigned WheelSlots = 4096,  // a power of two, at least 128
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned RecordWidth = NodeWidth + 1  // {waits for CIR, node}
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ShaperTimeWidth-1:0] now_i,

    // records from the arm, taken in every cycle
    input logic                       push_valid_i,
    input logic [    RecordWidth-1:0] push_record_i,
    input logic [ShaperTimeWidth-1:0] push_due_i,

    // a table write makes the node's records due at once
    input logic                       expire_valid_i,
    input logic [      NodeWidth-1:0] expire_node_i,
    input logic                       expire_pir_i,
    input logic                       expire_cir_i,
    input logic [ShaperTimeWidth-1:0] expire_due_i,

    // records due by the slot being scanned, into the short-wait list
    output logic                       move_valid_o,
    output logic [    RecordWidth-1:0] move_record_o,
    output logic [ShaperTimeWidth-1:0] move_due_o,
    input  logic                       move_ready_i,

    output logic busy_o,  // an expiry or one of its out-of-turn walks is still pending
    output logic expiry_ready_o  // an expiry can be taken, and its walk may be dropped
);

  localparam int unsigned SlotWidth = $clog2(WheelSlots);
  localparam int unsigned StepsLog2 = 2;  // steps per slot
  localparam int unsigned NumberWidth = ShaperTimeWidth - StepsLog2;
  localparam int unsigned Records = 2 * Entries;
  localparam int unsigned ReachMargin = 64;  // slots the scanner may lag before the fallback
  localparam int unsigned FarPerSlot = 32;
  localparam int unsigned FallbackSpan = Records / FarPerSlot;  // slots the fallback steps back
  localparam int unsigned WaitLog2 = 16;  // no due step is 2^16 steps or more from now
  localparam int unsigned LeadSlots = 2;  // the scanner leads now by at most two slots

  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [NumberWidth-1:0] number_t;  // slot number, unwrapped
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RecordWidth-1:0] record_t;

  localparam number_t Reach = number_t'(WheelSlots - ReachMargin);
  localparam number_t Last = number_t'(WheelSlots - 1);
  localparam number_t FallbackLow = number_t'(WheelSlots - 1 - FallbackSpan);
  localparam number_t OverdueSet = number_t'((1 << (NumberWidth - 2)) + LeadSlots);
  localparam number_t OverdueEnd = number_t'(1 << (NumberWidth - 1));
  localparam number_t OverdueClear = number_t'((1 << (NumberWidth - 3)) + LeadSlots);
  localparam number_t MarkedAhead = number_t'((1 << (WaitLog2 - StepsLog2)) + 1);

  typedef struct packed {
    logic    next_valid;
    record_t next;
    stamp_t  due;
    logic    marked;  // due step set while the scanner was overdue, compared with now
    slot_t   slot;
  } word_t;

  typedef struct packed {
    logic    valid;
    record_t record;
    stamp_t  due;
  } push_t;

  typedef struct packed {
    logic    valid;
    record_t record;
    stamp_t  due;
    logic    marked;
  } repush_t;

  typedef struct packed {
    logic    valid;
    record_t record;
    stamp_t  due;
    logic    marked;
    slot_t   slot;
    logic    forward;  // the old head is the record written in the cycle before
    record_t forward_record;
  } write_t;

  typedef enum logic [1:0] {
    ScanIdle,
    ScanHead,
    ScanWalk
  } scan_e;

  if (WheelSlots < 128 || WheelSlots != (1 << SlotWidth)) begin : gen_slots_check
    $error("WheelSlots must be a power of two of at least 128");
  end

  // The steps inside a slot play no part in its number.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic number_t number_of(stamp_t due);
    return due[ShaperTimeWidth-1:StepsLog2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic not_after(number_t a, number_t b);
    return $signed(a - b) <= 0;
  endfunction

  number_t now_slot;
  assign now_slot = number_of(now_i);

  // A marked record is due when its slot is not after now's, or when it reads further
  // ahead than any wait, which means that its due step passed more than 2^17 slots ago.
  function automatic logic marked_due(stamp_t due);
    number_t gap;
    gap = number_of(due) - now_slot;
    return $signed(gap) <= 0 || $signed(gap) > $signed(MarkedAhead);
  endfunction

  // STATE
  logic [WheelSlots-1:0] valid_q;  // slot holds a list
  number_t scan_q;
  scan_e scan_state_q;
  logic detached_q;  // own slot detached once since the scanner reached it
  logic first_detach_q;  // the walk follows the first detach of the scanner's slot
  logic extra_walk_q;  // the walk is of a slot out of turn
  record_t current_q;
  logic fresh_q;  // the word RAM output is the current record's word
  logic have_q;  // hold_q is the current record's word
  word_t hold_q;
  logic head_forward_q;
  record_t head_forward_record_q;
  push_t entry_q;
  repush_t repush_q;
  write_t write_q;
  number_t fallback_slot_q;
  logic [$clog2(FarPerSlot)-1:0] fallback_count_q;
  logic overdue_q;  // the scanner is 2^16 or more slots behind now

  // expiry held for the write port, its look-up and the slots to walk out of turn
  logic expire_pir_q;
  logic expire_cir_q;
  logic [NodeWidth-1:0] expire_node_q;
  stamp_t expire_due_q;
  logic expire_marked_q;
  logic lookup_q;
  logic [1:0] extra_valid_q;
  slot_t extra_slot_q[2];

  // EXPIRY MATCHES
  function automatic logic arriving(record_t record);
    return expire_valid_i && ((expire_pir_i && record == {1'b0, expire_node_i}) ||
                              (expire_cir_i && record == {1'b1, expire_node_i}));
  endfunction

  function automatic logic waiting(record_t record);
    return (expire_pir_q && record == {1'b0, expire_node_q}) ||
        (expire_cir_q && record == {1'b1, expire_node_q});
  endfunction

  // WORD RAM OUTPUTS
  word_t read_word;
  record_t head_read;

  // OVERDUE SCANNER
  // The lag is read with the scanner's lead added, so a caught-up scanner never reads
  // as far behind. A stall can take it past 2^17 slots, where the signed compares with
  // now wrap, so the bit is set at 2^16 and kept until the lag is below 2^15.
  number_t lag_read;
  logic overdue_set;
  logic overdue_clear;

  assign lag_read = now_slot - scan_q + number_t'(LeadSlots);
  assign overdue_set = lag_read >= OverdueSet && lag_read < OverdueEnd;
  assign overdue_clear = lag_read < OverdueClear;

  // CURRENT WORD
  // A word read from the RAM takes a waiting expiry, and any copy takes one arriving now.
  logic   walking;
  logic   available;
  word_t  word;
  stamp_t word_due;
  logic   word_marked;
  logic   marked_now;
  logic   due_by_scan;
  logic   due_by_now;
  logic   due_listed_now;  // moved with the current step as its due step
  logic   to_list;
  logic   record_done;
  logic   repush_free;
  logic   repush_enter;

  assign walking = scan_state_q == ScanWalk;
  assign available = walking && (fresh_q || have_q);
  assign word = fresh_q ? read_word : hold_q;

  always_comb begin
    word_due = word.due;
    word_marked = word.marked;
    if ((fresh_q && waiting(current_q)) || arriving(current_q)) begin
      word_due = arriving(current_q) ? expire_due_i : expire_due_q;
      word_marked = arriving(current_q) ? overdue_q : expire_marked_q;
    end
  end

  assign marked_now = overdue_q && word_marked;
  assign due_by_scan = not_after(number_of(word_due), scan_q);
  assign due_by_now = not_after(number_of(word_due), now_slot);
  assign to_list = available && (marked_now ? marked_due(word_due) : due_by_scan);
  assign repush_free = !repush_q.valid || repush_enter;
  assign record_done = available && (to_list ? move_ready_i : repush_free);

  // An unmarked record moved while overdue, or a marked one whose step has wrapped, can
  // be due more than 2^19 steps ago, so it is listed as due now.
  assign move_valid_o = to_list;
  assign move_record_o = current_q;
  assign due_listed_now = overdue_q && !(marked_now && due_by_now);
  assign move_due_o = due_listed_now ? now_i : word_due;

  // READ STAGE
  // An arm push always goes in, as the arm cannot wait. A re-push or a detach goes in
  // only while no expiry waits, so that the write port comes free for it.
  logic expiry_waiting;
  logic entry_enter;
  logic detach;
  logic detach_extra;
  slot_t detach_slot;
  record_t op_record;
  stamp_t op_due;
  logic op_marked;
  number_t op_number;
  logic op_late;
  logic fallback;
  logic fallback_stale;
  number_t reach;
  logic op_far;
  number_t op_target;
  slot_t op_slot;
  logic own_wants;
  logic extra_wants;
  logic read_free;

  assign expiry_waiting = expire_pir_q || expire_cir_q;
  assign entry_enter = entry_q.valid;
  assign repush_enter = !entry_q.valid && repush_q.valid && !expiry_waiting;
  assign read_free = !entry_q.valid && !repush_q.valid && !expiry_waiting;

  assign own_wants = valid_q[slot_t'(scan_q)] || (write_q.valid && write_q.slot == slot_t'(scan_q));
  assign extra_wants = extra_valid_q[0];
  assign detach_extra = scan_state_q == ScanIdle && extra_wants && read_free;
  assign detach = scan_state_q == ScanIdle && !extra_wants && own_wants && read_free;
  assign detach_slot = detach_extra ? extra_slot_q[0] : slot_t'(scan_q);

  // While the scanner is overdue an arm push is marked, a re-push keeps its mark, and a
  // marked record goes to the fallback slot, as its due step is set against now.
  always_comb begin
    op_record = entry_enter ? entry_q.record : repush_q.record;
    op_due = entry_enter ? entry_q.due : repush_q.due;
    op_marked = overdue_q && (entry_enter || repush_q.marked);
    if (arriving(op_record)) begin
      op_due = expire_due_i;
      op_marked = overdue_q;
    end
    op_number = number_of(op_due);
    op_late = !op_marked && not_after(op_number, scan_q);
    fallback = overdue_q || $signed((now_slot + Reach) - (scan_q + Last)) > 0;
    fallback_stale = $signed(fallback_slot_q - (scan_q + FallbackLow)) < 0;
    reach = fallback ? fallback_slot_q : now_slot + Reach;
    op_far = op_marked || $signed(op_number - reach) > 0;
    if (op_late) op_target = scan_q;
    else if (op_far) op_target = reach;
    else op_target = op_number;
    op_slot = slot_t'(op_target);
  end

  logic op_enter;
  assign op_enter = entry_enter || repush_enter;

  // HEAD RAM
  // A detach reads the head of its slot, and a push the old head of its target.
  record_t head_next;
  logic head_write;

  assign head_write = write_q.valid;
  assign head_next  = write_q.forward ? write_q.forward_record : head_read;

  tu_ram_1r1w #(
      .Depth(WheelSlots),
      .Width(RecordWidth)
  ) u_heads (
      .clk_i  (clk_i),
      .re_i   (op_enter || detach || detach_extra),
      .raddr_i(op_enter ? op_slot : detach_slot),
      .rdata_o(head_read),
      .we_i   (head_write),
      .waddr_i(write_q.slot),
      .wdata_i(write_q.record),
      .wmask_i('1)
  );

  // WORD RAM
  // An expiry writes the new due while it reads the old word, whose slot index names the
  // list that holds the record. It goes in a cycle without a write stage op and takes
  // the read port from the walk.
  logic expire_write;
  record_t expire_record;
  logic walk_read;
  record_t walk_address;
  word_t write_word;
  stamp_t write_due;

  assign expire_write  = expiry_waiting && !write_q.valid;
  assign expire_record = expire_pir_q ? {1'b0, expire_node_q} : {1'b1, expire_node_q};

  // The next word is read in every cycle that holds a word, whether or not the current
  // record is done, so the compare stays off the address path.
  always_comb begin
    walk_read = 1'b0;
    walk_address = current_q;
    if (scan_state_q == ScanHead) begin
      walk_read = 1'b1;
      walk_address = head_forward_q ? head_forward_record_q : head_read;
    end else if (available) begin
      walk_read = word.next_valid;
      walk_address = word.next;
    end else if (walking) begin
      walk_read = 1'b1;
    end
  end

  always_comb begin
    write_due = arriving(write_q.record) ? expire_due_i : write_q.due;
    write_word.next_valid = valid_q[write_q.slot];
    write_word.next = head_next;
    write_word.due = write_due;
    write_word.marked = arriving(write_q.record) ? overdue_q : write_q.marked;
    write_word.slot = write_q.slot;
  end

  word_t expire_word;
  word_t expire_mask;

  always_comb begin
    expire_word = '0;
    expire_word.due = expire_due_q;
    expire_word.marked = expire_marked_q;
    expire_mask = '0;
    expire_mask.due = '1;
    expire_mask.marked = 1'b1;
  end

  tu_ram_1r1w #(
      .Depth(Records),
      .Width($bits(word_t))
  ) u_words (
      .clk_i  (clk_i),
      .re_i   (expire_write || walk_read),
      .raddr_i(expire_write ? expire_record : walk_address),
      .rdata_o(read_word),
      .we_i   (write_q.valid || expire_write),
      .waddr_i(expire_write ? expire_record : write_q.record),
      .wdata_i(expire_write ? expire_word : write_word),
      .wmask_i(expire_write ? expire_mask : '1)
  );

  // A record is found when a copy of it is in the wheel's registers or is the word that
  // the walk holds or reads now.
  function automatic logic found(record_t record);
    return (entry_q.valid && entry_q.record == record) ||
        (repush_q.valid && repush_q.record == record) ||
        (write_q.valid && write_q.record == record) ||
        (walking && current_q == record && (fresh_q || have_q));
  endfunction

  // SCANNER
  logic advance;
  logic op_targets_scan;
  logic write_targets_scan;
  logic walk_issued;

  assign op_targets_scan = op_enter && op_slot == slot_t'(scan_q);
  assign write_targets_scan = write_q.valid && write_q.slot == slot_t'(scan_q);
  assign advance = scan_state_q == ScanIdle && !extra_wants && !own_wants && !op_targets_scan
      && !write_targets_scan && (!repush_q.valid || repush_enter)
      && (overdue_q || not_after(
      scan_q, now_slot
  ));
  assign walk_issued = walk_read && !expire_write;

  // The look-up of an expired record's slot, from the word read with its write. With
  // both walk entries taken the walk is dropped, as a batch does not wait for them, and
  // the record moves when the scanner reaches its slot in turn.
  logic  lookup_walk;
  logic  extra_full;
  slot_t lookup_slot;

  assign lookup_slot = read_word.slot;
  assign lookup_walk = lookup_q && lookup_slot != slot_t'(scan_q) && valid_q[lookup_slot];
  assign extra_full  = extra_valid_q[1] && !detach_extra;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      scan_q <= '0;
      scan_state_q <= ScanIdle;
      detached_q <= 1'b0;
      first_detach_q <= 1'b0;
      extra_walk_q <= 1'b0;
      current_q <= '0;
      fresh_q <= 1'b0;
      have_q <= 1'b0;
      hold_q <= '0;
      head_forward_q <= 1'b0;
      head_forward_record_q <= '0;
      entry_q <= '0;
      repush_q <= '0;
      write_q <= '0;
      fallback_slot_q <= '0;
      fallback_count_q <= '0;
      overdue_q <= 1'b0;
      expire_pir_q <= 1'b0;
      expire_cir_q <= 1'b0;
      expire_node_q <= '0;
      expire_due_q <= '0;
      expire_marked_q <= 1'b0;
      lookup_q <= 1'b0;
      extra_valid_q <= '0;
      extra_slot_q <= '{default: '0};
    end else begin
      // ENTRY AND RE-PUSH REGISTERS
      entry_q.valid <= push_valid_i;
      entry_q.record <= push_record_i;
      entry_q.due <= push_due_i;

      if (repush_enter) begin
        repush_q.valid <= 1'b0;
      end else if (arriving(repush_q.record)) begin
        repush_q.due <= expire_due_i;
        repush_q.marked <= overdue_q;
      end
      if (available && !to_list && record_done) begin
        repush_q.valid  <= 1'b1;
        repush_q.record <= current_q;
        repush_q.due    <= word_due;
        repush_q.marked <= word_marked;
      end

      // OVERDUE BIT
      if (overdue_clear) overdue_q <= 1'b0;
      else if (overdue_set) overdue_q <= 1'b1;

      // WRITE STAGE
      write_q.valid <= op_enter;
      if (op_enter) begin
        write_q.record <= op_record;
        write_q.due <= op_due;
        write_q.marked <= op_marked;
        write_q.slot <= op_slot;
        write_q.forward <= write_q.valid && write_q.slot == op_slot;
        write_q.forward_record <= write_q.record;
      end
      if (write_q.valid) valid_q[write_q.slot] <= 1'b1;

      // FALLBACK SLOT
      // It follows the last slot of the wheel until the scanner falls 64 slots behind,
      // then steps back one slot after every 32 far records placed in it. It starts
      // again from the last slot once the scanner has come within FallbackLow of it.
      if (!fallback || fallback_stale) begin
        fallback_slot_q  <= scan_q + Last;
        fallback_count_q <= '0;
      end else if (op_enter && !op_late && op_far) begin
        fallback_count_q <= fallback_count_q + 1'b1;
        if (fallback_count_q == '1) fallback_slot_q <= fallback_slot_q - 1'b1;
      end

      // DETACH AND WALK
      if (detach || detach_extra) begin
        valid_q[detach_slot] <= 1'b0;
        head_forward_q <= write_q.valid && write_q.slot == detach_slot;
        head_forward_record_q <= write_q.record;
      end

      case (scan_state_q)
        ScanIdle: begin
          if (detach_extra) begin
            extra_valid_q   <= {1'b0, extra_valid_q[1]};
            extra_slot_q[0] <= extra_slot_q[1];
            if (valid_q[detach_slot] || (write_q.valid && write_q.slot == detach_slot)) begin
              scan_state_q   <= ScanHead;
              extra_walk_q   <= 1'b1;
              first_detach_q <= 1'b0;
            end
          end else if (detach) begin
            scan_state_q   <= ScanHead;
            extra_walk_q   <= 1'b0;
            detached_q     <= 1'b1;
            first_detach_q <= !detached_q;
          end else if (advance) begin
            scan_q <= scan_q + 1'b1;
            detached_q <= 1'b0;
          end
        end
        ScanHead: begin
          scan_state_q <= ScanWalk;
          current_q <= walk_address;
          fresh_q <= walk_issued;
          have_q <= 1'b0;
        end
        default: begin
          if (record_done) begin
            if (word.next_valid) begin
              current_q <= word.next;
              fresh_q   <= walk_issued;
              have_q    <= 1'b0;
            end else begin
              scan_state_q <= ScanIdle;
              fresh_q <= 1'b0;
              have_q <= 1'b0;
            end
          end else if (available) begin
            hold_q        <= word;
            hold_q.due    <= word_due;
            hold_q.marked <= word_marked;
            have_q        <= 1'b1;
            fresh_q       <= 1'b0;
          end else begin
            fresh_q <= walk_issued;
          end
        end
      endcase

      // EXPIRY
      // A copy found in the wheel's registers takes the due step at once, and a waiting
      // record is done when the walk reads it or the arm pushes it again.
      lookup_q <= expire_write;
      if (expire_write) begin
        if (expire_pir_q) expire_pir_q <= 1'b0;
        else expire_cir_q <= 1'b0;
      end
      if (available && waiting(current_q)) begin
        if (current_q[RecordWidth-1]) expire_cir_q <= 1'b0;
        else expire_pir_q <= 1'b0;
      end
      if (entry_q.valid && waiting(entry_q.record)) begin
        if (entry_q.record[RecordWidth-1]) expire_cir_q <= 1'b0;
        else expire_pir_q <= 1'b0;
      end
      if (expire_valid_i) begin
        expire_pir_q <= expire_pir_i && !found({1'b0, expire_node_i});
        expire_cir_q <= expire_cir_i && !found({1'b1, expire_node_i});
        expire_node_q <= expire_node_i;
        expire_due_q <= expire_due_i;
        expire_marked_q <= overdue_q;
      end

      if (lookup_walk && !extra_full) begin
        if (!extra_valid_q[0] || (detach_extra && !extra_valid_q[1])) begin
          extra_valid_q[0] <= 1'b1;
          extra_slot_q[0]  <= lookup_slot;
        end else begin
          extra_valid_q[1] <= 1'b1;
          extra_slot_q[1]  <= lookup_slot;
        end
      end
    end
  end

  assign busy_o = expiry_waiting || lookup_q || extra_valid_q != '0;
  assign expiry_ready_o = !expiry_waiting && !lookup_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // Records on the wheel and their slots, as a model for the checks below.
  localparam int unsigned LagLimitCycles = 32 + 3 * Records / 32 + 8;

  logic [Records-1:0] linked_q;
  logic [Records-1:0] fallback_placed_q;
  slot_t placed_q[Records];
  int unsigned slot_records_q[WheelSlots];
  slot_t walk_slot_q;
  logic walk_left;
  slot_t left_slot;

  assign walk_left = record_done;
  assign left_slot = placed_q[current_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
      fallback_placed_q <= '0;
      slot_records_q <= '{default: 0};
      walk_slot_q <= '0;
    end else begin
      if (to_list && move_ready_i) linked_q[current_q] <= 1'b0;
      if (push_valid_i) linked_q[push_record_i] <= 1'b1;
      if (write_q.valid) placed_q[write_q.record] <= write_q.slot;
      if (op_enter) fallback_placed_q[op_record] <= fallback && !op_late && op_far;
      if (detach || detach_extra) walk_slot_q <= detach_slot;
      if (write_q.valid && walk_left && left_slot == write_q.slot) begin
        slot_records_q[left_slot] <= slot_records_q[left_slot];
      end else begin
        if (write_q.valid) slot_records_q[write_q.slot] <= slot_records_q[write_q.slot] + 1;
        if (walk_left) slot_records_q[left_slot] <= slot_records_q[left_slot] - 1;
      end
    end
  end

  one_record_per_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> !linked_q[push_record_i]);

  walked_record_was_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) available |-> linked_q[current_q]);

  walked_from_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      available |-> placed_q[current_q] == walk_slot_q);

  no_record_left_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> slot_records_q[slot_t'(scan_q)] == 0);

  expiry_of_record_on_wheel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_valid_i |-> (!expire_pir_i || linked_q[{1'b0, expire_node_i}])
      && (!expire_cir_i || linked_q[{1'b1, expire_node_i}]));

  no_expiry_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_valid_i |-> !expiry_waiting && !lookup_q);

  // Every push is due within 2^16 steps of now either way, so a due step compared with
  // the scanner or with now never wraps.
  localparam int WaitSpan = 1 << WaitLog2;
  int push_gap;

  assign push_gap = int'($signed(push_due_i - now_i));

  push_due_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_gap >= -WaitSpan && push_gap <= WaitSpan);

  overdue_clear_when_caught_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue_clear |=> !overdue_q);

  // A far record placed by the reach is walked again no sooner than 4,031 slots on.
  far_record_placed_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_enter && !op_late && op_far && !fallback |-> op_target - scan_q >= Reach - 1);

  placement_not_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_enter |-> $signed(
      op_target - scan_q
  ) >= 0 && op_target - scan_q <= Last);

  // The scanner stays within one slot of the step count while the short-wait list has
  // room, so a record is moved before its due step.
  int scan_lead;

  assign scan_lead = int'($signed(scan_q - now_slot));

  scanner_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overdue_q |-> scan_lead <= 1);

  // LAG BOUND
  // While behind, the cycles that are not excused are far walks and the three cycles of
  // each new slot, so the lag is at most LagLimitCycles beyond the excused ones.
  logic behind;
  logic counted;
  logic far_walk;
  int unsigned excused_q;
  longint lag_cycles;

  assign behind = overdue_q || not_after(scan_q, now_slot);
  assign far_walk = available && !to_list && record_done && !extra_walk_q
      && !fallback_placed_q[current_q];

  always_comb begin
    counted = 1'b0;
    case (scan_state_q)
      ScanIdle: counted = (detach && !detached_q) || advance;
      ScanHead: counted = first_detach_q;
      default:  counted = far_walk;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) excused_q <= 0;
    else if (!behind) excused_q <= 0;
    else if (!counted) excused_q <= excused_q + 1;
  end

  assign lag_cycles = longint'($signed(now_i - {scan_q, 2'b00})) * 8;

  lag_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      behind && !overdue_q |-> lag_cycles <= longint'(LagLimitCycles) + longint'(excused_q));

  move_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      to_list && move_ready_i && !overdue_q && number_of(
      word_due
  ) == scan_q |-> lag_cycles <= longint'(LagLimitCycles) + longint'(excused_q));
`endif

endmodule
