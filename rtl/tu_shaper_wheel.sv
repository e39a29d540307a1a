// Timer wheel of one shaper level, with one linked list of records per slot of four steps.
module tu_shaper_wheel
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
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

    output logic busy_o  // an expiry is still being written or looked up
);

  localparam int unsigned Slots = 512;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned StepsLog2 = 2;  // steps per slot
  localparam int unsigned NumberWidth = ShaperTimeWidth - StepsLog2;
  localparam int unsigned Records = 2 * Entries;

  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [NumberWidth-1:0] number_t;  // slot number, unwrapped
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RecordWidth-1:0] record_t;

  typedef struct packed {
    logic    next_valid;
    record_t next;
    stamp_t  due;
  } word_t;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkRead,
    WalkMove,
    WalkHold
  } walk_e;

  // The steps inside a slot play no part in its number.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic number_t number_of(stamp_t due);
    return due[ShaperTimeWidth-1:StepsLog2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT HEADS
  // Head records are data qualified by head_valid_q and need no reset.
  logic [Slots-1:0] head_valid_q;
  record_t head_q[Slots];

  // SCANNER
  number_t scan_q;
  logic fresh_q;  // slot not yet detached since the scanner arrived or a push landed in it
  walk_e walk_q;
  record_t drain_q;
  word_t hold_q;
  logic patch_q;
  stamp_t patch_due_q;

  word_t read_word;
  word_t word;
  stamp_t word_due;
  logic detach;
  logic advance;
  logic walking;
  logic to_list;
  logic repush;
  logic record_done;
  logic chain;
  record_t read_address;
  logic detach_extra;
  logic detaching;
  slot_t detach_slot;
  number_t push_number;
  logic push_current;
  slot_t push_slot;
  slot_t repush_slot;

  // expiry waiting for the word RAM, then the look-up of its slot
  logic expire_pir_q;
  logic expire_cir_q;
  logic [NodeWidth-1:0] expire_node_q;
  stamp_t expire_due_q;
  logic expire_write;
  record_t expire_record;
  logic lookup_q;
  number_t lookup_number;
  logic lookup_walk;
  logic [1:0] extra_valid_q;
  slot_t extra_slot_q[2];

  assign walking = walk_q == WalkMove || walk_q == WalkHold;
  assign word = (walk_q == WalkMove) ? read_word : hold_q;

  // An expiry that has not reached the RAM yet, or that reached it after the read,
  // still applies to the record being walked.
  always_comb begin
    word_due = word.due;
    if (patch_q) word_due = patch_due_q;
    if ((expire_pir_q && drain_q == {1'b0, expire_node_q}) ||
        (expire_cir_q && drain_q == {1'b1, expire_node_q})) begin
      word_due = expire_due_q;
    end
    if (expire_valid_i && ((expire_pir_i && drain_q == {1'b0, expire_node_i}) ||
                           (expire_cir_i && drain_q == {1'b1, expire_node_i}))) begin
      word_due = expire_due_i;
    end
  end

  // An expiry writes the new due and reads the old one in the same cycle. It takes both
  // RAM ports ahead of the walk and after the arm, so it waits at most for a walk read.
  assign expire_write = (expire_pir_q || expire_cir_q) && !push_valid_i && walk_q != WalkRead;

  // A record due by the scanned slot goes to the list, and a later one is pushed again
  // into the slot of its due step.
  assign to_list = walking && $signed(number_of(word_due) - scan_q) <= 0;
  assign repush = walking && !to_list && !push_valid_i && !expire_write;
  assign record_done = (to_list && move_ready_i) || repush;

  // The read of the next record is issued in the cycle its predecessor is done, so the
  // walk takes one record per cycle. This puts the word RAM's read data on its read
  // address within one cycle, a path that has not been timed.
  assign chain = walking && record_done && word.next_valid && !expire_write;
  assign read_address = expire_write ? expire_record : chain ? word.next : drain_q;

  assign move_valid_o = to_list;
  assign move_record_o = drain_q;
  assign move_due_o = word_due;

  // A record goes into the slot of its due step, modulo the wheel, so a record due past
  // one revolution is walked once per revolution. Pushes behind the scanner go into the
  // slot being scanned, which is then taken again.
  always_comb begin
    push_number  = number_of(push_due_i);
    push_current = $signed(push_number - scan_q) <= 0;
    if (push_current) push_number = scan_q;
    push_slot   = slot_t'(push_number);

    repush_slot = slot_t'(number_of(word_due));
  end

  // The slot of an expired record is walked out of turn when the walk is idle, so the
  // record does not wait for the scanner to come round.
  assign detach = walk_q == WalkIdle && fresh_q;
  assign detach_extra = walk_q == WalkIdle && !fresh_q && extra_valid_q[0];
  assign detaching = detach || detach_extra;
  assign detach_slot = detach ? slot_t'(scan_q) : extra_slot_q[0];
  assign advance = walk_q == WalkIdle && !fresh_q && !extra_valid_q[0] && $signed(
      scan_q - number_of(now_i)
  ) <= 0 && !(push_valid_i && push_current);

  // The old due of the expired record gives its slot, unless the scanner has reached it.
  assign lookup_number = number_of(read_word.due);
  assign lookup_walk = lookup_q && $signed(lookup_number - scan_q) > 0;

  // WORD RAM
  logic ram_write;
  record_t ram_address;
  word_t ram_data;
  word_t ram_mask;
  slot_t write_slot;

  assign expire_record = expire_pir_q ? {1'b0, expire_node_q} : {1'b1, expire_node_q};
  assign write_slot = push_valid_i ? push_slot : repush_slot;

  // A record pushed into the slot being detached starts the slot's new list.
  always_comb begin
    ram_write = push_valid_i || repush || expire_write;
    ram_address = push_valid_i ? push_record_i : repush ? drain_q : expire_record;
    ram_data = '0;
    ram_mask = '1;
    if (push_valid_i || repush) begin
      ram_data.next_valid = head_valid_q[write_slot] && !(detaching && write_slot == detach_slot);
      ram_data.next = head_q[write_slot];
      ram_data.due = push_valid_i ? push_due_i : word_due;
    end else begin
      ram_data.due = expire_due_q;
      ram_mask = '0;
      ram_mask.due = '1;
    end
  end

  tu_ram_1r1w #(
      .Depth(Records),
      .Width($bits(word_t))
  ) u_words (
      .clk_i  (clk_i),
      .re_i   (walk_q == WalkRead || chain || expire_write),
      .raddr_i(read_address),
      .rdata_o(read_word),
      .we_i   (ram_write),
      .waddr_i(ram_address),
      .wdata_i(ram_data),
      .wmask_i(ram_mask)
  );

  always_ff @(posedge clk_i) begin
    if (push_valid_i || repush) head_q[write_slot] <= ram_address;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      scan_q <= '0;
      fresh_q <= 1'b1;
      walk_q <= WalkIdle;
      drain_q <= '0;
      hold_q <= '0;
      patch_q <= 1'b0;
      patch_due_q <= '0;
      expire_pir_q <= 1'b0;
      expire_cir_q <= 1'b0;
      expire_node_q <= '0;
      expire_due_q <= '0;
      lookup_q <= 1'b0;
      extra_valid_q <= '0;
      extra_slot_q <= '{default: '0};
    end else begin
      if (detach) fresh_q <= 1'b0;
      if (detaching && head_valid_q[detach_slot]) begin
        walk_q <= WalkRead;
        drain_q <= head_q[detach_slot];
        head_valid_q[detach_slot] <= 1'b0;
      end

      // EXTRA WALKS
      lookup_q <= expire_write;
      if (detach_extra) begin
        extra_valid_q   <= {1'b0, extra_valid_q[1]};
        extra_slot_q[0] <= extra_slot_q[1];
      end
      if (lookup_walk) begin
        if (!extra_valid_q[0] || (detach_extra && !extra_valid_q[1])) begin
          extra_valid_q[0] <= 1'b1;
          extra_slot_q[0]  <= slot_t'(lookup_number);
        end else begin
          extra_valid_q[1] <= 1'b1;
          extra_slot_q[1]  <= slot_t'(lookup_number);
        end
      end

      if (advance) begin
        scan_q  <= scan_q + 1'b1;
        fresh_q <= 1'b1;
      end

      // An expiry written while a record is walked reaches it through the patch.
      if (walk_q == WalkRead) begin
        walk_q  <= WalkMove;
        patch_q <= 1'b0;
      end else if (walking && record_done) begin
        walk_q  <= !word.next_valid ? WalkIdle : chain ? WalkMove : WalkRead;
        drain_q <= word.next;
        patch_q <= 1'b0;
      end else begin
        if (walk_q == WalkMove) begin
          walk_q <= WalkHold;
          hold_q <= read_word;
        end
        if (walking && expire_write && expire_record == drain_q) begin
          patch_q <= 1'b1;
          patch_due_q <= expire_due_q;
        end
      end

      if (push_valid_i || repush) head_valid_q[write_slot] <= 1'b1;
      if (push_valid_i && push_current) fresh_q <= 1'b1;

      if (expire_write) begin
        if (expire_pir_q) expire_pir_q <= 1'b0;
        else expire_cir_q <= 1'b0;
      end
      if (expire_valid_i) begin
        expire_pir_q  <= expire_pir_i;
        expire_cir_q  <= expire_cir_i;
        expire_node_q <= expire_node_i;
        expire_due_q  <= expire_due_i;
      end
    end
  end

  assign busy_o = expire_pir_q || expire_cir_q || lookup_q || extra_valid_q != '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // Records on the wheel, as a model for the checks below.
  logic [Records-1:0] linked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
    end else begin
      if (walking && to_list && move_ready_i) linked_q[drain_q] <= 1'b0;
      if (push_valid_i) linked_q[push_record_i] <= 1'b1;
    end
  end

  one_record_per_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> !linked_q[push_record_i]);

  walked_record_was_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking |-> linked_q[drain_q]);

  expiry_not_overlapping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_valid_i |-> !expire_pir_q && !expire_cir_q);

  // A table command issues only while the wheel is not busy, so one command's two
  // expiries are all that can be looked up at once.
  extra_walks_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_walk |-> !extra_valid_q[1] || detach_extra);

  walk_reads_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q == WalkMove |-> $past(
      walk_q == WalkRead || chain
  ));

  // The scanner stays within one slot of the step count while the short-wait list has
  // room, so a record is moved before its due step.
  scanner_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(scan_q - number_of(now_i)) <= 1);
`endif

endmodule
