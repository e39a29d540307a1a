// Shadow batch of staged table writes, checked whole before any of them is written.
module tu_cfg_batch
  import tu_pkg::*;
#(
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t,
    parameter int unsigned Entries = 8,
    parameter int unsigned DrainCycles = 32,
    parameter bit LateRefusalFatal = 1'b1,
    localparam int unsigned StagedWidth = $clog2(Entries + 1),
    localparam int unsigned PositionWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic init_done_i,

    // CONTROL FROM THE REGISTERS
    input  logic                              stage_valid_i,
    input  table_req_t                        stage_i,
    input  logic                              commit_i,
    input  logic                              discard_i,
    output logic          [  StagedWidth-1:0] staged_o,
    output logic                              busy_o,
    output logic                              done_o,
    output logic          [              1:0] result_o,
    output logic          [PositionWidth-1:0] failed_entry_o,
    output table_status_e                     failed_code_o,
    output logic          [      Entries-1:0] unwritten_o,
    output logic                              hold_o,

    // TABLE REQUESTS
    output logic       table_req_valid_o,
    output table_req_t table_req_o,
    input  logic       table_rsp_valid_i,
    input  table_rsp_t table_rsp_i
);

  localparam logic [1:0] ResultApplied = 2'd0;
  localparam logic [1:0] ResultRefused = 2'd1;
  localparam logic [1:0] ResultPartial = 2'd2;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef logic [StagedWidth-1:0] staged_t;
  typedef logic [PositionWidth-1:0] position_t;

  typedef enum logic [2:0] {
    BatchIdle,
    BatchInit,
    BatchDrain,
    BatchCheck,
    BatchWrite
  } batch_state_e;

  // STAGED ENTRIES
  // The entries are data and carry no reset. The count says which ones are live.
  table_req_t [Entries-1:0] entry_q;
  staged_t staged_q;
  logic [Entries-1:0] stage_match;
  logic stage_replace;
  position_t stage_slot;

  // A second stage to one table entry replaces the earlier slot, because two writes
  // of a shaper or meter entry would act on its buckets in between.
  always_comb begin
    stage_match = '0;
    stage_slot  = position_t'(staged_q);
    for (int p = Entries - 1; p >= 0; p--) begin
      if (staged_t'(p) < staged_q && entry_q[p].table_id == stage_i.table_id
          && entry_q[p].index == stage_i.index) begin
        stage_match[p] = 1'b1;
        stage_slot = position_t'(p);
      end
    end
  end

  assign stage_replace = |stage_match;

  always_ff @(posedge clk_i) begin
    if (stage_valid_i) entry_q[stage_slot] <= stage_i;
  end

  // COMMIT SEQUENCE
  batch_state_e state_q;
  logic [DrainWidth-1:0] drain_q;
  position_t position_q;
  logic written_q;  // a write of this commit was taken
  logic waiting_q;
  logic done_q;
  logic [1:0] result_q;
  position_t failed_entry_q;
  table_status_e failed_code_q;
  logic request_valid_q;
  table_req_t request_q;
  logic [Entries-1:0] unwritten_q;
  table_req_t current;
  logic last;
  logic answer;
  logic answer_bad;
  logic [Entries-1:0] live;
  logic [Entries-1:0] from_position;

  assign current = entry_q[position_q];
  assign last = staged_t'(position_q) == staged_q - 1'b1;
  assign answer = waiting_q && table_rsp_valid_i;
  assign answer_bad = answer && table_rsp_i.status != TableOk;

  always_comb begin
    for (int p = 0; p < Entries; p++) begin
      live[p] = staged_t'(p) < staged_q;
      from_position[p] = live[p] && position_t'(p) >= position_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BatchIdle;
      staged_q <= '0;
      drain_q <= '0;
      position_q <= '0;
      written_q <= 1'b0;
      waiting_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= ResultApplied;
      failed_entry_q <= '0;
      failed_code_q <= TableOk;
      unwritten_q <= '0;
      request_valid_q <= 1'b0;
      request_q <= '0;
    end else begin
      request_valid_q <= 1'b0;
      if (answer) waiting_q <= 1'b0;

      unique case (state_q)
        BatchIdle: begin
          if (stage_valid_i && !stage_replace) staged_q <= staged_q + 1'b1;
          if (discard_i) staged_q <= '0;
          if (commit_i) begin
            state_q <= BatchInit;
            done_q <= 1'b0;
            result_q <= ResultApplied;
            failed_entry_q <= '0;
            failed_code_q <= TableOk;
            unwritten_q <= '0;
          end
        end

        BatchInit: begin
          drain_q <= DrainWidth'(DrainCycles);
          if (init_done_i) state_q <= BatchDrain;
        end

        BatchDrain: begin
          drain_q <= drain_q - 1'b1;
          position_q <= '0;
          if (drain_q == DrainWidth'(1)) state_q <= BatchCheck;
        end

        // Every entry is checked by its own unit, in staging order.
        BatchCheck: begin
          if (answer) begin
            if (answer_bad) begin
              result_q <= ResultRefused;
              failed_entry_q <= position_q;
              failed_code_q <= table_rsp_i.status;
              unwritten_q <= live;
              state_q <= BatchIdle;
              staged_q <= '0;
              done_q <= 1'b1;
            end else if (last) begin
              position_q <= '0;
              written_q <= 1'b0;
              state_q <= BatchWrite;
            end else begin
              position_q <= position_q + 1'b1;
            end
          end else if (!waiting_q) begin
            request_valid_q <= 1'b1;
            request_q <= current;
            request_q.check <= 1'b1;
            waiting_q <= 1'b1;
          end
        end

        // A write refused after its check passed means that a unit let the entry's state
        // change under the hold. The commit stops there, so the entries not written are
        // exactly those from the refused one on.
        BatchWrite: begin
          if (answer_bad) begin
            result_q <= written_q ? ResultPartial : ResultRefused;
            failed_entry_q <= position_q;
            failed_code_q <= table_rsp_i.status;
            unwritten_q <= from_position;
            state_q <= BatchIdle;
            staged_q <= '0;
            done_q <= 1'b1;
          end else if (answer) begin
            written_q <= 1'b1;
            if (last) begin
              state_q  <= BatchIdle;
              staged_q <= '0;
              done_q   <= 1'b1;
            end else begin
              position_q <= position_q + 1'b1;
            end
          end else if (!waiting_q) begin
            request_valid_q <= 1'b1;
            request_q <= current;
            request_q.check <= 1'b0;
            waiting_q <= 1'b1;
          end
        end

        default: state_q <= BatchIdle;
      endcase
    end
  end

  assign staged_o = staged_q;
  assign busy_o = state_q != BatchIdle;
  assign done_o = done_q;
  assign result_o = result_q;
  assign failed_entry_o = failed_entry_q;
  assign failed_code_o = failed_code_q;
  assign unwritten_o = unwritten_q;
  assign hold_o = state_q inside {BatchDrain, BatchCheck, BatchWrite};
  assign table_req_valid_o = request_valid_q;
  assign table_req_o = request_q;

  // A write or check answer carries no entry.
  logic unused;
  assign unused = ^table_rsp_i.data;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // Bookkeeping of the running commit, seen only by the assertions
  staged_t commit_staged_q;
  staged_t checks_passed_q;
  staged_t writes_taken_q;
  staged_t writes_refused_q;
  logic check_refused_q;
  logic done_seen_q;
  logic write_request;
  logic finished;
  logic duplicate_staged;
  logic [Entries-1:0] expected_unwritten;

  assign write_request = table_req_valid_o && !table_req_o.check;
  assign finished = done_q && !done_seen_q;

  always_comb begin
    duplicate_staged = 1'b0;
    for (int p = 0; p < Entries; p++) begin
      for (int q = p + 1; q < Entries; q++) begin
        if (live[q] && entry_q[p].table_id == entry_q[q].table_id
            && entry_q[p].index == entry_q[q].index) begin
          duplicate_staged = 1'b1;
        end
      end
    end
    for (int p = 0; p < Entries; p++) begin
      expected_unwritten[p] = staged_t'(p) < commit_staged_q && staged_t'(p) >= writes_taken_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_staged_q <= '0;
      checks_passed_q <= '0;
      writes_taken_q <= '0;
      writes_refused_q <= '0;
      check_refused_q <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      done_seen_q <= done_q;
      if (commit_i) begin
        commit_staged_q  <= staged_q;
        checks_passed_q  <= '0;
        writes_taken_q   <= '0;
        writes_refused_q <= '0;
        check_refused_q  <= 1'b0;
      end
      if (answer && state_q == BatchCheck) begin
        if (answer_bad) check_refused_q <= 1'b1;
        else checks_passed_q <= checks_passed_q + 1'b1;
      end
      if (answer && state_q == BatchWrite) begin
        if (answer_bad) writes_refused_q <= writes_refused_q + 1'b1;
        else writes_taken_q <= writes_taken_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      staged_entries_distinct : assert (!duplicate_staged);
      if (write_request) begin
        no_write_after_refused_check : assert (!check_refused_q);
        write_after_every_check : assert (checks_passed_q == commit_staged_q);
        no_write_after_refused_write : assert (writes_refused_q == '0);
      end
      if (finished && result_q == ResultApplied) begin
        applied_wrote_every_entry : assert (writes_taken_q == commit_staged_q);
      end
      if (finished && result_q == ResultRefused) begin
        refused_wrote_nothing : assert (writes_taken_q == '0);
      end
      if (finished && result_q == ResultPartial) begin
        partial_stopped_at_refusal :
        assert (writes_taken_q != '0 && writes_refused_q == staged_t'(1)
            && staged_t'(failed_entry_q) == writes_taken_q);
      end
      if (finished) begin
        unwritten_names_the_rest : assert (unwritten_q == expected_unwritten);
      end
    end
  end
`else
  stage_only_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i |-> state_q == BatchIdle && 32'(staged_q) < Entries && !commit_i);

  commit_only_with_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> state_q == BatchIdle && staged_q != '0 && !discard_i);

  staged_entries_are_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i |-> stage_i.write && !stage_i.check && !stage_i.clear);

  staged_entries_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_staged);

  requests_only_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_req_valid_o |-> hold_o);

  one_request_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_req_valid_o |=> waiting_q);

  answer_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_rsp_valid_i && hold_o |-> waiting_q);

  hold_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> init_done_i);

  no_write_after_refused_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_request |-> !check_refused_q);

  write_after_every_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_request |-> checks_passed_q == commit_staged_q);

  no_write_after_refused_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_request |-> writes_refused_q == '0);

  applied_wrote_every_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finished && result_q == ResultApplied |-> writes_taken_q == commit_staged_q);

  refused_wrote_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finished && result_q == ResultRefused |-> writes_taken_q == '0);

  partial_stopped_at_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finished && result_q == ResultPartial
      |-> writes_taken_q != '0 && writes_refused_q == staged_t'(1)
      && staged_t'(failed_entry_q) == writes_taken_q);

  unwritten_names_the_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |-> unwritten_q == expected_unwritten);

  // The units keep every state that a check reads until the hold drops, so a write
  // must get the answer of its check. A bench that drives the fault path clears
  // LateRefusalFatal.
  write_answered_as_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      LateRefusalFatal && answer && state_q == BatchWrite |-> !answer_bad);

  // COVER POINTS
  c_batch_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == BatchCheck && answer_bad);

  c_batch_refused_at_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == BatchWrite && answer_bad);

  c_batch_stage_replaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_i && stage_replace);

  c_batch_full_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      finished && result_q == ResultApplied && 32'(commit_staged_q) == Entries);
`endif
`endif

endmodule
