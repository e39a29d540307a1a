// Proof harness of the shadow batch commit against a free table responder.
module batch_formal_tb
  import tu_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic       stage_go,
    input logic [3:0] stage_table,
    input logic [1:0] stage_index,
    input logic [1:0] stage_verdict,
    input logic       commit_go,
    input logic       discard_go,
    input logic       init_go,
    input logic       answer_go,
    input logic [1:0] stale_status
);

  localparam int unsigned Entries = 3;
  localparam int unsigned DrainCycles = 2;
  localparam int unsigned StagedWidth = $clog2(Entries + 1);
  localparam int unsigned PositionWidth = $clog2(Entries);

  // The data field of an entry holds the status that its unit gives it.
  typedef struct packed {
    table_e     table_id;
    logic [1:0] index;
    logic       write;
    logic       clear;
    logic       check;
    logic [1:0] data;
  } small_req_t;

  typedef struct packed {
    table_status_e status;
    logic [1:0]    data;
  } small_rsp_t;

  typedef logic [StagedWidth-1:0] staged_t;
  typedef logic [PositionWidth-1:0] position_t;

  // RESET
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  assign rst_n = reset_count_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) reset_count_q <= reset_count_q + 1'b1;
  end

  // DUT
  logic init_done_q;
  logic stage_valid;
  small_req_t stage;
  logic commit;
  logic discard;
  staged_t staged;
  logic busy;
  logic done;
  logic [1:0] result;
  position_t failed_entry;
  table_status_e failed_code;
  logic [Entries-1:0] unwritten;
  logic hold;
  logic table_req_valid;
  small_req_t table_req;
  logic table_rsp_valid;
  small_rsp_t table_rsp;

  // Commands keep to the rules that the configuration unit enforces.
  assign stage = '{
          table_id: table_e'(stage_table),
          index: stage_index,
          write: 1'b1,
          clear: 1'b0,
          check: 1'b0,
          data: stage_verdict
      };
  assign commit = rst_n && commit_go && !busy && staged != '0;
  assign discard = rst_n && discard_go && !busy && !commit_go;
  assign stage_valid = rst_n && stage_go && !busy && 32'(staged) < Entries && !commit_go;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= init_done_q || init_go;
  end

  tu_cfg_batch #(
      .table_req_t(small_req_t),
      .table_rsp_t(small_rsp_t),
      .Entries(Entries),
      .DrainCycles(DrainCycles),
      .LateRefusalFatal(1'b0)
  ) u_batch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_i      (init_done_q),
      .stage_valid_i    (stage_valid),
      .stage_i          (stage),
      .commit_i         (commit),
      .discard_i        (discard),
      .staged_o         (staged),
      .busy_o           (busy),
      .done_o           (done),
      .result_o         (result),
      .failed_entry_o   (failed_entry),
      .failed_code_o    (failed_code),
      .unwritten_o      (unwritten),
      .hold_o           (hold),
      .table_req_valid_o(table_req_valid),
      .table_req_o      (table_req),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_i      (table_rsp)
  );

  // TABLE RESPONDER
  // A unit answers a check with the status of the entry, after any delay. A write may
  // get any status, which stands for a unit that lets the entry's state move under the
  // hold.
  logic pending_q;
  small_req_t pending_req_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_req_q <= '0;
    end else begin
      if (table_rsp_valid) pending_q <= 1'b0;
      if (table_req_valid) begin
        pending_q <= 1'b1;
        pending_req_q <= table_req;
      end
    end
  end

  assign table_rsp_valid = pending_q && answer_go;
  assign table_rsp.data = '0;
  assign table_rsp.status = pending_req_q.check ? table_status_e'(pending_req_q.data) :
      table_status_e'(stale_status);

  logic done_seen_q;

  // REFERENCE ORDER
  // A stage to a table entry already staged replaces that slot, and checks and writes
  // go out in staging order.
  small_req_t [Entries-1:0] copy_q;
  staged_t copy_count_q;
  staged_t count_q;
  position_t copy_slot;
  logic copy_replace;

  always_comb begin
    copy_slot = position_t'(copy_count_q);
    copy_replace = 1'b0;
    for (int p = 0; p < Entries; p++) begin
      if (!copy_replace && staged_t'(p) < copy_count_q && copy_q[p].table_id == stage.table_id
          && copy_q[p].index == stage.index) begin
        copy_slot = position_t'(p);
        copy_replace = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid) copy_q[copy_slot] <= stage;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      copy_count_q <= '0;
      count_q <= '0;
    end else begin
      if (stage_valid && !copy_replace) copy_count_q <= copy_count_q + 1'b1;
      if (discard || commit) copy_count_q <= '0;
      if (commit) count_q <= copy_count_q;
    end
  end

  // COMMIT RECORD
  staged_t checks_sent_q;
  staged_t writes_sent_q;
  position_t answer_position_q;
  logic bad_seen_q;
  position_t bad_position_q;
  table_status_e bad_status_q;
  small_req_t expected_check;
  small_req_t expected_write;

  assign expected_check = copy_q[position_t'(checks_sent_q)];
  assign expected_write = copy_q[position_t'(writes_sent_q)];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      checks_sent_q <= '0;
      writes_sent_q <= '0;
      answer_position_q <= '0;
      bad_seen_q <= 1'b0;
      bad_position_q <= '0;
      bad_status_q <= TableOk;
      done_seen_q <= 1'b0;
    end else begin
      done_seen_q <= done;
      if (commit) begin
        checks_sent_q <= '0;
        writes_sent_q <= '0;
        bad_seen_q <= 1'b0;
      end
      if (table_req_valid && table_req.check) begin
        checks_sent_q <= checks_sent_q + 1'b1;
        answer_position_q <= position_t'(checks_sent_q);
      end
      if (table_req_valid && !table_req.check) begin
        writes_sent_q <= writes_sent_q + 1'b1;
        answer_position_q <= position_t'(writes_sent_q);
      end
      if (table_rsp_valid && table_rsp.status != TableOk && !bad_seen_q) begin
        bad_seen_q <= 1'b1;
        bad_position_q <= answer_position_q;
        bad_status_q <= table_rsp.status;
      end
    end
  end

  // PROPERTIES
  logic check_request;
  logic write_request;
  logic finished;
  logic check_in_order;
  logic write_in_order;
  logic unwritten_expected;

  assign check_request = rst_n && table_req_valid && table_req.check;
  assign write_request = rst_n && table_req_valid && !table_req.check;
  assign finished = rst_n && done && !done_seen_q;
  assign check_in_order = 32'(checks_sent_q) < Entries &&
      table_req.table_id == expected_check.table_id && table_req.index == expected_check.index &&
      table_req.data == expected_check.data;
  assign write_in_order = writes_sent_q < count_q &&
      table_req.table_id == expected_write.table_id && table_req.index == expected_write.index &&
      table_req.data == expected_write.data;
  assign unwritten_expected = result == 2'd0 ? unwritten == '0 : writes_sent_q == '0 ?
      unwritten == Entries'((1 << count_q) - 1) :
      unwritten == Entries'(((1 << count_q) - 1) & ~((1 << failed_entry) - 1));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (check_request) begin
        checks_in_staging_order : assert (check_in_order);
      end
      if (write_request) begin
        writes_in_commit_order : assert (write_in_order);
      end
      if (finished && result == 2'd0) begin
        applied_without_refusal : assert (!bad_seen_q && writes_sent_q == count_q);
      end
      if (finished && result != 2'd0) begin
        refusal_names_entry_and_code :
        assert (bad_seen_q && failed_entry == bad_position_q && failed_code == bad_status_q);
      end
      requests_under_hold : assert (!table_req_valid || (hold && init_done_q));
      if (!busy) begin
        staged_count_matches : assert (staged == copy_count_q);
      end
      if (finished) begin
        unwritten_from_refusal : assert (unwritten_expected);
      end
    end
  end
`else
  checks_in_staging_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) check_request |-> check_in_order);

  writes_in_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) write_request |-> write_in_order);

  applied_without_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      finished && result == 2'd0 |-> !bad_seen_q && writes_sent_q == count_q);

  refusal_names_entry_and_code :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      finished && result != 2'd0 |->
      bad_seen_q && failed_entry == bad_position_q && failed_code == bad_status_q);

  requests_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      table_req_valid |-> hold && init_done_q);

  staged_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_n) !busy |-> staged == copy_count_q);

  unwritten_from_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_n) finished |-> unwritten_expected);
`endif

  // REACHED OUTCOMES
  logic replaced_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) replaced_q <= 1'b0;
    else if (stage_valid && copy_replace) replaced_q <= 1'b1;
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n && done && !done_seen_q) begin
      reach_applied_full : cover (result == 2'd0 && 32'(count_q) == Entries);
      reach_refused_at_check : cover (result == 2'd1 && writes_sent_q == '0);
      reach_refused_at_write : cover (result == 2'd1 && writes_sent_q != '0);
      reach_partial_full : cover (result == 2'd2 && 32'(count_q) == Entries);
      reach_replaced_full : cover (result == 2'd0 && 32'(count_q) == Entries && replaced_q);
    end
  end
`endif

endmodule
