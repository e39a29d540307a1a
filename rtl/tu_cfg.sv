// Configuration unit with the APB4 register file and the indirect table window.
module tu_cfg
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter logic [15:0] BuiltTables = 16'h3F7F,  // tables with a unit to answer them
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t,
    parameter bit LateRefusalFatal = 1'b1,
    parameter int unsigned TableSources = 7,  // units that answer table requests
    parameter int unsigned InitSources = 8  // units with an initialization sweep
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [             2:0] pprot_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // UNITS
    input  logic       [ InitSources-1:0] init_done_i,
    output logic                          start_o,
    output control_t                      control_o,
    output logic                          table_req_valid_o,
    output table_req_t                    table_req_o,
    input  logic       [TableSources-1:0] table_rsp_valid_i,
    input  table_rsp_t [TableSources-1:0] table_rsp_i,
    input  logic       [    MaxPorts-1:0] credit_overflow_i
);

  localparam int unsigned DataWords = TableDataWidth / ApbDataWidth;
  localparam int unsigned ClassEntryWidth = $bits(class_entry_t);
  localparam int unsigned MinClassQuantum = 64;
  localparam int unsigned MaxClassQuantum = 65536;
  localparam int unsigned BatchEntries = Cfg.BatchEntries;
  localparam int unsigned BatchDrainCycles = 32;
  localparam int unsigned StagedWidth = $clog2(BatchEntries + 1);
  localparam int unsigned BatchPositionWidth = $clog2(BatchEntries);

  typedef logic [ApbDataWidth-1:0] word_t;

  // REGISTER MAP
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrSize0 = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrSize1 = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrControl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrOverhead = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrError = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrTick = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrTableIndex = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrTableCmd = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrTableStatus = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrTableData0 = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrTableData1 = 12'h054;
  localparam logic [ApbAddrWidth-1:0] AddrTableData2 = 12'h058;
  localparam logic [ApbAddrWidth-1:0] AddrTableData3 = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] AddrBatchCmd = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrBatchStatus = 12'h064;

  localparam word_t IdValue = 32'h5475_0001;
  localparam word_t Size0Value = {8'(Cfg.NumClasses), 8'(Cfg.NumPorts), 16'(Cfg.NumSubscribers)};
  localparam word_t Size1Value = {16'(Cfg.NumDescriptors >> 4), 16'(Cfg.NumGroups)};

  localparam logic [1:0] ControlReset = 2'b11;
  localparam overhead_t OverheadReset = 8'sd20;
  localparam logic [TickWidth-1:0] TickReset = TickWidth'(64);

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegSize0,
    RegSize1,
    RegControl,
    RegOverhead,
    RegStatus,
    RegError,
    RegTick,
    RegTableIndex,
    RegTableCmd,
    RegTableStatus,
    RegTableData,
    RegBatchCmd,
    RegBatchStatus
  } reg_e;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdDivide,
    CmdWait,
    CmdResponse,
    CmdStage
  } cmd_state_e;

  // APB PHASES
  // The decode and the read data are registered in the setup phase, so the access
  // phase starts from flops. These flops have no reset because a setup phase can
  // fall in the last cycles of reset, and its access then completes in the first
  // cycle after it.
  logic sample;
  logic access;
  logic write_access;
  reg_e select;
  reg_e select_q;
  logic [1:0] word_select;
  logic [1:0] word_select_q;
  word_t read_value;
  word_t prdata_q;
  logic read_only;
  logic command_error;
  logic batch_error;
  logic batch_busy;
  logic access_error;

  // Ready follows the synchronized reset, which comes straight from a flop.
  // verilator lint_off SYNCASYNCNET // the synchronized reset is a flop output and safe as data
  assign pready_o = rst_ni;
  // verilator lint_on SYNCASYNCNET
  assign sample   = psel_i && !penable_i;
  assign access   = psel_i && penable_i;

  always_comb begin
    select = RegNone;
    word_select = paddr_i[3:2];
    unique case (paddr_i)
      AddrId: select = RegId;
      AddrSize0: select = RegSize0;
      AddrSize1: select = RegSize1;
      AddrControl: select = RegControl;
      AddrOverhead: select = RegOverhead;
      AddrStatus: select = RegStatus;
      AddrError: select = RegError;
      AddrTick: select = RegTick;
      AddrTableIndex: select = RegTableIndex;
      AddrTableCmd: select = RegTableCmd;
      AddrTableStatus: select = RegTableStatus;
      AddrTableData0, AddrTableData1, AddrTableData2, AddrTableData3: select = RegTableData;
      AddrBatchCmd: select = RegBatchCmd;
      AddrBatchStatus: select = RegBatchStatus;
      default: select = RegNone;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (sample) begin
      select_q <= select;
      word_select_q <= word_select;
      prdata_q <= read_value;
    end
  end

  assign read_only = select_q inside {RegId, RegSize0, RegSize1, RegStatus, RegTableStatus,
      RegBatchStatus};
  // TICK and OVERHEAD set the limits of the rate and quantum checks, so they are
  // refused while a commit runs to keep its checks valid up to its writes.
  assign access_error = select_q == RegNone || (pwrite_i && read_only)
      || (pwrite_i && select_q == RegTableCmd && command_error)
      || (pwrite_i && select_q == RegBatchCmd && batch_error)
      || (pwrite_i && select_q inside {RegTick, RegOverhead} && batch_busy);
  assign write_access = access && pwrite_i && !access_error;

  assign prdata_o = prdata_q;
  assign pslverr_o = pready_o && access && access_error;

  // INITIALIZATION
  // The AND of the sweeps is registered, so that intake starts from a flop.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &init_done_i;
    end
  end

  assign start_o = init_done_q;

  // TABLE ANSWERS
  // At most one unit answers in a cycle, so the answers are merged by an AND-OR
  // select. They are not registered, to keep every command at its length.
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic [$bits(table_rsp_t)-1:0] table_rsp_bits;

  always_comb begin
    table_rsp_bits = '0;
    for (int s = 0; s < TableSources; s++) begin
      table_rsp_bits |= table_rsp_i[s] & {$bits(table_rsp_t) {table_rsp_valid_i[s]}};
    end
  end

  assign table_rsp_valid = |table_rsp_valid_i;
  assign table_rsp = table_rsp_t'(table_rsp_bits);

  // CONTROL REGISTERS
  logic [1:0] control_q;
  overhead_t overhead_q;
  logic [TickWidth-1:0] tick_q;
  logic [MaxPorts-1:0] error_q;
  logic [TableIndexWidth-1:0] table_index_q;
  logic [MaxPorts-1:0] error_clear;
  logic batch_hold;

  assign error_clear = {
    pwdata_i[15:8] & {8{pstrb_i[1]}}, pwdata_i[7:0] & {8{pstrb_i[0]}}
  } & {MaxPorts{write_access && select_q == RegError}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= ControlReset;
      overhead_q <= OverheadReset;
      tick_q <= TickReset;
      error_q <= '0;
      table_index_q <= '0;
    end else begin
      if (write_access && select_q == RegControl && pstrb_i[0]) begin
        control_q <= pwdata_i[1:0];
      end
      if (write_access && select_q == RegOverhead && pstrb_i[0]) begin
        overhead_q <= overhead_t'(pwdata_i[OverheadWidth-1:0]);
      end
      if (write_access && select_q == RegTick) begin
        if (pstrb_i[0]) tick_q[7:0] <= pwdata_i[7:0];
        if (pstrb_i[1]) tick_q[15:8] <= pwdata_i[15:8];
      end
      if (write_access && select_q == RegTableIndex) begin
        if (pstrb_i[0]) table_index_q[7:0] <= pwdata_i[7:0];
        if (pstrb_i[1]) table_index_q[15:8] <= pwdata_i[15:8];
        if (pstrb_i[2]) table_index_q[19:16] <= pwdata_i[19:16];
      end

      // An overflow in the cycle of a clear is kept.
      error_q <= (error_q & ~error_clear) | credit_overflow_i;
    end
  end

  assign control_o = '{
          tick: tick_q,
          batch_hold: batch_hold,
          overhead: overhead_q,
          enqueue_enable: control_q[0],
          dequeue_enable: control_q[1]
      };

  // TABLE COMMAND CHECKS
  table_e command_table;
  logic command_write;
  logic command_clear;
  logic command_stage;
  logic stage_error;
  logic [31:0] table_size;
  logic [31:0] entries;
  logic busy;
  logic [StagedWidth-1:0] batch_staged;

  assign command_table = table_e'(pwdata_i[TableIdWidth-1:0]);
  assign command_write = pwdata_i[8];
  assign command_clear = pwdata_i[9];
  assign command_stage = pwdata_i[10];

  always_comb begin
    unique case (command_table)
      TableQueueProfile, TableClass: entries = Cfg.NumQueues;
      TableSubscriberNode, TableSubscriberMap: entries = Cfg.NumSubscribers;
      TableGroupNode, TableGroupMap: entries = Cfg.NumGroups;
      TablePort: entries = Cfg.NumPorts;
      TableMeter: entries = Cfg.NumMeters;
      TableThreshold: entries = 16 + MaxPorts + 1;
      TableWred: entries = 64;
      TableShaper: entries = Cfg.NumSubscribers + Cfg.NumGroups + Cfg.NumPorts;
      TableQueueCounter: entries = 3 * Cfg.NumQueues;
      TableDropCounter: entries = 16;
      default: entries = '0;
    endcase
  end

  // A table that no unit of the build answers is refused like a reserved one,
  // because a command on it would never end.
  assign table_size = BuiltTables[command_table] ? entries : '0;

  // Tables 7, 14 and 15 are reserved, and their size of zero refuses them. Only
  // configuration tables can be staged.
  assign stage_error = command_stage && (!command_write
      || command_table inside {TableQueueCounter, TableDropCounter}
      || 32'(batch_staged) >= BatchEntries);
  // A build with fewer threshold or WRED profiles leaves holes in those two tables.
  logic profile_missing;

  assign profile_missing = (command_table == TableThreshold && table_index_q < 16
      && 32'(table_index_q) >= Cfg.NumThresholdProfiles)
      || (command_table == TableWred && 32'(table_index_q[5:2]) >= Cfg.NumWredProfiles);

  assign command_error = busy || batch_busy || pstrb_i != 4'hF
      || 32'(table_index_q) >= table_size || profile_missing || stage_error;

  // BATCH COMMAND CHECKS
  logic batch_write;
  logic batch_commit;
  logic batch_discard;

  assign batch_write = write_access && select_q == RegBatchCmd && pstrb_i[0];
  assign batch_error = pstrb_i[0] && (pwdata_i[0] || pwdata_i[1]) && (busy || batch_busy
      || (pwdata_i[0] && pwdata_i[1]) || (pwdata_i[0] && batch_staged == '0));
  assign batch_commit = batch_write && pwdata_i[0];
  assign batch_discard = batch_write && pwdata_i[1];

  // TABLE WINDOW
  cmd_state_e state_q;
  logic [TableIdWidth-1:0] command_table_q;
  logic command_write_q;
  logic command_clear_q;
  logic command_stage_q;
  logic done_q;
  table_status_e result_q;
  logic [DataWords-1:0][ApbDataWidth-1:0] data_q;
  logic [TableDataWidth-1:0] data_flat;
  table_req_t request_q;
  logic request_valid_q;
  logic start;
  logic start_class_write;
  logic quantum_ok;
  class_entry_t class_entry;
  logic recip_busy;
  logic recip_done;
  logic [ClassRecipWidth-1:0] recip;
  logic response;
  logic stage_valid;

  assign busy = state_q != CmdIdle;
  assign start = write_access && select_q == RegTableCmd;
  assign start_class_write = start && command_table == TableClass && command_write;
  assign data_flat = data_q;
  assign class_entry = class_entry_t'(data_flat[ClassEntryWidth-1:0]);
  assign quantum_ok = 32'(class_entry.quantum) >= MinClassQuantum
      && 32'(class_entry.quantum) <= MaxClassQuantum;
  assign response = state_q == CmdResponse && table_rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmdIdle;
      command_table_q <= '0;
      command_write_q <= 1'b0;
      command_clear_q <= 1'b0;
      command_stage_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= TableOk;
      request_q <= '0;
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= 1'b0;
      unique case (state_q)
        CmdIdle: begin
          if (start) begin
            command_table_q <= command_table;
            command_write_q <= command_write;
            command_clear_q <= command_clear && !command_write;
            command_stage_q <= command_stage;
            request_q.table_id <= command_table;
            request_q.index <= table_index_q;
            request_q.write <= command_write;
            request_q.clear <= command_clear && !command_write;
            request_q.check <= 1'b0;
            request_q.data <= data_flat;
            done_q <= 1'b0;
            result_q <= TableOk;
            // The node scheduler takes the strict bit of every class write it sees, so a
            // bad quantum is never sent as a write. A staged one goes out only as a
            // check, which the node scheduler ignores and the class unit refuses.
            if (start_class_write) begin
              request_q.data[ClassEntryWidth-1:ClassEntryWidth-ClassRecipWidth] <= '0;
            end
            if (start_class_write && !quantum_ok && !command_stage) begin
              done_q   <= 1'b1;
              result_q <= TableBadValue;
            end else if (start_class_write && quantum_ok) begin
              state_q <= CmdDivide;
            end else if (command_stage) begin
              state_q <= CmdStage;
            end else begin
              state_q <= CmdWait;
            end
          end
        end
        CmdDivide: begin
          if (recip_done) begin
            request_q.data[ClassEntryWidth-1:ClassEntryWidth-ClassRecipWidth] <= recip;
            state_q <= command_stage_q ? CmdStage : CmdWait;
          end
        end
        // The entry goes into the batch and the command ends without a request.
        CmdStage: begin
          done_q  <= 1'b1;
          state_q <= CmdIdle;
        end
        CmdWait: begin
          if (init_done_q) begin
            request_valid_q <= 1'b1;
            state_q <= CmdResponse;
          end
        end
        CmdResponse: begin
          if (table_rsp_valid) begin
            result_q <= table_rsp.status;
            done_q   <= 1'b1;
            state_q  <= CmdIdle;
          end
        end
        default: state_q <= CmdIdle;
      endcase
    end
  end

  assign stage_valid = state_q == CmdStage;

  // SHADOW BATCH
  logic batch_done;
  logic [1:0] batch_result;
  logic [BatchPositionWidth-1:0] batch_failed_entry;
  table_status_e batch_failed_code;
  logic [BatchEntries-1:0] batch_unwritten;
  logic batch_req_valid;
  table_req_t batch_req;

  tu_cfg_batch #(
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t),
      .Entries(BatchEntries),
      .DrainCycles(BatchDrainCycles),
      .LateRefusalFatal(LateRefusalFatal)
  ) u_batch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_q),
      .stage_valid_i    (stage_valid),
      .stage_i          (request_q),
      .commit_i         (batch_commit),
      .discard_i        (batch_discard),
      .staged_o         (batch_staged),
      .busy_o           (batch_busy),
      .done_o           (batch_done),
      .result_o         (batch_result),
      .failed_entry_o   (batch_failed_entry),
      .failed_code_o    (batch_failed_code),
      .unwritten_o      (batch_unwritten),
      .hold_o           (batch_hold),
      .table_req_valid_o(batch_req_valid),
      .table_req_o      (batch_req),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_i      (table_rsp)
  );

  // The single command and the batch never run together, so their requests are
  // merged without a priority.
  assign table_req_valid_o = request_valid_q || batch_req_valid;
  assign table_req_o = batch_req_valid ? batch_req : request_q;

  tu_cfg_recip u_recip (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_class_write && quantum_ok),
      .quantum_i(class_entry.quantum),
      .busy_o   (recip_busy),
      .done_o   (recip_done),
      .recip_o  (recip)
  );

  // TABLE DATA
  // The entry of a read that ends in the cycle of a data write wins.
  for (genvar w = 0; w < DataWords; w++) begin : gen_data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q[w] <= '0;
      end else if (response && !command_write_q) begin
        data_q[w] <= table_rsp.data[w*ApbDataWidth+:ApbDataWidth];
      end else if (write_access && select_q == RegTableData && word_select_q == 2'(w)) begin
        for (int b = 0; b < ApbDataWidth / 8; b++) begin
          if (pstrb_i[b]) data_q[w][b*8+:8] <= pwdata_i[b*8+:8];
        end
      end
    end
  end

  // READ DATA
  always_comb begin
    read_value = '0;
    unique case (select)
      RegId: read_value = IdValue;
      RegSize0: read_value = Size0Value;
      RegSize1: read_value = Size1Value;
      RegControl: read_value[1:0] = control_q;
      RegOverhead: read_value[OverheadWidth-1:0] = overhead_q;
      RegStatus: read_value[0] = init_done_q;
      RegError: read_value[MaxPorts-1:0] = error_q;
      RegTick: read_value[TickWidth-1:0] = tick_q;
      RegTableIndex: read_value[TableIndexWidth-1:0] = table_index_q;
      RegTableCmd: begin
        read_value = {
          21'd0, command_stage_q, command_clear_q, command_write_q, 4'd0, command_table_q
        };
      end
      RegTableStatus: read_value[3:0] = {result_q, done_q, busy};
      RegTableData: read_value = data_q[word_select];
      RegBatchStatus: begin
        read_value[StagedWidth-1:0] = batch_staged;
        read_value[4] = batch_busy;
        read_value[5] = batch_done;
        read_value[7:6] = batch_result;
        read_value[8+:BatchPositionWidth] = batch_failed_entry;
        read_value[13:12] = batch_failed_code;
        read_value[16+:BatchEntries] = batch_unwritten;
      end
      default: read_value = '0;
    endcase
  end

  // Protection is ignored, only the quantum of a class entry is checked here, and the
  // divider busy flag is read by an assertion.
  logic unused;
  assign unused = ^{pprot_i, class_entry, recip_busy};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  one_answer_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(table_rsp_valid_i));

  response_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_rsp_valid |-> state_q == CmdResponse || batch_busy);

  command_and_batch_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy && batch_busy));

  one_request_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_valid_q && batch_req_valid));

  request_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_req_valid_o |-> init_done_q);

  class_request_has_recip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q && request_q.table_id == TableClass && request_q.write
      |-> request_q.data[ClassEntryWidth-1:ClassEntryWidth-ClassRecipWidth] != '0);

  class_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_o && table_req_o.table_id == TableClass && table_req_o.write
      && !table_req_o.check
      |-> 32'(table_req_o.data[ClassQuantumWidth-1:0]) >= MinClassQuantum
      && 32'(table_req_o.data[ClassQuantumWidth-1:0]) <= MaxClassQuantum);

  tick_and_overhead_kept_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) batch_busy |=> tick_q == $past(
      tick_q
  ) && overhead_q == $past(
      overhead_q
  ));

  divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !recip_busy);

  status_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy && done_q));

  // The decode is taken in the setup phase, so every access phase must follow one.
  access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(psel_i));
`endif

endmodule
