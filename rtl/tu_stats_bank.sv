// One RAM of 64-bit packet and byte counters with its read-modify-write pipeline.
module tu_stats_bank #(
    parameter int unsigned Depth = 32768,
    parameter bit RegisterMux = 1'b1,  // one more cycle from read to update
    localparam int unsigned RowWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = 64,
    localparam int unsigned IncrementWidth = 16,
    localparam int unsigned EntryWidth = 2 * CountWidth
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // EVENTS, at most one every two cycles
    input logic                      event_valid_i,
    input logic [      RowWidth-1:0] event_row_i,
    input logic [IncrementWidth-1:0] event_bytes_i,

    // TABLE COMMAND, taken in a cycle without an event
    input  logic                  command_valid_i,
    output logic                  command_ready_o,
    input  logic [  RowWidth-1:0] command_row_i,
    input  logic                  command_write_i,
    input  logic                  command_clear_i,
    input  logic [EntryWidth-1:0] command_data_i,
    output logic                  command_done_o,
    output logic [EntryWidth-1:0] command_entry_o
);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    count_t bytes;
    count_t packets;
  } entry_t;

  // One operation on its way from the read to the update stage.
  typedef struct packed {
    logic                      valid;
    logic                      command;
    logic                      write;
    logic                      clear;
    row_t                      row;
    logic [IncrementWidth-1:0] bytes;
    entry_t                    data;
  } operation_t;

  localparam int unsigned ReadLatency = RegisterMux ? 2 : 1;

  // The increment is at most 16 bits, so the upper 48 bits only take a carry. They
  // are incremented beside the low add and picked by its carry, which keeps the
  // update within one cycle behind the RAM read.
  function automatic count_t add_small(count_t value, logic [IncrementWidth-1:0] increment);
    logic [IncrementWidth:0] low;
    logic [CountWidth-IncrementWidth-1:0] high;
    low  = {1'b0, value[IncrementWidth-1:0]} + {1'b0, increment};
    high = value[CountWidth-1:IncrementWidth];
    return {low[IncrementWidth] ? high + 1'b1 : high, low[IncrementWidth-1:0]};
  endfunction

  // INITIALIZATION SWEEP
  logic init_valid;
  logic init_done;
  row_t init_row;

  tu_init_sweep #(
      .Entries(Depth)
  ) u_init_sweep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_row),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // READ STAGE
  logic command_take;
  logic read_valid;
  row_t read_row;

  assign command_ready_o = init_done && !event_valid_i;
  assign command_take = command_valid_i && command_ready_o;
  assign read_valid = event_valid_i || command_take;
  assign read_row = event_valid_i ? event_row_i : command_row_i;

  // READ LATENCY
  operation_t read_operation;
  operation_t [ReadLatency-1:0] operation_q;
  operation_t update;
  entry_t ram_entry;
  entry_t old_entry;
  entry_t new_entry;

  always_comb begin
    read_operation = '0;
    read_operation.valid = read_valid;
    read_operation.command = command_take;
    read_operation.write = command_take && command_write_i;
    read_operation.clear = command_take && command_clear_i;
    read_operation.row = read_row;
    read_operation.bytes = event_valid_i ? event_bytes_i : '0;
    read_operation.data = command_take ? entry_t'(command_data_i) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operation_q <= '0;
    end else begin
      operation_q[0] <= read_operation;
      for (int i = 1; i < ReadLatency; i++) operation_q[i] <= operation_q[i-1];
    end
  end

  assign update = operation_q[ReadLatency-1];

  // WRITE STAGE AND THE ROWS WRITTEN BEFORE IT
  logic write_valid_q;
  row_t write_row_q;
  entry_t write_entry_q;
  logic [ReadLatency-1:0] written_valid_q;
  row_t [ReadLatency-1:0] written_row_q;
  entry_t [ReadLatency-1:0] written_entry_q;

  // A row read in cycle t misses the write in the write stage and every write from
  // cycle t until its update, since the RAM returns old data on a same-cycle write.
  // They are all forwarded, and the youngest match wins.
  always_comb begin
    old_entry = ram_entry;
    for (int i = ReadLatency - 1; i >= 0; i--) begin
      if (written_valid_q[i] && written_row_q[i] == update.row) old_entry = written_entry_q[i];
    end
    if (write_valid_q && write_row_q == update.row) old_entry = write_entry_q;
  end

  always_comb begin
    new_entry = old_entry;
    if (update.write) begin
      new_entry = update.data;
    end else if (update.clear) begin
      new_entry = '0;
    end else if (!update.command) begin
      new_entry.packets = add_small(old_entry.packets, IncrementWidth'(1));
      new_entry.bytes   = add_small(old_entry.bytes, update.bytes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_row_q <= '0;
      write_entry_q <= '0;
      written_valid_q <= '0;
      written_row_q <= '0;
      written_entry_q <= '0;
    end else begin
      write_valid_q <= update.valid;
      if (update.valid) begin
        write_row_q   <= update.row;
        write_entry_q <= new_entry;
      end
      written_valid_q[0] <= write_valid_q;
      written_row_q[0]   <= write_row_q;
      written_entry_q[0] <= write_entry_q;
      for (int i = 1; i < ReadLatency; i++) begin
        written_valid_q[i] <= written_valid_q[i-1];
        written_row_q[i]   <= written_row_q[i-1];
        written_entry_q[i] <= written_entry_q[i-1];
      end
    end
  end

  // COMMAND ANSWER
  logic   command_done_q;
  entry_t command_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_done_q  <= 1'b0;
      command_entry_q <= '0;
    end else begin
      command_done_q <= update.command;
      if (update.command) command_entry_q <= old_entry;
    end
  end

  assign command_done_o  = command_done_q;
  assign command_entry_o = command_entry_q;

  // COUNTER RAM
  // A plain read writes its row back unchanged, which keeps the write port
  // schedule the same for every operation.
  tu_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryWidth),
      .RegisterMux(RegisterMux)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read_valid),
      .raddr_i(read_row),
      .rdata_o(ram_entry),
      .we_i   (write_valid_q || init_valid),
      .waddr_i(init_done ? write_row_q : init_row),
      .wdata_i(init_done ? write_entry_q : '0),
      .wmask_i('1)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  events_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_i |=> !event_valid_i);

  no_event_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_i |-> init_done);

  command_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_valid_i && !command_ready_o |=> command_valid_i && $stable(
      command_row_i
  ));

  command_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_take |-> ##(ReadLatency + 1) command_done_o ##1 !command_done_o);

  event_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> 32'(read_row) < Depth);

  // COVER POINTS
  c_forward_write_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      update.valid && write_valid_q && write_row_q == update.row);

  c_forward_oldest_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      update.valid && written_valid_q[ReadLatency-1] && written_row_q[ReadLatency-1] == update.row
      && !(write_valid_q && write_row_q == update.row));

  c_command_waits_for_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) command_valid_i && event_valid_i);
`endif

endmodule
