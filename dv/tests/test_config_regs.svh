task automatic test_config_regs(tu_env env);
  bit [31:0] value;
  bit [31:0] status;
  bit [127:0] entry;
  bit slverr;
  int result;
  int unmapped[6] = '{'h00C, 'h024, 'h04C, 'h068, 'h062, 'hFFC};
  int read_only[6];
  int table_sizes[14] = '{32768, 32768, 4096, 512, 4096, 512, 16, 0, 4096, 33, 64, 4624, 98304, 16};
  int bad_tables[3] = '{7, 14, 15};
  bit [127:0] patterns[7][3];

  env.set_cycle_limit(300_000);

  // COMMANDS WAIT FOR INITIALIZATION
  // A command issued during the sweep stays busy, which also gives a
  // deterministic TABLE_CMD-while-busy case.
  env.reset(DefaultResetCycles);
  env.wait_cycles(8);
  env.reg_write(env.reg_table_index, 32'd5, slverr);
  policy_expect(env, !slverr, "TABLE_INDEX write during initialization refused");
  env.reg_write(env.reg_table_cmd, 32'(TableSubscriberMap), slverr);
  policy_expect(env, !slverr, "table read during initialization refused");
  env.reg_read(env.reg_table_status, status, slverr);
  policy_expect(env, !slverr && (status & env.table_status_busy) != 0, $sformatf(
                "TABLE_STATUS 0x%0h during initialization, expected busy", status));
  env.reg_write(env.reg_table_cmd, 32'(TableGroupMap), slverr);
  policy_expect(env, slverr, "TABLE_CMD write while busy completed without an error");
  env.wait_ready();
  env.reg_read(env.reg_table_status, status, slverr);
  policy_expect(env,
                (status & env.table_status_busy) == 0 && (status & env.table_status_done) != 0 &&
                ((status & env.table_status_result_mask) >> env.table_status_result_shift) == 0,
                $sformatf(
                "TABLE_STATUS 0x%0h after initialization, expected done with result 0", status));
  env.reg_read(env.reg_table_data[0], value, slverr);
  policy_expect(env, value == 32'd0, $sformatf("subscriber 5 maps to group %0d, expected 0", value
                ));

  // RESET VALUES
  policy_expect_reg(env, env.reg_id, 32'h5475_0001, "ID");
  policy_expect_reg(env, env.register_value("SIZE0"), {8'd8, 8'd16, 16'd4096}, "SIZE0");
  policy_expect_reg(env, env.register_value("SIZE1"), {16'(NumDescriptors / 16), 16'd512}, "SIZE1");
  policy_expect_reg(env, env.reg_control, 32'h3, "CONTROL");
  policy_expect_reg(env, env.reg_overhead, 32'h14, "OVERHEAD");
  policy_expect_reg(env, env.reg_status, 32'h1, "STATUS");
  policy_expect_reg(env, env.reg_error, 32'h0, "ERROR");
  policy_expect_reg(env, env.register_value("TICK"), 32'h40, "TICK");
  policy_expect_reg(env, env.reg_batch_status, 32'h0, "BATCH_STATUS");
  policy_expect_reg(env, env.reg_batch_cmd, 32'h0, "BATCH_CMD");
  policy_expect_reg(env, env.reg_table_index, 32'd5, "TABLE_INDEX");
  for (int word = 1; word < 4; word++)
    policy_expect_reg(env, env.reg_table_data[word], 32'h0, $sformatf("TABLE_DATA%0d", word));

  // READ-WRITE REGISTERS AND STROBES
  env.reg_write(env.reg_overhead, 32'h10, slverr);
  policy_expect_reg(env, env.reg_overhead, 32'h10, "OVERHEAD after a write");
  env.reg_write(env.reg_overhead, 32'h14, slverr);
  env.reg_write(env.reg_table_data[1], 32'h1234_5678, slverr);
  env.reg_write_strobe(env.reg_table_data[1], 32'hAABB_CCDD, 4'b0101, slverr);
  policy_expect_reg(env, env.reg_table_data[1], 32'h12BB_56DD, "TABLE_DATA1 after a strobed write");
  env.reg_write(env.reg_table_data[1], 32'h0, slverr);
  env.reg_write(env.reg_error, 32'hFFFF, slverr);
  policy_expect(env, !slverr, "ERROR write refused");
  policy_expect_reg(env, env.reg_error, 32'h0, "ERROR after clearing nothing");
  env.reg_write(env.register_value("TICK"), 32'hFFFF_1234, slverr);
  policy_expect_reg(env, env.register_value("TICK"), 32'h1234, "TICK after a write");
  env.reg_write_strobe(env.register_value("TICK"), 32'h0000_5600, 4'b0010, slverr);
  policy_expect_reg(env, env.register_value("TICK"), 32'h5634, "TICK after a strobed write");
  env.reg_write(env.register_value("TICK"), 32'h40, slverr);
  env.reg_write(env.reg_table_index, 32'hFFFF_FFFF, slverr);
  policy_expect_reg(env, env.reg_table_index, 32'hF_FFFF, "TABLE_INDEX after writing all ones");

  // REGISTER HEADER
  // The testbench takes its offsets and fields from sw/tu_regs.h, so the
  // header is held against the values of the specification here.
  policy_expect(env, env.register_value("TICK"
                ) == 'h020 && env.reg_batch_cmd == 'h060 && env.reg_batch_status == 'h064 &&
                    env.register_value(
                "TICK_RESET") == 'h40 && env.register_value("TABLE_INDEX_MASK") == 'hF_FFFF,
                "register header offsets or reset values differ from the specification");
  policy_expect(env,
                env.table_cmd_write == 'h100 && env.table_cmd_clear == 'h200 &&
                env.table_cmd_stage == 'h400 && env.batch_cmd_commit == 'h1 &&
                env.batch_cmd_discard == 'h2,
                "register header command bits differ from the specification");
  policy_expect(env,
                env.batch_status_staged_mask == 'h000F && env.batch_status_busy == 'h0010 &&
                env.batch_status_done == 'h0020 && env.batch_status_result_mask == 'h00C0 &&
                env.batch_status_result_shift == 6 && env.batch_status_entry_mask == 'h0700 &&
                env.batch_status_entry_shift == 8 && env.batch_status_code_mask == 'h3000 &&
                env.batch_status_code_shift == 12,
                "register header BATCH_STATUS fields differ from the specification");

  // ERROR RESPONSES
  foreach (unmapped[i]) begin
    env.reg_read(unmapped[i], value, slverr);
    policy_expect(env, slverr, $sformatf(
                  "read of unmapped 0x%03h completed without an error", unmapped[i]));
    env.reg_write(unmapped[i], 32'hFFFF_FFFF, slverr);
    policy_expect(env, slverr, $sformatf(
                  "write of unmapped 0x%03h completed without an error", unmapped[i]));
  end
  read_only = '{
      env.reg_id,
      int'(env.register_value("SIZE0")),
      int'(env.register_value("SIZE1")),
      env.reg_status,
      env.reg_table_status,
      env.reg_batch_status
  };
  foreach (read_only[i]) begin
    bit [31:0] before_write;
    env.reg_read(read_only[i], before_write, slverr);
    env.reg_write(read_only[i], ~before_write, slverr);
    policy_expect(env, slverr, $sformatf(
                  "write of read-only 0x%03h completed without an error", read_only[i]));
    policy_expect_reg(env, read_only[i], before_write, $sformatf(
                      "read-only 0x%03h after a write", read_only[i]));
  end
  foreach (bad_tables[i]) begin
    env.table_read(bad_tables[i], 0, entry, result);
    policy_expect(
        env, result == TableCmdRefused, $sformatf(
        "command on table %0d ended with %0d, expected an error response", bad_tables[i], result));
  end
  env.reg_write(env.reg_table_index, 32'd0, slverr);
  env.reg_read(env.reg_table_status, status, slverr);
  env.reg_write_strobe(env.reg_table_cmd, 32'(TableClass) | env.table_cmd_write, 4'b0011, slverr);
  policy_expect(env, slverr, "TABLE_CMD write with a partial strobe completed without an error");
  policy_expect_reg(env, env.reg_table_status, status,
                    "TABLE_STATUS after a partial-strobe TABLE_CMD");

  // RESET VALUES OF THE TABLES
  for (int table_id = 0; table_id < 7; table_id++) begin
    int indices[3] = '{0, table_sizes[table_id] / 2 + 3, table_sizes[table_id] - 1};
    foreach (indices[i]) begin
      env.table_read(table_id, indices[i], entry, result);
      policy_expect(env, result == 0, $sformatf(
                    "read of table %0d entry %0d ended with %0d", table_id, indices[i], result));
      policy_expect(env, entry == policy_table_reset(table_id, indices[i]), $sformatf(
                    "table %0d entry %0d reads 0x%0h, reset value 0x%0h",
                    table_id,
                    indices[i],
                    entry,
                    policy_table_reset(
                        table_id, indices[i]
                    )
                    ));
    end
  end

  // WRITE AND READ BACK
  patterns = '{
      '{128'h20_0000, 128'h2F_FFFF, 128'h10_0A5C},
      '{128'd64, 128'd65536 | (128'd1 << 17), 128'd1500},
      '{128'd9236, 128'hF_FFFF | (128'd1 << 20), 128'd20000},
      '{128'd9236 | (128'd1 << 20), 128'hF_FFFF, 128'd30000},
      '{128'd0, 128'd511, 128'd77},
      '{128'd15, 128'd0, 128'd9},
      '{128'h0FF, 128'h1FF, 128'h15A}
  };
  for (int table_id = 0; table_id < 7; table_id++) begin
    int indices[3] = '{0, table_sizes[table_id] / 2 + 3, table_sizes[table_id] - 1};
    foreach (indices[i]) begin
      bit [127:0] expected = patterns[table_id][i];
      env.table_write(table_id, indices[i], patterns[table_id][i], result);
      policy_expect(env, result == 0, $sformatf(
                    "write of table %0d entry %0d ended with %0d", table_id, indices[i], result));
      if (table_id == int'(TableClass))
        expected |= 128'(policy_reciprocal(int'(expected[16:0]))) << 24;
      env.table_read(table_id, indices[i], entry, result);
      policy_expect(env, result == 0 && entry == expected, $sformatf(
                    "table %0d entry %0d reads 0x%0h after writing 0x%0h",
                    table_id,
                    indices[i],
                    entry,
                    expected
                    ));
    end
  end

  // COUNTER TABLES
  // Every counter is zero after initialization, a write sets a row, and the
  // clear bit reads back set only on a read.
  for (int table_id = int'(TableQueueCounter); table_id <= int'(TableDropCounter); table_id++) begin
    int indices[3] = '{0, table_sizes[table_id] / 2 + 3, table_sizes[table_id] - 1};
    foreach (indices[i]) begin
      bit [127:0] pattern = {32'hFEDC_BA98, 32'(i), 32'h8765_4321, 32'(table_id)};
      env.table_read(table_id, indices[i], entry, result);
      policy_expect(env, result == 0 && entry == '0, $sformatf(
                    "table %0d entry %0d reads 0x%0h with result %0d after initialization",
                    table_id,
                    indices[i],
                    entry,
                    result
                    ));
      env.table_write(table_id, indices[i], pattern, result);
      env.counter_read(table_id, indices[i], 1'b1, entry, result);
      policy_expect(env, result == 0 && entry == pattern, $sformatf(
                    "table %0d entry %0d reads 0x%0h after writing 0x%0h",
                    table_id,
                    indices[i],
                    entry,
                    pattern
                    ));
      env.table_read(table_id, indices[i], entry, result);
      policy_expect(
          env, result == 0 && entry == '0, $sformatf(
          "table %0d entry %0d reads 0x%0h after a read with clear", table_id, indices[i], entry));
    end
  end
  env.counter_read(int'(TableDropCounter), 3, 1'b1, entry, result);
  policy_expect_reg(env, env.reg_table_cmd, 32'(TableDropCounter) | env.table_cmd_clear,
                    "TABLE_CMD after a read with clear");
  env.reg_write(env.reg_table_cmd,
                32'(TableDropCounter) | env.table_cmd_write | env.table_cmd_clear, slverr);
  env.table_wait(int'(TableDropCounter), 3, result);
  policy_expect_reg(env, env.reg_table_cmd, 32'(TableDropCounter) | env.table_cmd_write,
                    "TABLE_CMD after a write with the clear bit");

  // BAD INDEX AND BAD VALUE
  for (int table_id = 0; table_id < 14; table_id++) begin
    if (table_id == 7) continue;
    if (table_id >= int'(TableMeter) && table_id <= int'(TableShaper)) continue;
    env.table_read(table_id, table_sizes[table_id], entry, result);
    policy_expect(
        env, result == TableCmdRefused || result == int'(TableBadIndex), $sformatf(
        "read of table %0d entry %0d ended with %0d", table_id, table_sizes[table_id], result));
    if (table_id > int'(TablePort)) continue;
    env.table_write(table_id, table_sizes[table_id], 128'd10000, result);
    policy_expect(
        env, result == TableCmdRefused || result == int'(TableBadIndex), $sformatf(
        "write of table %0d entry %0d ended with %0d", table_id, table_sizes[table_id], result));
  end
  policy_bad_value(env, int'(TableClass), 100, 128'd63);
  policy_bad_value(env, int'(TableClass), 100, 128'd65537);
  policy_bad_value(env, int'(TableSubscriberNode), 100, 128'd9235);
  policy_bad_value(env, int'(TableGroupNode), 100, 128'd9235);
  env.reg_write(env.reg_overhead, 32'hEC, slverr);  // -20 B
  env.table_write(int'(TableSubscriberNode), 100, 128'd9196, result);
  policy_expect(env, result == 0, $sformatf(
                "node quantum 9,196 B with -20 B overhead ended with %0d", result));
  env.reg_write(env.reg_overhead, 32'h14, slverr);

  // TRAFFIC STILL FLOWS
  env.table_write(int'(TablePort), 0, 128'h1FF, result);
  env.model.expect_drain = 1'b1;
  for (int i = 0; i < 64; i++) void'(env.post(i * 509 % NumQueues, 64 + 37 * i));
  env.drain(20_000);

  // TABLES OF OTHER UNITS
  // Tables 8 to 11 are refused while their units are not in the build and
  // answered once they are, so either outcome passes. The command must end
  // and leave the window free. These come last so that a command that never
  // ends cannot hide the rest.
  for (int table_id = int'(TableShaper); table_id >= int'(TableMeter); table_id--) begin
    env.table_read(table_id, table_sizes[table_id], entry, result);
    policy_expect(
        env, result == TableCmdRefused || result == int'(TableBadIndex), $sformatf(
        "read of table %0d entry %0d ended with %0d", table_id, table_sizes[table_id], result));
    env.table_read(table_id, table_sizes[table_id] - 1, entry, result);
    env.reg_read(env.reg_table_status, status, slverr);
    policy_expect(env, (status & env.table_status_busy) == 0, $sformatf(
                  "TABLE_STATUS 0x%0h after a command on table %0d", status, table_id));
  end
endtask

task automatic policy_expect(tu_env env, bit condition, string message);
  if (!condition) env.error(message);
endtask

task automatic policy_expect_reg(tu_env env, int addr, bit [31:0] expected, string name);
  bit [31:0] value;
  bit slverr;
  env.reg_read(addr, value, slverr);
  if (slverr || value != expected)
    env.error(
        $sformatf(
        "%s reads 0x%08h%s, expected 0x%08h", name, value, slverr ? " with an error" : "", expected
        ));
endtask

// A write the block must refuse with result 3, leaving the entry as it was.
task automatic policy_bad_value(tu_env env, int table_id, int index, bit [127:0] data);
  bit [127:0] before_write;
  bit [127:0] after_write;
  int result;
  env.table_read(table_id, index, before_write, result);
  env.table_write(table_id, index, data, result);
  if (result != int'(TableBadValue))
    env.error(
        $sformatf(
        "table %0d entry %0d write of %0d ended with %0d, expected 3", table_id, index, data, result
        ));
  env.table_read(table_id, index, after_write, result);
  if (after_write != before_write)
    env.error($sformatf("table %0d entry %0d changed by a refused write", table_id, index));
endtask

function automatic longint policy_reciprocal(int quantum);
  return ((longint'(1) << 31) + longint'(quantum) - 1) / longint'(quantum);
endfunction

function automatic bit [127:0] policy_table_reset(int table_id, int index);
  case (table_id)
    int'(TableQueueProfile): return 128'h20_0000;
    int'(TableClass): return 128'd1536 | (128'(policy_reciprocal(1536)) << 24);
    int'(TableSubscriberNode), int'(TableGroupNode): return 128'd16384;
    int'(TableSubscriberMap): return 128'(index / 8);
    int'(TableGroupMap): return 128'(index % 16);
    default: return 128'h1FF;
  endcase
endfunction
