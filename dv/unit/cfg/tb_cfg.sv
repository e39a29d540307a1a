// Unit testbench of the configuration unit with an APB master, a table responder and a register model.
module tb_cfg;
  import tu_pkg::*;

  localparam tu_cfg_t Cfg = TuProductCfg;
  localparam tu_cfg_t ReducedCfg = TuLayoutCfg;  // fewer threshold and WRED profiles
  localparam int unsigned DefaultSeed = 32'h0063_6667;  // "cfg"
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned PollLimit = 200;
  localparam int unsigned MaxCycleCommand = 60;
  localparam int unsigned ReservedTables[3] = '{7, 14, 15};

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrSize0 = 12'h004;
  localparam logic [11:0] AddrSize1 = 12'h008;
  localparam logic [11:0] AddrControl = 12'h010;
  localparam logic [11:0] AddrOverhead = 12'h014;
  localparam logic [11:0] AddrStatus = 12'h018;
  localparam logic [11:0] AddrError = 12'h01C;
  localparam logic [11:0] AddrTick = 12'h020;
  localparam logic [11:0] AddrTableIndex = 12'h040;
  localparam logic [11:0] AddrTableCmd = 12'h044;
  localparam logic [11:0] AddrTableStatus = 12'h048;
  localparam logic [11:0] AddrTableData0 = 12'h050;
  localparam logic [11:0] AddrBatchCmd = 12'h060;
  localparam logic [11:0] AddrBatchStatus = 12'h064;
  localparam int unsigned BatchEntries = 8;
  localparam int unsigned DrainCycles = 32;
  localparam int unsigned TableSources = 7;
  localparam int unsigned InitSources = 8;

  // REGISTER HEADER
  import "DPI-C" function int unsigned tu_regs_value(input string name);
  import "DPI-C" function int unsigned tu_regs_command(
    input int unsigned table_id,
    input int write
  );
  import "DPI-C" function int unsigned tu_regs_class_recip(
    input int unsigned data0,
    input int unsigned data1
  );

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [2:0] pprot = '0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] main_prdata;
  logic main_pready;
  logic main_pslverr;
  logic init_done = 1'b0;
  logic [InitSources-1:0] init_partial = '0;  // sweeps done while init_done is low
  logic [InitSources-1:0] unit_init_done;
  logic start;
  control_t control;
  logic table_req_valid;
  table_req_t table_req;
  logic [TableSources-1:0] table_rsp_valid = '0;
  table_rsp_t [TableSources-1:0] table_rsp = '0;
  logic [MaxPorts-1:0] credit_overflow = '0;

  assign unit_init_done = init_done ? '1 : init_partial;

  // The unit registers the AND of the sweeps, so STATUS follows it a cycle later.
  logic init_done_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_seen <= 1'b0;
    else init_done_seen <= &unit_init_done;
  end

  always #5 clk = ~clk;

  // A second unit at the reduced size shares the APB signals and answers while
  // reduced_select is set. No unit answers its table requests.
  logic reduced_select = 1'b0;
  logic [31:0] reduced_prdata;
  logic reduced_pready;
  logic reduced_pslverr;
  control_t reduced_control;
  logic reduced_start;
  logic reduced_req_valid;
  table_req_t reduced_req;

  assign prdata  = reduced_select ? reduced_prdata : main_prdata;
  assign pready  = reduced_select ? reduced_pready : main_pready;
  assign pslverr = reduced_select ? reduced_pslverr : main_pslverr;

  tu_cfg #(
      .Cfg(ReducedCfg),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t),
      .LateRefusalFatal(1'b0)
  ) u_reduced (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel && reduced_select),
      .penable_i        (penable && reduced_select),
      .pwrite_i         (pwrite),
      .pprot_i          (pprot),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .prdata_o         (reduced_prdata),
      .pready_o         (reduced_pready),
      .pslverr_o        (reduced_pslverr),
      .init_done_i      ('0),
      .start_o          (reduced_start),
      .control_o        (reduced_control),
      .table_req_valid_o(reduced_req_valid),
      .table_req_o      (reduced_req),
      .table_rsp_valid_i('0),
      .table_rsp_i      ('0),
      .credit_overflow_i('0)
  );

  tu_cfg #(
      .Cfg(Cfg),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t),
      .LateRefusalFatal(1'b0)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel && !reduced_select),
      .penable_i        (penable && !reduced_select),
      .pwrite_i         (pwrite),
      .pprot_i          (pprot),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .prdata_o         (main_prdata),
      .pready_o         (main_pready),
      .pslverr_o        (main_pslverr),
      .init_done_i      (unit_init_done),
      .start_o          (start),
      .control_o        (control),
      .table_req_valid_o(table_req_valid),
      .table_req_o      (table_req),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_i      (table_rsp),
      .credit_overflow_i(credit_overflow)
  );

  // BOOKKEEPING
  int unsigned cycle_count;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] error: %s", cycle_count, what);
  endtask

  // Inputs change after the falling edge and outputs are sampled one time unit
  // before the rising edge.
  task automatic next_cycle();
    @(posedge clk);
    cycle_count++;
    if (cycle_count > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      failed++;
      $display("cfg: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    @(negedge clk);
  endtask

  task automatic sample_point();
    #4;
  endtask

  // TABLE RESPONDER
  // Stands for the unit that owns each table. It keeps every entry written and
  // answers once per request after a random delay, on a random one of the answer
  // inputs. The others carry random data with their valid low.
  logic [TableDataWidth-1:0] table_memory[bit [23:0]];
  table_req_t requests[$];
  logic [TableDataWidth-1:0] read_entries[$];
  int unsigned responder_delay_max = 6;
  table_status_e responder_status = TableOk;
  table_status_e check_answers[bit [23:0]];  // answer to a check, TableOk if absent
  table_status_e write_answers[bit [23:0]];  // write refused after its check passed
  int unsigned request_cycles[$];
  bit responder_pending;
  int unsigned responder_countdown;
  table_req_t responder_request;
  bit previous_request_valid;

  function automatic bit quantum_bad(logic [TableDataWidth-1:0] entry);
    return entry[16:0] < 64 || entry[16:0] > 65536;
  endfunction

  // The class unit refuses a quantum out of range, and every other answer to a
  // check is set by the case.
  function automatic table_status_e check_answer(table_req_t request);
    bit [23:0] key = {request.table_id, request.index};
    if (request.table_id == TableClass && quantum_bad(request.data)) return TableBadValue;
    return check_answers.exists(key) ? check_answers[key] : TableOk;
  endfunction

  function automatic logic [TableDataWidth-1:0] stored_entry(table_req_t request);
    bit [23:0] key = {request.table_id, request.index};
    if (table_memory.exists(key)) return table_memory[key];
    return {4{32'(key) * 32'h9E37_79B9}};
  endfunction

  initial begin
    forever begin
      table_rsp_t answer;
      int unsigned source;
      @(negedge clk);
      table_rsp_valid = '0;
      for (int s = 0; s < TableSources; s++) begin
        table_rsp[s] = table_rsp_t'($bits(table_rsp_t)'({$urandom(), $urandom(), $urandom(),
                                                         $urandom(), $urandom()}));
      end
      if (!rst_n) begin
        responder_pending = 1'b0;
      end else if (responder_pending && responder_countdown == 0) begin
        source = $urandom_range(TableSources - 1);
        responder_pending = 1'b0;
        answer = '0;
        answer.status = responder_status;
        if (responder_request.check) begin
          answer.status = check_answer(responder_request);
        end else if (responder_request.write
                     && write_answers.exists({responder_request.table_id, responder_request.index}))
            begin
          answer.status = write_answers[{responder_request.table_id, responder_request.index}];
        end else if (responder_request.write) begin
          table_memory[{
            responder_request.table_id, responder_request.index
          }] = responder_request.data;
        end else begin
          answer.data = stored_entry(responder_request);
          read_entries.push_back(answer.data);
          if (responder_request.clear) begin
            table_memory[{responder_request.table_id, responder_request.index}] = '0;
          end
        end
        table_rsp_valid[source] = 1'b1;
        table_rsp[source] = answer;
      end else if (responder_pending) begin
        responder_countdown--;
      end
      sample_point();
      if (rst_n && table_req_valid === 1'b1) begin
        if (responder_pending) fail("table request while another is outstanding");
        if (previous_request_valid) fail("table request longer than one cycle");
        if (!init_done) fail("table request before initialization");
        requests.push_back(table_req);
        request_cycles.push_back(cycle_count);
        responder_request   = table_req;
        responder_pending   = 1'b1;
        responder_countdown = $urandom_range(responder_delay_max);
      end else if (table_req_valid !== 1'b0 && rst_n) begin
        fail("table_req_valid_o unknown");
      end
      previous_request_valid = rst_n && table_req_valid === 1'b1;
    end
  end

  // REGISTER MODEL
  logic [1:0] model_control;
  logic [7:0] model_overhead;
  logic [15:0] model_error;
  logic [15:0] model_tick;
  logic [19:0] model_index;
  logic [3:0] model_command_table;
  logic model_command_write;
  logic model_command_clear;
  logic model_command_stage;
  table_req_t model_staged[$];
  logic model_batch_done;
  logic [1:0] model_batch_result;
  logic [2:0] model_batch_entry;
  logic [1:0] model_batch_code;
  logic [7:0] model_batch_unwritten;
  logic [31:0] model_data[4];
  logic model_done;
  logic [1:0] model_result;

  task automatic model_reset();
    model_control = 2'b11;
    model_overhead = 8'h14;
    model_error = '0;
    model_tick = 16'd64;
    model_index = '0;
    model_command_table = '0;
    model_command_write = 1'b0;
    model_command_clear = 1'b0;
    model_command_stage = 1'b0;
    model_staged.delete();
    model_batch_done = 1'b0;
    model_batch_result = '0;
    model_batch_entry = '0;
    model_batch_code = '0;
    model_batch_unwritten = '0;
    model_done = 1'b0;
    model_result = '0;
    for (int w = 0; w < 4; w++) model_data[w] = '0;
  endtask

  function automatic int unsigned table_size(int unsigned table_id);
    case (table_id)
      0, 1: return Cfg.NumQueues;
      2, 4: return Cfg.NumSubscribers;
      3, 5: return Cfg.NumGroups;
      6: return Cfg.NumPorts;
      8: return Cfg.NumMeters;
      9: return 33;
      10: return 64;
      11: return Cfg.NumSubscribers + Cfg.NumGroups + Cfg.NumPorts;
      12: return 3 * Cfg.NumQueues;
      13: return 16;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] value,
                                               logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strobe[b]) result[b*8+:8] = value[b*8+:8];
    return result;
  endfunction

  function automatic logic [19:0] index_merge(logic [19:0] old_value, logic [31:0] value,
                                              logic [3:0] strobe);
    return 20'(strobe_merge({12'd0, old_value}, value, strobe));
  endfunction

  // APB MASTER
  int unsigned wait_states;

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    int unsigned waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom_range(7));
    next_cycle();
    penable = 1'b1;
    forever begin
      sample_point();
      if (pready === 1'b1) break;
      waits++;
      next_cycle();
    end
    read_data = prdata;
    error = pslverr;
    if (pslverr === 1'bx || ^prdata === 1'bx) fail("APB outputs unknown");
    wait_states = waits;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_register(logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                                bit expect_error);
    logic [31:0] unused_data;
    bit error;
    apb(1'b1, address, data, strobe, unused_data, error);
    if (wait_states != 0) fail("write took wait states");
    if (error != expect_error) begin
      fail($sformatf("write %h: pslverr %0b, expected %0b", address, error, expect_error));
    end
  endtask

  task automatic read_register(logic [11:0] address, output logic [31:0] data,
                               input bit expect_error);
    bit error;
    apb(1'b0, address, '0, '0, data, error);
    if (wait_states != 0) fail("read took wait states");
    if (error != expect_error) begin
      fail($sformatf("read %h: pslverr %0b, expected %0b", address, error, expect_error));
    end
  endtask

  task automatic expect_register(logic [11:0] address, logic [31:0] expected);
    logic [31:0] data;
    read_register(address, data, 1'b0);
    if (data !== expected) fail($sformatf("read %h = %h, expected %h", address, data, expected));
  endtask

  function automatic logic [31:0] expected_status_word();
    return {28'd0, model_result, model_done, 1'b0};
  endfunction

  function automatic logic [31:0] expected_batch_word();
    return {
      8'd0,
      model_batch_unwritten,
      2'd0,
      model_batch_code,
      1'b0,
      model_batch_entry,
      model_batch_result,
      model_batch_done,
      1'b0,
      4'(model_staged.size())
    };
  endfunction

  // Reads every register and compares it with the model while no command runs.
  task automatic check_all_registers();
    expect_register(AddrId, 32'h5475_0001);
    expect_register(AddrSize0, {8'(Cfg.NumClasses), 8'(Cfg.NumPorts), 16'(Cfg.NumSubscribers)});
    expect_register(AddrSize1, {16'(Cfg.NumDescriptors / 16), 16'(Cfg.NumGroups)});
    expect_register(AddrControl, {30'd0, model_control});
    expect_register(AddrOverhead, {24'd0, model_overhead});
    expect_register(AddrStatus, {31'd0, init_done_seen});
    if (start !== init_done_seen) fail("start_o differs from STATUS[0]");
    expect_register(AddrError, {16'd0, model_error});
    expect_register(AddrTick, {16'd0, model_tick});
    expect_register(AddrTableIndex, {12'd0, model_index});
    expect_register(AddrTableCmd, {
                    21'd0,
                    model_command_stage,
                    model_command_clear,
                    model_command_write,
                    4'd0,
                    model_command_table
                    });
    expect_register(AddrBatchStatus, expected_batch_word());
    expect_register(AddrBatchCmd, 32'd0);
    expect_register(AddrTableStatus, expected_status_word());
    for (int w = 0; w < 4; w++) expect_register(AddrTableData0 + 12'(4 * w), model_data[w]);
    if (control.enqueue_enable !== model_control[0]) fail("control_o enqueue enable");
    if (control.dequeue_enable !== model_control[1]) fail("control_o dequeue enable");
    if (control.overhead !== model_overhead) fail("control_o overhead");
    if (control.tick !== model_tick) fail("control_o tick");
  endtask

  // TABLE COMMANDS
  function automatic longint unsigned reference_recip(longint unsigned quantum);
    return ((longint'(1) << ClassRecipShift) + quantum - 1) / quantum;
  endfunction

  task automatic set_data(logic [TableDataWidth-1:0] entry);
    for (int w = 0; w < 4; w++) begin
      write_register(AddrTableData0 + 12'(4 * w), entry[w*32+:32], 4'hF, 1'b0);
      model_data[w] = entry[w*32+:32];
    end
  endtask

  task automatic wait_command(output int unsigned cycles);
    logic [31:0] status;
    cycles = 0;
    do begin
      read_register(AddrTableStatus, status, 1'b0);
      cycles++;
      if (cycles > PollLimit) begin
        fail("table command never ended");
        return;
      end
    end while (status[0]);
  endtask

  // One command from software's view, checked against the model and the responder.
  task automatic run_command(table_e table_id, int unsigned index, bit write,
                             logic [TableDataWidth-1:0] entry, bit clear = 1'b0);
    int unsigned cycles;
    int unsigned request_count = requests.size();
    bit bad_quantum;
    logic [TableDataWidth-1:0] expected_data = entry;
    table_req_t request;
    logic [31:0] word;

    write_register(AddrTableIndex, 32'(index), 4'h7, 1'b0);
    model_index = 20'(index);
    if (write) set_data(entry);
    write_register(AddrTableCmd, {22'd0, clear, write, 4'd0, 4'(table_id)}, 4'hF, 1'b0);
    model_command_table = 4'(table_id);
    model_command_write = write;
    model_command_clear = clear && !write;
    model_command_stage = 1'b0;
    wait_command(cycles);

    bad_quantum = write && table_id == TableClass && (entry[16:0] < 64 || entry[16:0] > 65536);
    if (bad_quantum) begin
      if (requests.size() != request_count) fail("class write with a bad quantum was sent");
      model_result = TableBadValue;
    end else begin
      if (requests.size() != request_count + 1) begin
        fail($sformatf("%0d requests for one command", requests.size() - request_count));
        return;
      end
      request = requests[$];
      if (write && table_id == TableClass) begin
        expected_data[49:24] = 26'(reference_recip(64'(entry[16:0])));
      end
      if (request.table_id !== table_id || request.index !== 20'(index)
          || request.write !== write || request.clear !== (clear && !write)
          || request.check !== 1'b0) begin
        fail($sformatf("request %p", request));
      end
      if (write && request.data !== expected_data) begin
        fail($sformatf("request data %h expected %h", request.data, expected_data));
      end
      model_result = responder_status;
      if (!write) begin
        for (int w = 0; w < 4; w++) model_data[w] = read_entries[$][w*32+:32];
      end
    end
    model_done = 1'b1;
    expect_register(AddrTableStatus, expected_status_word());
    if (!write) begin
      for (int w = 0; w < 4; w++) begin
        read_register(AddrTableData0 + 12'(4 * w), word, 1'b0);
        if (word !== model_data[w]) fail("read entry in the data registers");
      end
    end
  endtask

  // TESTS
  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    sample_point();
    if (pready !== 1'b0) fail("pready_o high in reset");
    if (table_req_valid !== 1'b0) fail("table request in reset");
    next_cycle();
    next_cycle();
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic test_reset_values();
    int unsigned errors_at_start = errors;
    // An access whose setup phase falls in reset waits for pready_o and completes
    // in the first cycle after reset.
    rst_n = 1'b0;
    next_cycle();
    model_reset();
    begin
      logic [31:0] data;
      bit error;
      fork
        apb(1'b0, AddrId, '0, '0, data, error);
        begin
          next_cycle();
          next_cycle();
          rst_n = 1'b1;
        end
      join
      if (data !== 32'h5475_0001 || error) fail("first access after reset");
      if (wait_states != 1) fail($sformatf("%0d wait states after reset", wait_states));
    end
    check_all_registers();
    finish_test("reset_values", errors_at_start);
  endtask

  task automatic header_is(string name, int unsigned expected);
    int unsigned value = tu_regs_value(name);
    if (value != expected)
      fail($sformatf("%s is %h in the header, expected %h", name, value, expected));
  endtask

  // The C header against the register map, the package and the block itself.
  task automatic test_register_header();
    int unsigned errors_at_start = errors;
    logic [31:0] word;
    queue_profile_t profile;
    class_entry_t class_entry;
    node_entry_t node_entry;
    port_entry_t port_entry;
    logic [TableDataWidth-1:0] entry;
    table_req_t request;

    header_is("TU_REG_ID", 32'(AddrId));
    header_is("TU_REG_SIZE0", 32'(AddrSize0));
    header_is("TU_REG_SIZE1", 32'(AddrSize1));
    header_is("TU_REG_CONTROL", 32'(AddrControl));
    header_is("TU_REG_OVERHEAD", 32'(AddrOverhead));
    header_is("TU_REG_STATUS", 32'(AddrStatus));
    header_is("TU_REG_ERROR", 32'(AddrError));
    header_is("TU_REG_TICK", 32'(AddrTick));
    header_is("TU_REG_TABLE_INDEX", 32'(AddrTableIndex));
    header_is("TU_REG_TABLE_CMD", 32'(AddrTableCmd));
    header_is("TU_REG_TABLE_STATUS", 32'(AddrTableStatus));
    header_is("TU_REG_TABLE_DATA0", 32'(AddrTableData0));
    header_is("TU_REG_TABLE_DATA1", 32'(AddrTableData0) + 4);
    header_is("TU_REG_TABLE_DATA2", 32'(AddrTableData0) + 8);
    header_is("TU_REG_TABLE_DATA3", 32'(AddrTableData0) + 12);

    // Values read from the block after its reset
    apply_reset();
    expect_register(12'(tu_regs_value("TU_REG_ID")), tu_regs_value("TU_ID_VALUE"));
    expect_register(12'(tu_regs_value("TU_REG_CONTROL")), tu_regs_value("TU_CONTROL_RESET"));
    expect_register(12'(tu_regs_value("TU_REG_OVERHEAD")), tu_regs_value("TU_OVERHEAD_RESET"));
    expect_register(12'(tu_regs_value("TU_REG_TICK")), tu_regs_value("TU_TICK_RESET"));
    read_register(12'(tu_regs_value("TU_REG_SIZE0")), word, 1'b0);
    if ((word & tu_regs_value(
            "TU_SIZE0_SUBSCRIBERS_MASK"
        )) != Cfg.NumSubscribers || (word & tu_regs_value(
            "TU_SIZE0_PORTS_MASK"
        )) >> tu_regs_value(
            "TU_SIZE0_PORTS_SHIFT"
        ) != Cfg.NumPorts || (word & tu_regs_value(
            "TU_SIZE0_CLASSES_MASK"
        )) >> tu_regs_value(
            "TU_SIZE0_CLASSES_SHIFT"
        ) != Cfg.NumClasses) begin
      fail("SIZE0 fields");
    end
    read_register(12'(tu_regs_value("TU_REG_SIZE1")), word, 1'b0);
    if ((word & tu_regs_value(
            "TU_SIZE1_GROUPS_MASK"
        )) != Cfg.NumGroups || ((word & tu_regs_value(
            "TU_SIZE1_DESCRIPTORS16_MASK"
        )) >> tu_regs_value(
            "TU_SIZE1_DESCRIPTORS16_SHIFT"
        )) * 16 != Cfg.NumDescriptors) begin
      fail("SIZE1 fields");
    end
    header_is("TU_CONTROL_ENQUEUE_ENABLE", 1);
    header_is("TU_CONTROL_DEQUEUE_ENABLE", 2);
    header_is("TU_OVERHEAD_MASK", 32'hFF);
    header_is("TU_STATUS_INIT_DONE", 1);
    header_is("TU_ERROR_CREDIT_OVERFLOW_MASK", 32'hFFFF);
    header_is("TU_TICK_MASK", 32'hFFFF);
    header_is("TU_TABLE_INDEX_MASK", 32'hFFFFF);
    header_is("TU_TABLE_CMD_TABLE_MASK", 32'hF);
    header_is("TU_TABLE_CMD_WRITE", 32'h100);
    header_is("TU_TABLE_CMD_CLEAR", 32'h200);
    header_is("TU_TABLE_CMD_STAGE", 32'h400);
    header_is("TU_REG_BATCH_CMD", 32'(AddrBatchCmd));
    header_is("TU_REG_BATCH_STATUS", 32'(AddrBatchStatus));
    header_is("TU_BATCH_CMD_COMMIT", 1);
    header_is("TU_BATCH_CMD_DISCARD", 2);
    header_is("TU_BATCH_STATUS_STAGED_MASK", 32'hF);
    header_is("TU_BATCH_STATUS_BUSY", 32'h10);
    header_is("TU_BATCH_STATUS_DONE", 32'h20);
    header_is("TU_BATCH_STATUS_RESULT_SHIFT", 6);
    header_is("TU_BATCH_STATUS_RESULT_MASK", 32'hC0);
    header_is("TU_BATCH_STATUS_ENTRY_SHIFT", 8);
    header_is("TU_BATCH_STATUS_ENTRY_MASK", 32'h700);
    header_is("TU_BATCH_STATUS_CODE_SHIFT", 12);
    header_is("TU_BATCH_STATUS_CODE_MASK", 32'h3000);
    header_is("TU_BATCH_STATUS_UNWRITTEN_SHIFT", 16);
    header_is("TU_BATCH_STATUS_UNWRITTEN_MASK", 32'hFF_0000);
    header_is("TU_BATCH_ENTRIES", BatchEntries);
    header_is("TU_COUNTER_DROP", StatDrop);
    header_is("TU_COUNTER_DEQUEUE", StatDequeue);
    header_is("TU_COUNTER_ENQUEUE", StatEnqueue);
    header_is("TU_DROP_COUNTERS", 16);
    header_is("TU_TABLE_STATUS_BUSY", 1);
    header_is("TU_TABLE_STATUS_DONE", 2);
    header_is("TU_TABLE_STATUS_RESULT_SHIFT", 2);
    header_is("TU_TABLE_STATUS_RESULT_MASK", 32'hC);

    // Numbers shared with the package
    header_is("TU_TABLE_QUEUE_PROFILE", TableQueueProfile);
    header_is("TU_TABLE_CLASS", TableClass);
    header_is("TU_TABLE_SUBSCRIBER_NODE", TableSubscriberNode);
    header_is("TU_TABLE_GROUP_NODE", TableGroupNode);
    header_is("TU_TABLE_SUBSCRIBER_MAP", TableSubscriberMap);
    header_is("TU_TABLE_GROUP_MAP", TableGroupMap);
    header_is("TU_TABLE_PORT", TablePort);
    header_is("TU_TABLE_METER", TableMeter);
    header_is("TU_TABLE_THRESHOLD", TableThreshold);
    header_is("TU_TABLE_WRED", TableWred);
    header_is("TU_TABLE_SHAPER", TableShaper);
    header_is("TU_TABLE_QUEUE_COUNTER", TableQueueCounter);
    header_is("TU_TABLE_DROP_COUNTER", TableDropCounter);
    header_is("TU_TABLE_SHADOW", TableShadow);
    header_is("TU_RESULT_OK", TableOk);
    header_is("TU_RESULT_BAD_INDEX", TableBadIndex);
    header_is("TU_RESULT_REFUSED", TableBusy);
    header_is("TU_RESULT_BAD_VALUE", TableBadValue);
    header_is("TU_DROP_NONE", DropNone);
    header_is("TU_DROP_BAD_FORMAT", DropBadFormat);
    header_is("TU_DROP_WRED", DropWred);

    // Entry layouts against the package structs
    profile = '0;
    profile.threshold_profile = '1;
    header_is("TU_QUEUE_THRESHOLD_PROFILE_MASK", 32'(profile));
    profile = '0;
    profile.wred_profile = '1;
    header_is("TU_QUEUE_WRED_PROFILE_MASK", 32'(profile));
    header_is("TU_QUEUE_WRED_PROFILE_SHIFT", 4);
    profile = '0;
    profile.meter = '1;
    header_is("TU_QUEUE_METER_MASK", 32'(profile));
    header_is("TU_QUEUE_METER_SHIFT", 8);
    profile = '0;
    profile.meter_enable = 1'b1;
    header_is("TU_QUEUE_METER_ENABLE", 32'(profile));
    profile = '0;
    profile.enable = 1'b1;
    header_is("TU_QUEUE_ENABLE", 32'(profile));
    class_entry = '0;
    class_entry.quantum = '1;
    header_is("TU_CLASS_QUANTUM_MASK", 32'(class_entry));
    class_entry = '0;
    class_entry.strict = 1'b1;
    header_is("TU_CLASS_STRICT", 32'(class_entry));
    class_entry = '0;
    class_entry.recip = '1;
    entry = 128'(class_entry);
    if (tu_regs_class_recip(entry[31:0], entry[63:32]) != (1 << ClassRecipWidth) - 1) begin
      fail("class reciprocal field");
    end
    header_is("TU_CLASS_RECIP_SHIFT", ClassRecipShift);
    header_is("TU_CLASS_QUANTUM_MIN", 64);
    header_is("TU_CLASS_QUANTUM_MAX", 65536);
    node_entry = '0;
    node_entry.quantum = '1;
    header_is("TU_NODE_QUANTUM_MASK", 32'(node_entry));
    node_entry = '0;
    node_entry.strict = 1'b1;
    header_is("TU_NODE_STRICT", 32'(node_entry));
    header_is("TU_NODE_QUANTUM_MIN_PACKET", Cfg.MaxPacketBytes);
    header_is("TU_SUBSCRIBER_MAP_GROUP_MASK", (1 << GroupWidth) - 1);
    header_is("TU_GROUP_MAP_PORT_MASK", (1 << PortWidth) - 1);
    port_entry = '0;
    port_entry.pause_enable = '1;
    header_is("TU_PORT_PAUSE_ENABLE_MASK", 32'(port_entry));
    port_entry = '0;
    port_entry.enable = 1'b1;
    header_is("TU_PORT_ENABLE", 32'(port_entry));

    // A class write issued with the header's command word, and its reciprocal
    // read back through the header's field layout
    init_done = 1'b1;
    write_register(AddrTableIndex, 32'd77, 4'h3, 1'b0);
    write_register(AddrTableData0, 32'd3000, 4'hF, 1'b0);
    write_register(AddrTableCmd, tu_regs_command(TableClass, 1), 4'hF, 1'b0);
    repeat (60) next_cycle();
    write_register(AddrTableCmd, tu_regs_command(TableClass, 0), 4'hF, 1'b0);
    repeat (20) next_cycle();
    expect_register(AddrTableStatus, 32'h2);
    read_register(AddrTableData0, word, 1'b0);
    entry[31:0] = word;
    read_register(AddrTableData0 + 12'h4, word, 1'b0);
    entry[63:32] = word;
    if (tu_regs_class_recip(entry[31:0], entry[63:32]) != 32'(reference_recip(3000))) begin
      fail("class reciprocal through the header");
    end
    apply_reset();
    init_done = 1'b0;
    finish_test("register_header", errors_at_start);
  endtask

  task automatic test_register_access();
    int unsigned errors_at_start = errors;
    logic [11:0] writable[7] = '{
        AddrControl,
        AddrOverhead,
        AddrTableIndex,
        AddrTableData0,
        AddrTableData0 + 12'h8,
        AddrTableData0 + 12'hC,
        AddrTick
    };
    repeat (300) begin
      int unsigned pick = $urandom_range(6);
      logic [31:0] value = $urandom();
      logic [3:0] strobe = 4'($urandom_range(15));
      write_register(writable[pick], value, strobe, 1'b0);
      case (pick)
        0: if (strobe[0]) model_control = value[1:0];
        1: if (strobe[0]) model_overhead = value[7:0];
        2: model_index = index_merge(model_index, value, strobe);
        3: model_data[0] = strobe_merge(model_data[0], value, strobe);
        4: model_data[2] = strobe_merge(model_data[2], value, strobe);
        5: model_data[3] = strobe_merge(model_data[3], value, strobe);
        default: model_tick = 16'(strobe_merge({16'd0, model_tick}, value, strobe));
      endcase
      if ($urandom_range(7) == 0) check_all_registers();
    end
    check_all_registers();
    finish_test("register_access", errors_at_start);
  endtask

  task automatic test_access_errors();
    int unsigned errors_at_start = errors;
    logic [31:0] data;
    logic [11:0] read_only[6] = '{
        AddrId, AddrSize0, AddrSize1, AddrStatus, AddrTableStatus, AddrBatchStatus
    };
    foreach (read_only[i]) write_register(read_only[i], $urandom(), 4'hF, 1'b1);
    repeat (200) begin
      logic [11:0] address = 12'($urandom_range(12'hFFF));
      bit mapped = address inside {AddrId, AddrSize0, AddrSize1, AddrControl, AddrOverhead,
          AddrStatus, AddrError, AddrTick, AddrTableIndex, AddrTableCmd, AddrTableStatus, AddrTableData0,
          AddrTableData0 + 12'h4, AddrTableData0 + 12'h8, AddrTableData0 + 12'hC, AddrBatchCmd,
          AddrBatchStatus};
      if (!mapped) begin
        if ($urandom_range(1) != 0) begin
          write_register(address, $urandom(), 4'hF, 1'b1);
        end else begin
          read_register(address, data, 1'b1);
        end
      end
    end
    // Misaligned addresses of mapped registers
    write_register(AddrControl + 12'h1, 32'h0, 4'hF, 1'b1);
    read_register(AddrTableData0 + 12'h2, data, 1'b1);
    check_all_registers();
    finish_test("access_errors", errors_at_start);
  endtask

  task automatic pulse_overflow(logic [15:0] bits);
    credit_overflow = bits;
    next_cycle();
    credit_overflow = '0;
    model_error |= bits;
  endtask

  task automatic test_error_register();
    int unsigned errors_at_start = errors;
    pulse_overflow(16'h8001);
    pulse_overflow(16'h0240);
    expect_register(AddrError, {16'd0, model_error});
    write_register(AddrError, 32'h0000_0041, 4'h1, 1'b0);
    model_error &= ~16'h0041;
    expect_register(AddrError, {16'd0, model_error});
    // A strobe that leaves out the upper byte leaves bit 15 set.
    write_register(AddrError, 32'h0000_8000, 4'h1, 1'b0);
    expect_register(AddrError, {16'd0, model_error});
    // A set in the access cycle of a clear is kept.
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AddrError;
    pwdata = 32'h0000_ffff;
    pstrb  = 4'hF;
    next_cycle();
    penable = 1'b1;
    credit_overflow = 16'h0100;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    credit_overflow = '0;
    model_error = 16'h0100;
    expect_register(AddrError, {16'd0, model_error});
    write_register(AddrError, 32'hFFFF_FFFF, 4'hF, 1'b0);
    model_error = '0;
    check_all_registers();
    finish_test("error_register", errors_at_start);
  endtask

  task automatic test_table_commands();
    int unsigned errors_at_start = errors;
    init_done = 1'b1;
    for (int table_id = 0; table_id <= 13; table_id++) begin
      if (table_size(table_id) == 0) continue;
      repeat (6) begin
        int unsigned index = $urandom_range(table_size(table_id) - 1);
        logic [TableDataWidth-1:0] entry = {$urandom(), $urandom(), $urandom(), $urandom()};
        if (table_id == int'(TableClass)) entry[16:0] = 17'($urandom_range(65536, 64));
        run_command(table_e'(table_id), index, 1'b1, entry);
        run_command(table_e'(table_id), index, 1'b0, '0);
      end
      run_command(table_e'(table_id), table_size(table_id) - 1, 1'b0, '0);
    end
    // Counter reads with clear, and the clear bit of a write ignored
    for (int table_id = 12; table_id <= 13; table_id++) begin
      int unsigned index = $urandom_range(table_size(table_id) - 1);
      logic [TableDataWidth-1:0] entry = {$urandom(), $urandom(), $urandom(), $urandom()};
      run_command(table_e'(table_id), index, 1'b1, entry, 1'b1);
      run_command(table_e'(table_id), index, 1'b0, '0, 1'b1);
      run_command(table_e'(table_id), index, 1'b0, '0);
    end
    // Results from the owning unit reach TABLE_STATUS.
    for (int status = 1; status < 4; status++) begin
      responder_status = table_status_e'(status);
      run_command(TableSubscriberNode, 5, 1'b1, 128'(1000 + status));
      run_command(TableGroupMap, 3, 1'b0, '0);
    end
    responder_status = TableOk;
    check_all_registers();
    finish_test("table_commands", errors_at_start);
  endtask

  task automatic test_command_errors();
    int unsigned errors_at_start = errors;
    int unsigned request_count;
    int unsigned cycles;
    logic [31:0] status;
    init_done = 1'b1;

    // Bad table numbers and indices
    request_count = requests.size();
    foreach (ReservedTables[i]) begin
      write_register(AddrTableIndex, 32'd0, 4'h7, 1'b0);
      model_index = '0;
      write_register(AddrTableCmd, 32'(ReservedTables[i]), 4'hF, 1'b1);
      write_register(AddrTableCmd, 32'h100 | 32'(ReservedTables[i]), 4'hF, 1'b1);
    end
    for (int table_id = 0; table_id <= 13; table_id++) begin
      if (table_size(table_id) == 0) continue;
      write_register(AddrTableIndex, 32'(table_size(table_id)), 4'h7, 1'b0);
      model_index = 20'(table_size(table_id));
      write_register(AddrTableCmd, 32'h100 | 32'(table_id), 4'hF, 1'b1);
      write_register(AddrTableIndex, 32'hFFFFF, 4'h7, 1'b0);
      model_index = 20'hFFFFF;
      write_register(AddrTableCmd, 32'(table_id), 4'hF, 1'b1);
    end

    // Partial strobes
    write_register(AddrTableIndex, 32'd1, 4'h7, 1'b0);
    model_index = 20'd1;
    write_register(AddrTableCmd, 32'h106, 4'h7, 1'b1);
    write_register(AddrTableCmd, 32'h106, 4'h1, 1'b1);
    if (requests.size() != request_count) fail("refused command was sent");
    check_all_registers();

    // A command while busy
    responder_delay_max = 30;
    set_data(128'(1536));
    write_register(AddrTableCmd, 32'h101, 4'hF, 1'b0);
    model_command_table = 4'd1;
    model_command_write = 1'b1;
    read_register(AddrTableStatus, status, 1'b0);
    if (status[0] !== 1'b1) fail("not busy after a class write");
    write_register(AddrTableCmd, 32'h006, 4'hF, 1'b1);
    write_register(AddrTableCmd, 32'h101, 4'hF, 1'b1);
    wait_command(cycles);
    responder_delay_max = 6;
    if (requests.size() != request_count + 1) fail("command while busy was sent");
    model_done   = 1'b1;
    model_result = TableOk;
    check_all_registers();
    finish_test("command_errors", errors_at_start);
  endtask

  task automatic test_class_reciprocal();
    int unsigned errors_at_start = errors;
    int unsigned quanta[12] = '{64, 65, 127, 128, 1000, 1500, 1536, 9216, 32767, 65535, 65536, 100};
    int unsigned bad[6] = '{0, 1, 63, 65537, 100000, 131071};
    init_done = 1'b1;
    foreach (quanta[i]) begin
      run_command(TableClass, i, 1'b1, 128'(quanta[i]) | (128'(1) << 17));
    end
    repeat (150) begin
      run_command(
          TableClass, $urandom_range(Cfg.NumQueues - 1), 1'b1, {
          $urandom(), $urandom(), $urandom(), 15'($urandom()), 17'($urandom_range(65536, 64))});
    end
    foreach (bad[i]) begin
      run_command(TableClass, i, 1'b1, 128'(bad[i]));
    end
    check_all_registers();
    finish_test("class_reciprocal", errors_at_start);
  endtask

  task automatic test_init_wait();
    int unsigned errors_at_start = errors;
    int unsigned request_count;
    int unsigned cycles;
    logic [31:0] status;
    init_done = 1'b0;
    request_count = requests.size();
    write_register(AddrTableIndex, 32'd9, 4'h3, 1'b0);
    model_index = 20'd9;
    write_register(AddrTableCmd, 32'h004, 4'hF, 1'b0);
    model_command_table = 4'd4;
    model_command_write = 1'b0;
    model_done = 1'b0;
    // Every sweep but one has ended.
    repeat (20) begin
      init_partial = ~(InitSources'(1) << $urandom_range(InitSources - 1));
      read_register(AddrTableStatus, status, 1'b0);
      if (status[1:0] !== 2'b01) fail("command did not wait for initialization");
      expect_register(AddrStatus, 32'd0);
      if (start !== 1'b0) fail("start_o before every sweep ended");
      write_register(AddrOverhead, 32'h18, 4'h1, 1'b0);
      model_overhead = 8'h18;
    end
    if (requests.size() != request_count) fail("request before initialization");
    init_partial = '0;
    init_done = 1'b1;
    wait_command(cycles);
    if (requests.size() != request_count + 1) fail("no request after initialization");
    model_done   = 1'b1;
    model_result = TableOk;
    for (int w = 0; w < 4; w++) model_data[w] = stored_entry(requests[$]) [w*32+:32];
    check_all_registers();

    // A class write waits too, after its division.
    init_done = 1'b0;
    set_data(128'(4096));
    write_register(AddrTableCmd, 32'h101, 4'hF, 1'b0);
    model_command_table = 4'd1;
    model_command_write = 1'b1;
    repeat (50) next_cycle();
    if (requests.size() != request_count + 1) fail("class request before initialization");
    init_done = 1'b1;
    wait_command(cycles);
    if (requests.size() != request_count + 2) fail("no class request after initialization");
    else if (requests[$].data[49:24] !== 26'(reference_recip(4096))) fail("class recip after wait");
    model_done = 1'b1;
    check_all_registers();
    finish_test("init_wait", errors_at_start);
  endtask

  task automatic test_reset_in_command();
    int unsigned errors_at_start = errors;
    init_done = 1'b1;
    for (int round = 0; round < 6; round++) begin
      write_register(AddrControl, 32'h0, 4'h1, 1'b0);
      set_data(128'(200 + round));
      write_register(AddrTableCmd, (round % 2 == 0) ? 32'h101 : 32'h002, 4'hF, 1'b0);
      repeat (round * 7) next_cycle();
      init_done = 1'b0;
      apply_reset();
      // The units restart their initialization with the block.
      if (round % 3 != 2) init_done = 1'b1;
      check_all_registers();
      init_done = 1'b1;
    end
    finish_test("reset_in_command", errors_at_start);
  endtask

  // SHADOW BATCH
  int unsigned hold_rise_cycle;
  int unsigned hold_fall_cycle;
  int unsigned hold_rises;

  initial begin
    automatic bit previous_hold = 1'b0;
    forever begin
      @(negedge clk);
      sample_point();
      if (control.batch_hold === 1'b1 && !previous_hold) begin
        hold_rise_cycle = cycle_count;
        hold_rises++;
      end
      if (control.batch_hold !== 1'b1 && previous_hold) hold_fall_cycle = cycle_count;
      if (rst_n && control.batch_hold === 1'b1 && !init_done) fail("batch hold before initialization");
      previous_hold = control.batch_hold === 1'b1;
    end
  end


  // One stage command from software's view. A class entry carries its reciprocal
  // in the batch, and one with a bad quantum is staged without it.
  task automatic stage_entry(table_e table_id, int unsigned index, logic [TableDataWidth-1:0] entry);
    int unsigned cycles;
    int unsigned request_count = requests.size();
    table_req_t staged = '0;
    bit replaced = 1'b0;

    write_register(AddrTableIndex, 32'(index), 4'h7, 1'b0);
    model_index = 20'(index);
    set_data(entry);
    write_register(AddrTableCmd, 32'h500 | 32'(table_id), 4'hF, 1'b0);
    model_command_table = 4'(table_id);
    model_command_write = 1'b1;
    model_command_clear = 1'b0;
    model_command_stage = 1'b1;
    wait_command(cycles);
    if (requests.size() != request_count) fail("a stage command sent a request");
    model_done = 1'b1;
    model_result = TableOk;
    staged.table_id = table_id;
    staged.index = 20'(index);
    staged.write = 1'b1;
    staged.data = entry;
    if (table_id == TableClass) begin
      staged.data[49:24] = quantum_bad(entry) ? '0 : 26'(reference_recip(64'(entry[16:0])));
    end
    foreach (model_staged[i]) begin
      if (model_staged[i].table_id == staged.table_id && model_staged[i].index == staged.index) begin
        model_staged[i] = staged;
        replaced = 1'b1;
      end
    end
    if (!replaced) model_staged.push_back(staged);
    expect_register(AddrTableStatus, expected_status_word());
    expect_register(AddrBatchStatus, expected_batch_word());
  endtask

  function automatic logic [TableDataWidth-1:0] random_entry(table_e table_id);
    logic [TableDataWidth-1:0] entry = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (table_id == TableClass) entry[16:0] = 17'($urandom_range(65536, 64));
    return entry;
  endfunction

  function automatic table_e random_table();
    table_e tables[11] = '{
        TableQueueProfile,
        TableClass,
        TableSubscriberNode,
        TableGroupNode,
        TableSubscriberMap,
        TableGroupMap,
        TablePort,
        TableMeter,
        TableThreshold,
        TableWred,
        TableShaper
    };
    return tables[$urandom_range(10)];
  endfunction

  function automatic bit staged_already(table_e table_id, int unsigned index);
    foreach (model_staged[i]) begin
      if (model_staged[i].table_id == table_id && model_staged[i].index == 20'(index)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Entries for distinct table entries, so that each one takes a slot of its own.
  task automatic stage_random(int unsigned count);
    repeat (count) begin
      table_e table_id;
      int unsigned index;
      do begin
        table_id = random_table();
        index = $urandom_range(table_size(table_id) - 1);
      end while (staged_already(table_id, index));
      stage_entry(table_id, index, random_entry(table_id));
    end
  endtask

  // Commits the batch and checks the requests against the staged entries: a check
  // of every entry in staging order up to the first refusal, then the writes in
  // staging order up to the first refused one, all under one hold and after the
  // drain. A refused write stops the commit, with result 1 when it was the first.
  task automatic commit_batch();
    int unsigned request_count = requests.size();
    int unsigned rises = hold_rises;
    int unsigned commit_cycle;
    int unsigned polls = 0;
    int unsigned next;
    logic [31:0] status;
    bit refused = 1'b0;

    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b0);
    commit_cycle = cycle_count;
    do begin
      read_register(AddrBatchStatus, status, 1'b0);
      if (++polls > PollLimit) begin
        fail("batch commit never ended");
        return;
      end
    end while (status[4]);
    if (hold_rises != rises + 1) fail($sformatf("%0d hold pulses for one commit", hold_rises - rises));
    if (control.batch_hold !== 1'b0) fail("hold still high after the commit");

    model_batch_result = 2'd0;
    model_batch_entry = '0;
    model_batch_code = '0;
    model_batch_unwritten = '0;
    next = request_count;
    foreach (model_staged[i]) begin
      table_req_t check = model_staged[i];
      table_status_e answer;
      check.check = 1'b1;
      answer = check_answer(check);
      if (next >= requests.size()) begin
        fail($sformatf("no check for staged entry %0d", i));
        break;
      end
      if (requests[next] !== check) begin
        fail($sformatf("check %0d is %p, expected entry %0d", next - request_count,
                       requests[next], i));
      end
      next++;
      if (answer != TableOk) begin
        refused = 1'b1;
        model_batch_result = 2'd1;
        model_batch_entry = 3'(i);
        model_batch_code = answer;
        model_batch_unwritten = 8'((1 << model_staged.size()) - 1);
        break;
      end
    end
    if (!refused) begin
      foreach (model_staged[i]) begin
        bit [23:0] key = {model_staged[i].table_id, model_staged[i].index};
        if (next >= requests.size()) begin
          fail($sformatf("no write for staged entry %0d", i));
          break;
        end
        if (requests[next] !== model_staged[i]) begin
          fail($sformatf("write %0d is %p, expected %p", i, requests[next], model_staged[i]));
        end
        next++;
        if (write_answers.exists(key) && write_answers[key] != TableOk) begin
          model_batch_result = i == 0 ? 2'd1 : 2'd2;
          model_batch_entry = 3'(i);
          model_batch_code = write_answers[key];
          model_batch_unwritten = 8'(((1 << model_staged.size()) - 1) & ~((1 << i) - 1));
          break;
        end
      end
    end
    if (requests.size() != next) fail($sformatf("%0d requests beyond the batch", requests.size() - next));
    for (int i = request_count; i < requests.size(); i++) begin
      if (request_cycles[i] < hold_rise_cycle + DrainCycles || request_cycles[i] >= hold_fall_cycle) begin
        fail($sformatf("batch request at cycle %0d, hold %0d to %0d", request_cycles[i],
                       hold_rise_cycle, hold_fall_cycle));
      end
    end
    if (hold_rise_cycle > commit_cycle + 2) fail("hold late after the commit");
    model_staged.delete();
    model_batch_done = 1'b1;
    expect_register(AddrBatchStatus, expected_batch_word());
  endtask

  task automatic test_batch_commit();
    int unsigned errors_at_start = errors;
    init_done = 1'b1;
    responder_status = TableOk;

    // A batch right after reset, before any single command has been answered
    apply_reset();
    stage_entry(TableSubscriberMap, 3, 128'd1);
    stage_entry(TableClass, 7, 128'd128);
    commit_batch();

    // Eight entries with every kind of table, then batches of every size
    stage_entry(TableSubscriberMap, 17, 128'd3);
    stage_entry(TableClass, 100, 128'd2500);
    stage_entry(TableGroupMap, 9, 128'd5);
    stage_entry(TableSubscriberNode, 4095, 128'd20000);
    stage_entry(TableQueueProfile, 32767, 128'h20_0000);
    stage_entry(TableClass, 100, 128'd64);
    stage_entry(TablePort, 15, 128'h1FF);
    stage_entry(TableShaper, 4623, random_entry(TableShaper));
    commit_batch();
    for (int size = 1; size <= BatchEntries; size++) begin
      stage_random(size);
      commit_batch();
    end

    // Random check refusals, and writes refused after their check
    repeat (40) begin
      check_answers.delete();
      write_answers.delete();
      stage_random($urandom_range(BatchEntries, 1));
      foreach (model_staged[i]) begin
        bit [23:0] key = {model_staged[i].table_id, model_staged[i].index};
        if ($urandom_range(7) == 0) check_answers[key] = table_status_e'($urandom_range(3, 1));
        if ($urandom_range(9) == 0) write_answers[key] = table_status_e'($urandom_range(3, 1));
      end
      commit_batch();
    end
    check_answers.delete();
    write_answers.delete();
    check_all_registers();
    finish_test("batch_commit", errors_at_start);
  endtask

  // Every kind of entry refused by its check at every position of a full batch.
  // Nothing is written, and the status names the entry and its result.
  task automatic test_batch_refusal_positions();
    int unsigned errors_at_start = errors;
    table_e kinds[11] = '{
        TableQueueProfile,
        TableClass,
        TableSubscriberNode,
        TableGroupNode,
        TableSubscriberMap,
        TableGroupMap,
        TablePort,
        TableMeter,
        TableThreshold,
        TableWred,
        TableShaper
    };
    init_done = 1'b1;
    responder_status = TableOk;
    foreach (kinds[k]) begin
      for (int position = 0; position < BatchEntries; position++) begin
        int unsigned refused_index = $urandom_range(table_size(kinds[k]) - 1);
        bit [23:0] refused_key = {kinds[k], 20'(refused_index)};
        table_status_e code = table_status_e'($urandom_range(3, 1));
        int unsigned request_count;
        check_answers.delete();
        write_answers.delete();
        for (int i = 0; i < BatchEntries; i++) begin
          if (i == position) begin
            logic [TableDataWidth-1:0] entry = random_entry(kinds[k]);
            if (kinds[k] == TableClass) begin
              entry[16:0] = $urandom_range(1) != 0 ? 17'($urandom_range(63)) : 17'($urandom_range(
                  131071, 65537));
              code = TableBadValue;
            end else begin
              check_answers[refused_key] = code;
            end
            stage_entry(kinds[k], refused_index, entry);
          end else begin
            table_e table_id;
            int unsigned index;
            do begin
              table_id = random_table();
              index = $urandom_range(table_size(table_id) - 1);
            end while ({table_id, 20'(index)} == refused_key || staged_already(table_id, index));
            stage_entry(table_id, index, random_entry(table_id));
          end
        end
        request_count = requests.size();
        commit_batch();
        if (model_batch_result != 2'd1 || model_batch_entry != 3'(position)
            || model_batch_code != code) begin
          fail($sformatf("table %0d at position %0d gave result %0d, entry %0d, code %0d",
                         kinds[k], position, model_batch_result, model_batch_entry,
                         model_batch_code));
        end
        for (int i = request_count; i < requests.size(); i++) begin
          if (!requests[i].check) fail("a refused batch sent a write");
        end
      end
    end
    check_answers.delete();
    check_all_registers();
    finish_test("batch_refusal_positions", errors_at_start);
  endtask

  // Writes refused after their checks passed, which only a unit that lets state move
  // under the hold can cause. Refused as the first write, nothing is written. Refused
  // behind a taken write, the commit stops and names every entry not written.
  task automatic test_batch_late_refusal();
    int unsigned errors_at_start = errors;
    int unsigned request_count;
    int unsigned writes;
    init_done = 1'b1;
    check_answers.delete();
    write_answers.delete();

    write_answers[{TableGroupMap, 20'd6}] = TableBusy;
    stage_entry(TableGroupMap, 6, 128'd2);
    stage_entry(TableClass, 40, 128'd3000);
    stage_entry(TableMeter, 12, random_entry(TableMeter));
    stage_entry(TableSubscriberMap, 30, 128'd6);
    request_count = requests.size();
    commit_batch();
    writes = 0;
    for (int i = request_count; i < requests.size(); i++) writes += int'(!requests[i].check);
    if (model_batch_result != 2'd1 || model_batch_entry != 3'd0 || writes != 1) begin
      fail($sformatf("first write refused: result %0d, entry %0d, %0d writes sent",
                     model_batch_result, model_batch_entry, writes));
    end

    // Two group moves refused behind a taken subscriber move
    write_answers.delete();
    write_answers[{TableGroupMap, 20'd3}] = TableBusy;
    write_answers[{TableGroupMap, 20'd4}] = TableBusy;
    stage_entry(TableSubscriberMap, 1, 128'd0);
    stage_entry(TableGroupMap, 3, 128'd2);
    stage_entry(TableGroupMap, 4, 128'd2);
    stage_entry(TablePort, 2, 128'h1FF);
    request_count = requests.size();
    commit_batch();
    writes = 0;
    for (int i = request_count; i < requests.size(); i++) writes += int'(!requests[i].check);
    if (model_batch_result != 2'd2 || model_batch_entry != 3'd1 || model_batch_unwritten != 8'h0E
        || writes != 2) begin
      fail($sformatf("later write refused: result %0d, entry %0d, unwritten %h, %0d writes sent",
                     model_batch_result, model_batch_entry, model_batch_unwritten, writes));
    end
    write_answers.delete();
    check_all_registers();
    finish_test("batch_late_refusal", errors_at_start);
  endtask

  // A second stage to one table entry takes the earlier slot, so the count stays and
  // only the later data is checked and written, in the earlier position.
  task automatic test_batch_stage_replace();
    int unsigned errors_at_start = errors;
    int unsigned request_count;
    init_done = 1'b1;
    check_answers.delete();
    write_answers.delete();

    stage_entry(TableShaper, 16, 128'd1500);
    stage_entry(TableClass, 9, 128'd512);
    stage_entry(TableShaper, 16, 128'd1048576);
    stage_entry(TableClass, 9, 128'd63);
    if (model_staged.size() != 2) fail("a repeated stage took a slot of its own");
    stage_entry(TableClass, 9, 128'd4096);
    request_count = requests.size();
    commit_batch();
    if (requests.size() != request_count + 4) fail("a replaced entry was checked or written");
    if (table_memory[{TableShaper, 20'd16}] != 128'd1048576) fail("shaper entry not the later one");
    if (table_memory[{TableClass, 20'd9}][16:0] != 17'd4096) fail("class entry not the later one");

    // Eight slots taken, then a repeat of a staged entry is still refused.
    stage_random(BatchEntries);
    write_register(AddrTableIndex, 32'(model_staged[0].index), 4'h7, 1'b0);
    model_index = model_staged[0].index;
    write_register(AddrTableCmd, 32'h500 | 32'(model_staged[0].table_id), 4'hF, 1'b1);
    commit_batch();
    check_all_registers();
    finish_test("batch_stage_replace", errors_at_start);
  endtask

  task automatic test_batch_errors();
    int unsigned errors_at_start = errors;
    int unsigned request_count;
    int unsigned cycles;
    logic [31:0] status;
    init_done = 1'b1;
    request_count = requests.size();

    // Empty commit, both bits, a strobe without byte 0, writes to BATCH_STATUS
    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b1);
    write_register(AddrBatchCmd, 32'h3, 4'hF, 1'b1);
    write_register(AddrBatchCmd, 32'h1, 4'hE, 1'b0);
    write_register(AddrBatchStatus, 32'h0, 4'hF, 1'b1);
    write_register(AddrBatchCmd, 32'h0, 4'hF, 1'b0);

    // Commands that cannot be staged
    write_register(AddrTableIndex, 32'd3, 4'h7, 1'b0);
    model_index = 20'd3;
    write_register(AddrTableCmd, 32'h500 | 32'(TableQueueCounter), 4'hF, 1'b1);
    write_register(AddrTableCmd, 32'h500 | 32'(TableDropCounter), 4'hF, 1'b1);
    write_register(AddrTableCmd, 32'h507, 4'hF, 1'b1);
    write_register(AddrTableCmd, 32'h400 | 32'(TablePort), 4'hF, 1'b1);
    write_register(AddrTableIndex, 32'd16, 4'h7, 1'b0);
    model_index = 20'd16;
    write_register(AddrTableCmd, 32'h500 | 32'(TablePort), 4'hF, 1'b1);
    check_all_registers();

    // A ninth staged write
    stage_random(BatchEntries);
    write_register(AddrTableCmd, 32'h500 | 32'(TableGroupMap), 4'hF, 1'b1);
    check_all_registers();

    // Discard empties the batch without a request.
    write_register(AddrBatchCmd, 32'h2, 4'h1, 1'b0);
    model_staged.delete();
    if (requests.size() != request_count) fail("discard sent a request");
    check_all_registers();

    // Batch commands while a table command runs
    stage_random(2);
    set_data(128'(1536));
    write_register(AddrTableCmd, 32'h101, 4'hF, 1'b0);
    model_command_table = 4'd1;
    model_command_write = 1'b1;
    model_command_stage = 1'b0;
    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b1);
    write_register(AddrBatchCmd, 32'h2, 4'h1, 1'b1);
    wait_command(cycles);
    model_done = 1'b1;
    model_result = TableOk;
    request_count = requests.size();

    // Commands while a commit runs
    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b0);
    read_register(AddrBatchStatus, status, 1'b0);
    if (status[5:4] !== 2'b01) fail("commit not busy");
    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b1);
    write_register(AddrBatchCmd, 32'h2, 4'h1, 1'b1);
    write_register(AddrTableCmd, 32'h500 | 32'(TablePort), 4'hF, 1'b1);
    write_register(AddrTableCmd, 32'h006, 4'hF, 1'b1);
    write_register(AddrTick, 32'h8, 4'h3, 1'b1);
    write_register(AddrOverhead, 32'h0, 4'h1, 1'b1);
    write_register(AddrControl, 32'h1, 4'h1, 1'b0);
    model_control = 2'b01;
    read_register(AddrTableStatus, status, 1'b0);
    if (status[0] !== 1'b0) fail("TABLE_STATUS busy during a commit");
    do read_register(AddrBatchStatus, status, 1'b0); while (status[4]);
    request_count += model_staged.size();
    if (requests.size() != request_count + 2) begin
      fail($sformatf("%0d requests for a batch of two", requests.size() - request_count));
    end
    model_staged.delete();
    model_batch_done = 1'b1;
    model_batch_result = 2'd0;
    model_batch_entry = '0;
    model_batch_code = '0;
    write_register(AddrTick, 32'h8, 4'h3, 1'b0);
    model_tick = 16'h8;
    check_all_registers();
    finish_test("batch_errors", errors_at_start);
  endtask

  task automatic test_batch_init_wait();
    int unsigned errors_at_start = errors;
    int unsigned request_count = requests.size();
    init_done = 1'b0;
    stage_random(3);
    write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b0);
    repeat (100) next_cycle();
    if (requests.size() != request_count) fail("batch request before initialization");
    if (control.batch_hold !== 1'b0) fail("hold raised before initialization");
    expect_register(AddrBatchStatus, 32'h13);
    init_done = 1'b1;
    begin
      logic [31:0] status;
      do read_register(AddrBatchStatus, status, 1'b0); while (status[4]);
    end
    request_count += model_staged.size();
    if (requests.size() != request_count + 3) fail("batch not written after initialization");
    model_staged.delete();
    model_batch_done = 1'b1;
    model_batch_result = 2'd0;
    model_batch_entry = '0;
    model_batch_code = '0;
    check_all_registers();
    finish_test("batch_init_wait", errors_at_start);
  endtask

  // A reset while entries are staged, and in each step of a commit, leaves no
  // trace in the registers and drops the hold.
  task automatic test_batch_reset();
    int unsigned errors_at_start = errors;
    for (int round = 0; round < 8; round++) begin
      init_done = 1'b1;
      responder_delay_max = 6;
      stage_random(1 + round % BatchEntries);
      if (round > 0) begin
        write_register(AddrBatchCmd, 32'h1, 4'h1, 1'b0);
        repeat (round * 9) next_cycle();
      end
      init_done = 1'b0;
      apply_reset();
      sample_point();
      if (control.batch_hold !== 1'b0) fail("hold after reset");
      check_all_registers();
    end
    init_done = 1'b1;
    finish_test("batch_reset", errors_at_start);
  endtask

  // A build with fewer profiles refuses their table indices, whether as a command or
  // as a stage, and keeps the port and buffer indices. The reduced unit is never
  // initialized, so a command that it takes stays pending and goes last.
  task automatic test_reduced_profiles();
    int unsigned errors_at_start = errors;
    logic [31:0] word;
    logic [19:0] index;
    bit missing;
    reduced_select = 1'b1;
    word = {8'(ReducedCfg.NumClasses), 8'(ReducedCfg.NumPorts), 16'(ReducedCfg.NumSubscribers)};
    expect_register(AddrSize0, word);
    for (int table_id = TableThreshold; table_id <= TableWred; table_id++) begin
      for (int slot = 0; slot < 64; slot++) begin
        if (table_id == TableThreshold && slot > 32) break;
        index = 20'(slot);
        missing = table_id == TableThreshold ? slot < 16 && slot >= ReducedCfg.NumThresholdProfiles
            : slot / 4 >= ReducedCfg.NumWredProfiles;
        if (!missing && slot % 8 != 1 && slot != 32) continue;
        write_register(AddrTableIndex, 32'(index), 4'h7, 1'b0);
        write_register(AddrTableCmd, 32'h500 | 32'(table_id), 4'hF, missing);
        if (missing) begin
          write_register(AddrTableCmd, 32'h100 | 32'(table_id), 4'hF, 1'b1);
          write_register(AddrTableCmd, 32'(table_id), 4'hF, 1'b1);
        end
      end
    end
    read_register(AddrBatchStatus, word, 1'b0);
    if (word[3:0] != 4'd5) fail($sformatf("%0d entries staged, expected 5", word[3:0]));
    write_register(AddrTableIndex, 32'd17, 4'h7, 1'b0);
    write_register(AddrTableCmd, 32'(TableThreshold), 4'hF, 1'b0);
    reduced_select = 1'b0;
    apply_reset();
    finish_test("reduced_profiles", errors_at_start);
  endtask

  // MAIN
  // +CASE=<name> runs one case after a reset.
  string selected = "";

  function automatic bit chosen(string name);
    return selected == "" || selected == name;
  endfunction

  initial begin
    int unsigned seed;
    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("CASE=%s", selected));
    process::self().srandom(seed);
    $display("cfg: seed %0d", seed);
    model_reset();
    @(negedge clk);
    if (selected != "" && selected != "reset_values") apply_reset();

    if (chosen("reset_values")) test_reset_values();
    if (chosen("register_header")) test_register_header();
    if (chosen("register_access")) test_register_access();
    if (chosen("access_errors")) test_access_errors();
    if (chosen("error_register")) test_error_register();
    if (chosen("table_commands")) test_table_commands();
    if (chosen("command_errors")) test_command_errors();
    if (chosen("class_reciprocal")) test_class_reciprocal();
    if (chosen("init_wait")) test_init_wait();
    if (chosen("batch_commit")) test_batch_commit();
    if (chosen("batch_refusal_positions")) test_batch_refusal_positions();
    if (chosen("batch_late_refusal")) test_batch_late_refusal();
    if (chosen("batch_stage_replace")) test_batch_stage_replace();
    if (chosen("batch_errors")) test_batch_errors();
    if (chosen("batch_init_wait")) test_batch_init_wait();
    if (chosen("batch_reset")) test_batch_reset();
    if (chosen("reset_in_command")) test_reset_in_command();
    if (chosen("reduced_profiles")) test_reduced_profiles();
    if (passed + failed == 0) begin
      $display("no case named %s", selected);
      failed++;
    end

    $display("cfg: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
