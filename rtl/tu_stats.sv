// Statistics unit with the per-queue and per-reason packet and byte counters.
module tu_stats
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type stat_event_t = tu_pkg::stat_event_t,
    parameter type dequeue_t = tu_pkg::dequeue_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // EVENTS
    input logic        stat_valid_i,
    input stat_event_t stat_i,
    input logic        dequeue_valid_i,
    input dequeue_t    dequeue_i,

    // TABLES
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o
);

  localparam int unsigned NumKinds = 3;
  localparam int unsigned NumReasons = 16;
  localparam int unsigned RowWidth = width_of(Cfg.NumQueues);
  localparam int unsigned CounterWidth = 64;
  localparam int unsigned IncrementWidth = WireLengthWidth;
  localparam int unsigned EntryWidth = 2 * CounterWidth;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [EntryWidth-1:0] entry_t;

  typedef struct packed {
    counter_t bytes;
    counter_t packets;
  } counters_t;

  // EVENTS TO THE BANKS
  logic [NumKinds-1:0] event_valid;
  row_t [NumKinds-1:0] event_row;
  logic [NumKinds-1:0][IncrementWidth-1:0] event_bytes;
  logic drop_event;
  drop_reason_e drop_reason;

  assign event_valid[StatEnqueue] = stat_valid_i && stat_i.kind == StatEnqueue;
  assign event_valid[StatDequeue] = dequeue_valid_i;
  assign event_valid[StatDrop] = stat_valid_i && stat_i.kind == StatDrop && stat_i.queue_valid;
  assign event_row[StatEnqueue] = row_t'(stat_i.queue);
  assign event_row[StatDequeue] = row_t'(dequeue_i.queue);
  assign event_row[StatDrop] = row_t'(stat_i.queue);
  assign event_bytes[StatEnqueue] = stat_i.length;
  assign event_bytes[StatDequeue] = IncrementWidth'(dequeue_i.length);
  assign event_bytes[StatDrop] = stat_i.length;

  assign drop_event = stat_valid_i && stat_i.kind == StatDrop;
  assign drop_reason = stat_i.reason;

  // TABLE COMMAND DECODE
  // The queue counter index is kind x queues + queue, split by comparison so that
  // no divider is needed.
  logic queue_table;
  logic reason_table;
  logic [TableIndexWidth-1:0] index;
  logic [1:0] index_kind;
  row_t index_row;
  logic index_bad;

  assign queue_table = table_req_valid_i && table_req_i.table_id == TableQueueCounter;
  assign reason_table = table_req_valid_i && table_req_i.table_id == TableDropCounter;
  assign index = table_req_i.index;

  always_comb begin
    if (32'(index) >= 2 * Cfg.NumQueues) begin
      index_kind = 2'd2;
      index_row  = row_t'(index - TableIndexWidth'(2 * Cfg.NumQueues));
    end else if (32'(index) >= Cfg.NumQueues) begin
      index_kind = 2'd1;
      index_row  = row_t'(index - TableIndexWidth'(Cfg.NumQueues));
    end else begin
      index_kind = 2'd0;
      index_row  = row_t'(index);
    end
  end

  assign index_bad = queue_table ? 32'(index) >= NumKinds * Cfg.NumQueues
      : 32'(index) >= NumReasons;

  // PENDING COMMAND
  logic command_pending_q;
  logic command_reason_q;
  logic [1:0] command_kind_q;
  row_t command_row_q;
  logic [$clog2(NumReasons)-1:0] command_reason_index_q;
  logic command_write_q;
  logic command_clear_q;
  entry_t command_data_q;
  logic [NumKinds-1:0] command_ready;
  logic [NumKinds-1:0] command_done;
  entry_t [NumKinds-1:0] command_entry;
  logic command_taken;
  logic reason_take;
  logic bad_answer;

  assign reason_take = command_pending_q && command_reason_q && !drop_event;
  assign command_taken = command_pending_q
      && (command_reason_q ? !drop_event : command_ready[command_kind_q]);
  assign bad_answer = (queue_table || reason_table) && index_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_pending_q <= 1'b0;
      command_reason_q <= 1'b0;
      command_kind_q <= '0;
      command_row_q <= '0;
      command_reason_index_q <= '0;
      command_write_q <= 1'b0;
      command_clear_q <= 1'b0;
      command_data_q <= '0;
    end else begin
      if (command_taken) command_pending_q <= 1'b0;
      if ((queue_table || reason_table) && !index_bad) begin
        command_pending_q <= 1'b1;
        command_reason_q <= reason_table;
        command_kind_q <= index_kind;
        command_row_q <= index_row;
        command_reason_index_q <= index[$clog2(NumReasons)-1:0];
        command_write_q <= table_req_i.write;
        command_clear_q <= table_req_i.clear && !table_req_i.write;
        command_data_q <= table_req_i.data;
      end
    end
  end

  // QUEUE COUNTER BANKS
  logic [NumKinds-1:0] bank_done;

  for (genvar k = 0; k < NumKinds; k++) begin : gen_bank
    tu_stats_bank #(
        .Depth(Cfg.NumQueues)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .init_done_o    (bank_done[k]),
        .event_valid_i  (event_valid[k]),
        .event_row_i    (event_row[k]),
        .event_bytes_i  (event_bytes[k]),
        .command_valid_i(command_pending_q && !command_reason_q && command_kind_q == 2'(k)),
        .command_ready_o(command_ready[k]),
        .command_row_i  (command_row_q),
        .command_write_i(command_write_q),
        .command_clear_i(command_clear_q),
        .command_data_i (command_data_q),
        .command_done_o (command_done[k]),
        .command_entry_o(command_entry[k])
    );
  end

  assign init_done_o = &bank_done;

  // DROP REASON COUNTERS
  // A command takes the counters in a cycle without a drop event, so the two never
  // meet on one counter.
  counters_t [NumReasons-1:0] reason_count_q;
  counters_t reason_entry;

  assign reason_entry = reason_count_q[command_reason_index_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reason_count_q <= '0;
    end else if (drop_event) begin
      reason_count_q[drop_reason].packets <= reason_count_q[drop_reason].packets + 1'b1;
      reason_count_q[drop_reason].bytes <= reason_count_q[drop_reason].bytes
          + CounterWidth'(stat_i.length);
    end else if (reason_take && command_write_q) begin
      reason_count_q[command_reason_index_q] <= counters_t'(command_data_q);
    end else if (reason_take && command_clear_q) begin
      reason_count_q[command_reason_index_q] <= '0;
    end
  end

  // ANSWER
  logic rsp_valid_q;
  table_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q  <= bad_answer || reason_take || |command_done;
      rsp_q.status <= bad_answer ? TableBadIndex : TableOk;
      rsp_q.data   <= '0;
      if (reason_take) rsp_q.data <= reason_entry;
      for (int k = 0; k < NumKinds; k++) begin
        if (command_done[k]) rsp_q.data <= command_entry[k];
      end
    end
  end

  assign table_rsp_valid_o = rsp_valid_q;
  assign table_rsp_o = rsp_q;

  // Event fields that are not counted, queue bits above a reduced size, and the
  // check flag, which never comes with these tables.
  logic unused;
  assign unused = ^{table_req_i.check, dequeue_i, stat_i.queue};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  one_command_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (queue_table || reason_table) |-> !command_pending_q && !rsp_valid_q);

  one_answer_per_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {bad_answer, reason_take, command_done}
  ));

  answer_is_a_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_rsp_valid_o |=> !table_rsp_valid_o);

  command_waits_one_cycle_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_pending_q |-> ##[0:1] command_taken);

  enqueue_has_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_i && stat_i.kind == StatEnqueue |-> stat_i.queue_valid);

  stat_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_i |-> stat_i.kind inside {StatEnqueue, StatDrop});
`endif

endmodule
