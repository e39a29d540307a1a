task automatic test_batch_errors(tu_env env);
  localparam int Backlogged = 56;  // subscriber of group 7, port 7
  localparam int IdleSubscriber = 57;
  localparam int BackloggedGroup = 7;
  bit [127:0] before_entries[8];
  int table_ids[8];
  int indices[8];
  bit [127:0] entries[8];
  int bad_tables[5] = '{7, 12, 13, 14, 15};
  bit [31:0] status;
  bit [31:0] table_status;
  bit [31:0] table_cmd;
  bit [127:0] entry;
  bit slverr;
  int result;
  int position;
  int code;

  env.set_cycle_limit(300_000);
  env.start();
  env.model.expect_drain = 1'b1;

  // BACKLOG WITH DEQUEUE OFF
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < 10; i++) void'(env.post(Backlogged * 8 + i % 8, 200 + i));
  env.wait_posted();
  env.wait_cycles(64);

  // FAILING TREE-MAP ENTRY
  // The sixth entry moves the backlogged subscriber, so the check refuses the
  // batch and none of the other seven is written, including the move of an
  // idle subscriber staged ahead of it.
  table_ids = '{1, 2, 3, 0, 4, 4, 6, 5};
  indices   = '{100, 20, 30, 400, IdleSubscriber, Backlogged, 9, 40};
  entries   = '{128'd3000, 128'd12000, 128'd13000, 128'd0, 128'd9, 128'd8, 128'h1F0, 128'd11};
  batch_read_entries(env, table_ids, indices, before_entries);
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  batch_expect_status(env, 8, "eight entries staged");
  env.batch_commit(result, position, code, slverr);
  $display("RESULT batch_errors_tree_map result %0d entry %0d code %0d (target 1, 5, 2)", result,
           position, code);
  if (slverr || result != int'(tu_model_pkg::BatchRefused) || position != 5 || code != int'(TableBusy))
    env.error($sformatf(
              "batch with a backlogged subscriber move: pslverr %0d result %0d entry %0d code %0d",
              slverr,
              result,
              position,
              code
              ));
  batch_expect_entries(env, table_ids, indices, before_entries, "a refused batch");
  batch_expect_status(env, 0, "a refused commit");

  // FAILING GROUP-MAP ENTRY IN FIRST PLACE
  env.batch_stage(int'(TableGroupMap), BackloggedGroup, 128'd12, result);
  env.batch_stage(int'(TableClass), 101, 128'd5000, result);
  env.batch_commit(result, position, code, slverr);
  if (slverr || result != int'(tu_model_pkg::BatchRefused) || position != 0 || code != int'(TableBusy))
    env.error($sformatf(
              "batch with a backlogged group move: pslverr %0d result %0d entry %0d code %0d",
              slverr,
              result,
              position,
              code
              ));
  batch_expect_entry(env, int'(TableClass), 101, 128'd1536, "a refused batch");

  // COMMIT WITH NOTHING STAGED
  batch_expect_refused_cmd(env, env.batch_cmd_commit, "commit with nothing staged");

  // NINTH STAGED WRITE
  for (int i = 0; i < 8; i++) begin
    env.batch_stage(int'(TableClass), 200 + i, 128'(2000 + i), result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  env.batch_stage(int'(TableClass), 208, 128'd2008, result);
  if (result != TableCmdRefused)
    env.error($sformatf("ninth stage ended with %0d, expected an error response", result));
  batch_expect_status(env, 8, "a ninth stage");

  // COMMIT WHILE A BATCH APPLIES
  // The second commit, a discard, a table command and a stage arrive while the first
  // commit still holds the block, and each is refused.
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_commit, slverr);
  if (slverr) env.error("commit of eight entries refused");
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_commit, slverr);
  if (!slverr) env.error("commit while a batch applies completed without an error");
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_discard, slverr);
  if (!slverr) env.error("discard while a batch applies completed without an error");
  env.reg_write(env.reg_table_cmd, 32'(TableClass), slverr);
  if (!slverr) env.error("table command while a batch applies completed without an error");
  env.reg_write(env.reg_table_cmd, 32'(TableClass) | env.table_cmd_write | env.table_cmd_stage,
                slverr);
  if (!slverr) env.error("stage command while a batch applies completed without an error");
  env.reg_read(env.reg_batch_status, status, slverr);
  if ((status & env.batch_status_busy) == 0)
    env.error($sformatf("BATCH_STATUS 0x%0h after the refused writes, expected busy", status));
  do
    env.reg_read(env.reg_batch_status, status, slverr);
  while ((status & env.batch_status_busy) != 0);
  if (env.batch_field(status, env.batch_status_result_mask, env.batch_status_result_shift) != 0)
    env.error($sformatf("BATCH_STATUS 0x%0h after the commit of eight", status));
  env.model.stats.commit(int'(tu_model_pkg::BatchApplied), 0);
  for (int i = 0; i < 9; i++)
    batch_expect_entry(env, int'(TableClass), 200 + i, i < 8 ? 128'(2000 + i) : 128'd1536,
                       "the commit of eight");

  // BOTH BITS, DISCARD AND STROBE
  env.batch_stage(int'(TableClass), 300, 128'd7000, result);
  batch_expect_refused_cmd(env, env.batch_cmd_commit | env.batch_cmd_discard, "commit and discard");
  batch_expect_status(env, 1, "commit and discard together");
  env.reg_write_strobe(env.reg_batch_cmd, env.batch_cmd_commit, 4'b1110, slverr);
  if (slverr) env.error("BATCH_CMD write without strobe 0 completed with an error");
  batch_expect_status(env, 1, "a BATCH_CMD write without strobe 0");
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_discard, slverr);
  if (slverr) env.error("discard refused");
  env.model.stats.discard_batch();
  batch_expect_status(env, 0, "a discard");
  batch_expect_refused_cmd(env, env.batch_cmd_commit, "commit after a discard");
  batch_expect_entry(env, int'(TableClass), 300, 128'd1536, "a discarded batch");

  // STAGE COMMANDS REFUSED
  foreach (bad_tables[i]) begin
    env.batch_stage(bad_tables[i], 0, 128'd0, result);
    if (result != TableCmdRefused)
      env.error(
          $sformatf(
          "stage into table %0d ended with %0d, expected an error response", bad_tables[i], result
          ));
  end
  env.batch_stage(int'(TableClass), NumQueues, 128'd2000, result);
  if (result != TableCmdRefused)
    env.error($sformatf("stage at a bad index ended with %0d, expected an error response", result));
  env.reg_write(env.reg_table_index, 302, slverr);
  env.reg_write(env.reg_table_cmd, 32'(TableClass) | env.table_cmd_stage, slverr);
  if (!slverr) env.error("stage without the write bit completed without an error");
  batch_expect_status(env, 0, "refused stages");

  // SINGLE-COMMAND REGISTERS KEPT
  // A commit leaves TABLE_STATUS, TABLE_CMD and the data registers as the last
  // single command left them.
  env.table_read(int'(TableGroupMap), 3, entry, result);
  if (result != 0 || entry != 128'd3)
    env.error($sformatf("group 3 maps to port 0x%0h with result %0d", entry, result));
  env.batch_stage(int'(TableClass), 303, 128'h2345, result);
  for (int word = 0; word < 4; word++)
    env.reg_write(env.reg_table_data[word], 32'hA5A5_0000 + word, slverr);
  env.reg_read(env.reg_table_status, table_status, slverr);
  env.reg_read(env.reg_table_cmd, table_cmd, slverr);
  env.batch_commit(result, position, code, slverr);
  policy_expect_reg(env, env.reg_table_status, table_status, "TABLE_STATUS after a commit");
  policy_expect_reg(env, env.reg_table_cmd, table_cmd, "TABLE_CMD after a commit");
  for (int word = 0; word < 4; word++)
    policy_expect_reg(env, env.reg_table_data[word], 32'hA5A5_0000 + word, $sformatf(
                      "TABLE_DATA%0d after a commit", word));
  batch_expect_entry(env, int'(TableClass), 303, 128'h2345, "a commit of one");

  // VALUES REFUSED BY THEIR CHECKS
  // A node quantum under one maximum packet plus overhead is refused by the
  // check of its unit, and no entry of the batch is written, those ahead of it
  // included. The WRED and port entries are answered by units that accept
  // every value, so their checks must not write either.
  table_ids = '{1, 2, 10, 3, 6, 1, 1, 0};
  indices = '{400, 21, 5, 31, 9, 402, 402, 0};
  entries = '{
      128'd2100,
      128'd9000,
      (128'd100 << 64) | (128'd50000 << 32) | 128'd1000,
      128'd15000,
      128'h1F0,
      128'd2300,
      128'd2400,
      128'h20_0000
  };
  batch_read_entries(env, table_ids, indices, before_entries);
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  batch_commit_expect(env, int'(tu_model_pkg::BatchRefused), 1, int'(TableBadValue),
                      "a short node quantum", result, position, code);
  $display("RESULT batch_errors_node_quantum result %0d entry %0d code %0d (target 1, 1, 3)",
           result, position, code);
  batch_expect_entries(env, table_ids, indices, before_entries, "a refused node quantum");

  // A class quantum out of range is staged and refused by the class check. The
  // second entry for class 402 replaces the first in its slot, so the bad
  // quantum is the seventh of seven entries.
  entries[1] = 128'd12000;
  entries[7] = 128'd63;
  table_ids[7] = int'(TableClass);
  indices[7] = 403;
  batch_read_entries(env, table_ids, indices, before_entries);
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  batch_commit_expect(env, int'(tu_model_pkg::BatchRefused), 6, int'(TableBadValue),
                      "a class quantum of 63", result, position, code);
  $display("RESULT batch_errors_class_quantum result %0d entry %0d code %0d (target 1, 6, 3)",
           result, position, code);
  batch_expect_entries(env, table_ids, indices, before_entries, "a refused class quantum");

  // The corrected batch is written whole, and a second entry for the same
  // table entry replaces the first.
  entries[7] = 128'd2500;
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  batch_commit_expect(env, int'(tu_model_pkg::BatchApplied), 0, 0, "the corrected batch", result,
                      position, code);
  batch_expect_entry(env, int'(TableClass), 400, 128'd2100, "the corrected batch");
  batch_expect_entry(env, int'(TableSubscriberNode), 21, 128'd12000, "the corrected batch");
  batch_expect_entry(env, int'(TableWred), 5, entries[2], "the corrected batch");
  batch_expect_entry(env, int'(TableGroupNode), 31, 128'd15000, "the corrected batch");
  batch_expect_entry(env, int'(TablePort), 9, 128'h1F0, "the corrected batch");
  batch_expect_entry(env, int'(TableClass), 402, 128'd2400, "two entries for one class");
  batch_expect_entry(env, int'(TableClass), 403, 128'd2500, "the corrected batch");

  // RATE LIMITS HELD BY A COMMIT
  // TICK and OVERHEAD set the limits that the checks used, so a write of either
  // is refused while a commit runs.
  env.batch_stage(int'(TableClass), 404, 128'd3000, result);
  env.reg_read(env.reg_overhead, status, slverr);
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_commit, slverr);
  if (slverr) env.error("commit of one entry refused");
  env.reg_write(env.register_value("TICK"), 32'd8, slverr);
  if (!slverr) env.error("TICK write during a commit completed without an error");
  env.reg_write(env.reg_overhead, 32'd0, slverr);
  if (!slverr) env.error("OVERHEAD write during a commit completed without an error");
  do
    env.reg_read(env.reg_batch_status, table_status, slverr);
  while ((table_status & env.batch_status_busy) != 0);
  env.model.stats.commit(int'(tu_model_pkg::BatchApplied), 0);
  policy_expect_reg(env, env.register_value("TICK"), 32'd64, "TICK after a refused write");
  policy_expect_reg(env, env.reg_overhead, status, "OVERHEAD after a refused write");
  batch_expect_entry(env, int'(TableClass), 404, 128'd3000, "a commit of one");

  // TRAFFIC STILL FLOWS
  env.set_control(1'b1, 1'b1);
  env.drain(20_000);
endtask

// Commits the staged entries and compares the result with the one the test
// expects from the specification and with the model's, then hands the
// outcome to the model.
task automatic batch_commit_expect(tu_env env, int expected_result, int expected_position,
                                   int expected_code, string what, output int result,
                                   output int position, output int code);
  bit [31:0] status;
  bit slverr;
  longint commit_cycle;
  result = TableCmdRefused;
  position = 0;
  code = 0;
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_commit, slverr);
  if (slverr) begin
    env.error($sformatf("commit of %s completed with an error", what));
    return;
  end
  commit_cycle = env.apb_done_cycle;
  env.batch_busy_last = env.apb_done_cycle;
  forever begin
    env.reg_read(env.reg_batch_status, status, slverr);
    if ((status & env.batch_status_busy) == 0) break;
    env.batch_busy_last = env.apb_done_cycle;
    if (env.cycle - commit_cycle > TableLimitCycles) begin
      env.error($sformatf("commit of %s never finished", what));
      return;
    end
  end
  env.batch_free_first = env.apb_done_cycle;
  env.model.stats.note_commit(commit_cycle, env.batch_free_first);
  result = env.batch_field(status, env.batch_status_result_mask, env.batch_status_result_shift);
  position = env.batch_field(status, env.batch_status_entry_mask, env.batch_status_entry_shift);
  code = env.batch_field(status, env.batch_status_code_mask, env.batch_status_code_shift);
  if ((status & env.batch_status_done) == 0 || result != expected_result ||
      position != expected_position || code != expected_code)
    env.error($sformatf(
              "commit of %s: BATCH_STATUS 0x%0h, result %0d entry %0d code %0d, expected %0d, %0d, %0d",
              what,
              status,
              result,
              position,
              code,
              expected_result,
              expected_position,
              expected_code
              ));
  env.batch_commit_judge(status, result, position, code);
  env.model.stats.commit(result, position);
endtask

task automatic batch_expect_status(tu_env env, int staged, string when);
  bit [31:0] status;
  bit slverr;
  env.reg_read(env.reg_batch_status, status, slverr);
  if (slverr || (status & env.batch_status_staged_mask) != 32'(staged) ||
      (status & env.batch_status_busy) != 0)
    env.error($sformatf(
              "BATCH_STATUS 0x%0h after %s, expected %0d staged and not busy", status, when, staged
              ));
endtask

// A BATCH_CMD write that must end with pslverr and leave BATCH_STATUS alone.
task automatic batch_expect_refused_cmd(tu_env env, bit [31:0] value, string what);
  bit [31:0] before_write;
  bit [31:0] after_write;
  bit slverr;
  env.reg_read(env.reg_batch_status, before_write, slverr);
  env.reg_write(env.reg_batch_cmd, value, slverr);
  if (!slverr) env.error($sformatf("%s completed without an error", what));
  env.reg_read(env.reg_batch_status, after_write, slverr);
  if (after_write != before_write)
    env.error($sformatf("BATCH_STATUS 0x%0h after %s, 0x%0h before", after_write, what, before_write
              ));
endtask

task automatic batch_read_entries(tu_env env, int table_ids[8], int indices[8],
                                  output bit [127:0] entries[8]);
  int result;
  foreach (table_ids[i]) begin
    env.table_read(table_ids[i], indices[i], entries[i], result);
    if (result != 0)
      env.error($sformatf(
                "read of table %0d entry %0d ended with %0d", table_ids[i], indices[i], result));
  end
endtask

task automatic batch_expect_entries(tu_env env, int table_ids[8], int indices[8],
                                    bit [127:0] expected[8], string when);
  foreach (table_ids[i]) batch_expect_entry(env, table_ids[i], indices[i], expected[i], when);
endtask

// Class entries are compared without the reciprocal that the block adds.
task automatic batch_expect_entry(tu_env env, int table_id, int index, bit [127:0] expected,
                                  string when);
  bit [127:0] entry;
  int result;
  env.table_read(table_id, index, entry, result);
  if (table_id == int'(TableClass)) begin
    entry[127:24] = '0;
    expected[127:24] = '0;
  end
  if (result != 0 || entry != expected)
    env.error($sformatf(
              "table %0d entry %0d reads 0x%0h after %s, expected 0x%0h",
              table_id,
              index,
              entry,
              when,
              expected
              ));
endtask
