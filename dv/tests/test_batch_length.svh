// Busy time of a commit against the bound of the interface specification, with
// and without traffic, and a repeated shaper stage that must leave the buckets
// of the earlier entry alone.
localparam int BatchLengthBase = 40;  // cycles of a commit besides its entries
localparam int BatchLengthEntry = 48;  // check and write of one entry
localparam int BatchLengthShaper = 104;  // extra for the write of a shaper entry
localparam bit [31:0] BatchUnwrittenMask = 32'h00FF_0000;

function automatic longint batch_length_bound(int entries, int shapers);
  return longint'(BatchLengthBase) + longint'(BatchLengthEntry) * longint'(entries) +
      longint'(BatchLengthShaper) * longint'(shapers);
endfunction

// The last BATCH_STATUS read that showed busy must fall inside the bound.
task automatic batch_length_commit(tu_env env, int entries, int shapers, string what);
  int result;
  int position;
  int code;
  bit slverr;
  bit [31:0] status;
  longint commit_cycle;
  longint bound = batch_length_bound(entries, shapers);

  env.batch_commit(result, position, code, slverr);
  commit_cycle = env.model.stats.commit_span.first;
  $display(
      "RESULT batch_length_%s %0d cycles busy at the last read, %0d to the first free read (bound %0d)",
      what, env.batch_busy_last - commit_cycle, env.batch_free_first - commit_cycle, bound);
  if (slverr || result != 0)
    env.error($sformatf(
              "%s: pslverr %0d result %0d entry %0d code %0d", what, slverr, result, position, code
              ));
  if (env.batch_busy_last - commit_cycle >= bound)
    env.error($sformatf(
              "%s: BATCH_STATUS busy %0d cycles after the commit, bound %0d",
              what,
              env.batch_busy_last - commit_cycle,
              bound
              ));
  env.reg_read(env.reg_batch_status, status, slverr);
  if ((status & BatchUnwrittenMask) != 0)
    env.error($sformatf("%s: BATCH_STATUS 0x%0h names entries not written", what, status));
endtask

task automatic test_batch_length(tu_env env);
  localparam int ShapedSubscriber = 16;
  bit [127:0] entry;
  bit [31:0] status;
  bit slverr;
  int result;
  longint pir_bucket;

  env.set_cycle_limit(400_000);
  env.start();

  // EIGHT SHAPER ENTRIES, IDLE
  for (int i = 0; i < 8; i++) begin
    env.batch_stage(int'(TableShaper), 100 + i, env.shaper_entry(1.0e9, 2.0e9, 4000, 8000), result);
    if (result != 0) env.error($sformatf("shaper stage %0d ended with %0d", i, result));
  end
  batch_length_commit(env, 8, 8, "shapers_idle");

  // EIGHT MIXED ENTRIES UNDER LOAD
  for (int q = 0; q < 64; q++) void'(env.post(q * 8 % 2048, 64 + q * 23 % 1400));
  env.batch_stage(int'(TableClass), 8, 128'd3000, result);
  env.batch_stage(int'(TableSubscriberNode), 300, 128'd20000, result);
  env.batch_stage(int'(TableGroupNode), 300, 128'd20000, result);
  env.batch_stage(int'(TablePort), 12, 128'h1FF, result);
  env.batch_stage(int'(TableQueueProfile), 5000, 128'h20_0000, result);
  env.batch_stage(int'(TableThreshold), 3, 128'h3FFF_FFFF, result);
  env.batch_stage(int'(TableWred), 9, 128'h3FFF_FFFF_3FFF_FFFF, result);
  env.batch_stage(int'(TableShaper), 200, env.shaper_entry(1.0e9, 2.0e9, 4000, 8000), result);
  batch_length_commit(env, 8, 1, "mixed_load");
  env.wait_posted();

  // EIGHT SHAPER ENTRIES UNDER LOAD
  for (int q = 0; q < 64; q++) void'(env.post(q * 8 % 2048, 64 + q * 41 % 1400));
  for (int i = 0; i < 8; i++) begin
    env.batch_stage(int'(TableShaper), 300 + i, env.shaper_entry(1.0e9, 2.0e9, 4000, 8000), result);
  end
  batch_length_commit(env, 8, 8, "shapers_load");
  env.wait_posted();

  // REPEATED SHAPER STAGE
  // A PBS of 1,500 B staged first would cap the idle subscriber's full PIR bucket
  // if it were written. The second stage replaces it, so the bucket stays near 1 MB.
  env.batch_stage(int'(TableShaper), ShapedSubscriber, env.shaper_entry(1.0e9, 2.0e9, 1500, 1500),
                  result);
  env.batch_stage(int'(TableShaper), ShapedSubscriber, env.shaper_entry(
                  1.0e9, 2.0e9, 1500, 1_048_576), result);
  env.reg_read(env.reg_batch_status, status, slverr);
  if (slverr || (status & env.batch_status_staged_mask) != 1)
    env.error($sformatf("BATCH_STATUS 0x%0h after a repeated stage, expected one entry", status));
  batch_length_commit(env, 1, 1, "repeated_stage");
  env.table_read(int'(TableShaper), ShapedSubscriber, entry, result);
  pir_bucket = longint'($signed(entry[119:98]));
  $display("RESULT batch_length_repeated_pir_bucket %0d B (target above 1,000,000)", pir_bucket);
  if (result != 0 || pir_bucket <= 1_000_000 || entry[75:55] != 21'd1_048_576)
    env.error($sformatf(
              "shaper entry 0x%0h after a repeated stage, PIR bucket %0d B", entry, pir_bucket));

  env.drain(100_000);
endtask
