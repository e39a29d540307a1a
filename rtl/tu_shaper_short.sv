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

    // records from the arm (first) and from the wheel
    input  logic                       push_valid_i,
    input  logic [    RecordWidth-1:0] push_record_i,
    input  logic [ShaperTimeWidth-1:0] push_due_i,
    output logic                       room_o,

    // a table write makes a record due at once
    input  logic                       expire_pir_i,
    input  logic                       expire_cir_i,
    input  logic [    RecordWidth-2:0] expire_node_i,
    input  logic [ShaperTimeWidth-1:0] expire_due_i,
    output logic                       holds_pir_o,    // the expired PIR record is listed here
    output logic                       holds_cir_o,

    // the oldest ready record, taken by a service op
    output logic                   pop_valid_o,
    output logic [RecordWidth-1:0] pop_record_o,
    input  logic                   pop_i,
    input  logic                   stall_i        // no service op can issue this cycle
);

  if (Entries < 2 || Entries != (1 << IndexWidth)) begin : gen_entries_check
    $error("Entries must be a power of two of at least 2");
  end

  typedef logic [ShaperTimeWidth-1:0] stamp_t;

  logic [Entries-1:0] valid_q;
  logic [RecordWidth-1:0] record_q[Entries];
  stamp_t due_q[Entries];
  logic [Entries-1:0] ready;
  logic [Entries-1:0] ready_q;  // ready in the cycle before and not taken then
  logic [Entries-1:0] older_q[Entries];  // [e][j]: e became ready before j
  logic [Entries-1:0] newly;
  logic [IndexWidth-1:0] pop_index;
  logic [IndexWidth-1:0] free_index;
  logic free_found;

  // The op time runs three cycles ahead, so a record is ready in the cycle whose op
  // reads the first step of its due. Ready records are taken in the order in which they
  // became ready, and those that became ready in one cycle by index. A record that
  // became ready earlier is due no later, apart from late pushes, so the order follows
  // the due steps without a compare of them.
  always_comb begin
    free_index = '0;
    free_found = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      ready[e] = valid_q[e] && $signed(now_i - due_q[e]) >= 0;
      if (!valid_q[e]) begin
        free_index = IndexWidth'(e);
        free_found = 1'b1;
      end
    end
    newly = ready & ~ready_q;
  end

  // The oldest entry that was ready in the cycle before is found from flops alone.
  // Only when there is none does the pick wait for this cycle's compares.
  logic [Entries-1:0] oldest;

  always_comb begin
    pop_index = '0;
    for (int e = 0; e < Entries; e++) begin
      oldest[e] = ready_q[e] && (ready_q & ~older_q[e] & ~(Entries'(1) << e)) == '0;
    end
    if (ready_q != '0) begin
      for (int e = Entries - 1; e >= 0; e--) begin
        if (oldest[e]) pop_index = IndexWidth'(e);
      end
    end else begin
      for (int e = Entries - 1; e >= 0; e--) begin
        if (ready[e]) pop_index = IndexWidth'(e);
      end
    end
  end

  assign pop_valid_o = |ready;
  assign pop_record_o = record_q[pop_index];
  assign room_o = free_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
    end else begin
      ready_q <= ready;
      if (pop_i) begin
        valid_q[pop_index] <= 1'b0;
        ready_q[pop_index] <= 1'b0;
      end
      if (push_valid_i) valid_q[free_index] <= 1'b1;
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
            older_q[e][j] <= !ready_q[j] && !(newly[j] && j < e);
            if (j != e) older_q[j][e] <= ready_q[j] || (newly[j] && j < e);
          end
        end
      end
    end
  end

  // EXPIRY
  logic [Entries-1:0] expired;

  always_comb begin
    holds_pir_o = 1'b0;
    holds_cir_o = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      expired[e] = valid_q[e] && ((expire_pir_i && record_q[e] == {1'b0, expire_node_i})
          || (expire_cir_i && record_q[e] == {1'b1, expire_node_i}));
      if (expired[e]) begin
        if (record_q[e][RecordWidth-1]) holds_cir_o = 1'b1;
        else holds_pir_o = 1'b1;
      end
    end
  end

  // Records and due steps are qualified by valid_q and need no reset.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (expired[e]) due_q[e] <= expire_due_i;
    end
    if (push_valid_i) begin
      record_q[free_index] <= push_record_i;
      due_q[free_index] <= push_due_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> free_found);

  one_oldest_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q != '0 |-> $onehot(oldest));

  pop_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_valid_o);

  // A ready record waits at most one service slot for every other entry, apart from
  // the slots that a table command, a refresh or a full event queue takes.
  logic [7:0] waited_q[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) waited_q[e] <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (!ready[e] || (pop_i && pop_index == IndexWidth'(e))) waited_q[e] <= '0;
        else if (!stall_i && waited_q[e] != '1) waited_q[e] <= waited_q[e] + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_wait_bound
    ready_record_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[e]) <= Entries);
  end
`endif

endmodule
