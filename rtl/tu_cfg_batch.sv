// Shadow batch of staged table writes and the sequence that commits them.
module tu_cfg_batch
  import tu_pkg::*;
#(
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t,
    parameter int unsigned Entries = 8,
    parameter int unsigned DrainCycles = 32,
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

  always_ff @(posedge clk_i) begin
    if (stage_valid_i) entry_q[position_t'(staged_q)] <= stage_i;
  end

  // COMMIT SEQUENCE
  batch_state_e state_q;
  logic [DrainWidth-1:0] drain_q;
  position_t position_q;
  logic waiting_q;
  logic done_q;
  logic [1:0] result_q;
  position_t failed_entry_q;
  table_status_e failed_code_q;
  logic request_valid_q;
  table_req_t request_q;
  table_req_t current;
  logic tree_map;
  logic last;
  logic answer;
  logic answer_bad;

  assign current = entry_q[position_q];
  assign tree_map = current.table_id inside {TableSubscriberMap, TableGroupMap};
  assign last = staged_t'(position_q) == staged_q - 1'b1;
  assign answer = waiting_q && table_rsp_valid_i;
  assign answer_bad = answer && table_rsp_i.status != TableOk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BatchIdle;
      staged_q <= '0;
      drain_q <= '0;
      position_q <= '0;
      waiting_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= ResultApplied;
      failed_entry_q <= '0;
      failed_code_q <= TableOk;
      request_valid_q <= 1'b0;
      request_q <= '0;
    end else begin
      request_valid_q <= 1'b0;
      if (answer) waiting_q <= 1'b0;

      unique case (state_q)
        BatchIdle: begin
          if (stage_valid_i) staged_q <= staged_q + 1'b1;
          if (discard_i) staged_q <= '0;
          if (commit_i) begin
            state_q <= BatchInit;
            done_q <= 1'b0;
            result_q <= ResultApplied;
            failed_entry_q <= '0;
            failed_code_q <= TableOk;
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

        // Entries other than tree-map writes are passed over one per cycle.
        BatchCheck: begin
          if (!tree_map || answer) begin
            if (answer_bad) begin
              result_q <= ResultRefused;
              failed_entry_q <= position_q;
              failed_code_q <= table_rsp_i.status;
              state_q <= BatchIdle;
              staged_q <= '0;
              done_q <= 1'b1;
            end else if (last) begin
              position_q <= '0;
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

        BatchWrite: begin
          if (answer) begin
            if (answer_bad && result_q == ResultApplied) begin
              result_q <= ResultPartial;
              failed_entry_q <= position_q;
              failed_code_q <= table_rsp_i.status;
            end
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
  assign hold_o = state_q inside {BatchDrain, BatchCheck, BatchWrite};
  assign table_req_valid_o = request_valid_q;
  assign table_req_o = request_q;

  // A write answer carries no entry.
  logic unused;
  assign unused = ^table_rsp_i.data;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  stage_only_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i |-> state_q == BatchIdle && 32'(staged_q) < Entries && !commit_i);

  commit_only_with_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> state_q == BatchIdle && staged_q != '0 && !discard_i);

  staged_entries_are_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i |-> stage_i.write && !stage_i.check && !stage_i.clear);

  checks_only_for_the_tree_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_o && table_req_o.check
      |-> table_req_o.table_id inside {TableSubscriberMap, TableGroupMap});

  requests_only_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_req_valid_o |-> hold_o);

  one_request_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_req_valid_o |=> waiting_q);

  answer_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_rsp_valid_i && hold_o |-> waiting_q);

  hold_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> init_done_i);

  // COVER POINTS
  c_batch_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == BatchCheck && answer_bad);

  c_batch_full_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == BatchWrite && answer && last && 32'(staged_q) == Entries);
`endif

endmodule
