// Table 11 through the table window: open reset entries, read-back, the
// buckets capped at new bursts, refused values, the open setting written
// back and a bad index.
task automatic test_shape_table(tu_env env);
  localparam int Subscriber = 5;
  localparam int BucketBits = 22;
  localparam int CirBucketBit = 76;
  localparam int PirBucketBit = 98;
  localparam int PirWaitBit = 120;
  localparam int ExcessBit = 121;
  int entries[4] = '{0, 4095, 4096, 4623};
  bit [127:0] data;
  bit [127:0] written;
  bit [127:0] kept;
  bit [127:0] expected;
  bit [31:0] tick;
  bit slverr;
  int result;

  env.set_cycle_limit(200_000);
  env.start();

  // RESET VALUES
  env.reg_read(env.register_value("TICK"), tick, slverr);
  if (slverr || tick != 64) env.error($sformatf("TICK reads %0d after reset, expected 64", tick));
  expected = shape_fields(12'd0, 5'd0, 12'd0, 5'd0, 1 << 20, 1 << 20);
  expected[CirBucketBit+:BucketBits] = BucketBits'(1 << 20);
  expected[PirBucketBit+:BucketBits] = BucketBits'(1 << 20);
  foreach (entries[i]) begin
    env.table_read(int'(TableShaper), entries[i], data, result);
    if (result != 0 || data != expected)
      env.error($sformatf("shaper entry %0d reads %h with result %0d, expected %h", entries[i],
                          data, result, expected));
  end
  if (env.shaper_rate_field(100.0e9) != {5'd23, 12'd4000})
    env.error($sformatf("100 Gb/s encodes as %h", env.shaper_rate_field(100.0e9)));

  // WRITE AND READ BACK
  // The read-only fields are written with ones and must be ignored. Both
  // buckets were full, so they read as the new bursts.
  written = env.shaper_entry(1.0e9, 2.0e9, 3000, 6000);
  written[127:76] = '1;
  env.table_write(int'(TableShaper), Subscriber, written, result);
  if (result != 0) env.error($sformatf("shaper write ended with %0d", result));
  env.table_read(int'(TableShaper), Subscriber, data, result);
  expected = env.shaper_entry(1.0e9, 2.0e9, 3000, 6000);
  expected[CirBucketBit+:BucketBits] = BucketBits'(3000);
  expected[PirBucketBit+:BucketBits] = BucketBits'(6000);
  if (result != 0 || data != expected)
    env.error($sformatf("shaper entry reads %h, expected %h", data, expected));

  // REFUSED VALUES
  kept = data;
  shape_refused(env, Subscriber, shape_fields(12'd1000, 5'd20, 12'd2048, 5'd20, 1500, 1500),
                "a mantissa without bit 11");
  shape_refused(env, Subscriber,
                shape_fields(12'd2048, 5'd3, 12'd2048, 5'd20, 1500, 1500),
                "a CIR under 64 kb/s");
  shape_refused(env, Subscriber,
                shape_fields(12'd2048, 5'd20, 12'd4095, 5'd23, 1500, 1500),
                "a PIR over 100 Gb/s");
  shape_refused(env, Subscriber, shape_fields(12'd0, 5'd1, 12'd2048, 5'd20, 1500, 1500),
                "a zero CIR mantissa with exponent 1");
  shape_refused(env, Subscriber, shape_fields(12'd2048, 5'd20, 12'd4095, 5'd0, 1500, 1500),
                "a PIR mantissa of 4,095 with exponent 0");
  shape_refused(env, Subscriber, env.shaper_entry(1.0e9, 1.0e9, 1499, 1500), "a CBS of 1,499 B");
  shape_refused(env, Subscriber, env.shaper_entry(1.0e9, 1.0e9, 1500, (1 << 20) + 1),
                "a PBS of 1,048,577 B");
  env.table_read(int'(TableShaper), Subscriber, data, result);
  if (data[75:0] != kept[75:0])
    env.error($sformatf("refused writes changed the entry to %h from %h", data, kept));

  // LIMITS OF THE RANGE, THEN OPEN AGAIN
  // An open bucket holds its burst, so both read back as the bursts written.
  foreach (entries[i]) begin
    env.shaper_write(entries[i], 64.0e3, 100.0e9, 1500, 1 << 20, result);
    if (result != 0)
      env.error($sformatf("entry %0d at 64 kb/s and 100 Gb/s ended with %0d", entries[i], result));
    env.shaper_write(entries[i], 0.0, 0.0, 2000, 3000, result);
    if (result != 0)
      env.error($sformatf("open write to entry %0d ended with %0d", entries[i], result));
    env.table_read(int'(TableShaper), entries[i], data, result);
    expected = shape_fields(12'd0, 5'd0, 12'd0, 5'd0, 2000, 3000);
    expected[CirBucketBit+:BucketBits] = BucketBits'(2000);
    expected[PirBucketBit+:BucketBits] = BucketBits'(3000);
    if (result != 0 || data != expected)
      env.error($sformatf("open entry %0d reads %h, expected %h", entries[i], data, expected));
    shape_open(env, entries[i]);
  end

  // BAD INDEX
  env.table_write(int'(TableShaper), 4624, env.shaper_entry(1.0e9, 1.0e9, 1500, 1500), result);
  // A bad index may end in pslverr or in result 1, as for the other tables.
  if (result != 1 && result != TableCmdRefused)
    env.error($sformatf("a write to entry 4,624 ended with %0d, expected 1", result));
  env.table_read(int'(TableShaper), Subscriber, data, result);
  if (data[PirWaitBit] || data[ExcessBit])
    env.error($sformatf("idle subscriber shows flags %b", data[ExcessBit-:2]));
  shape_open(env, Subscriber);
endtask

// Writable fields of a table 11 entry, at the positions of the specification.
function automatic bit [127:0] shape_fields(bit [11:0] cir_mantissa, bit [4:0] cir_exponent,
                                            bit [11:0] pir_mantissa, bit [4:0] pir_exponent,
                                            bit [20:0] cbs, bit [20:0] pbs);
  return {52'b0, pbs, cbs, pir_exponent, pir_mantissa, cir_exponent, cir_mantissa};
endfunction

task automatic shape_refused(tu_env env, int index, bit [127:0] data, string what);
  int result;
  env.table_write(int'(TableShaper), index, data, result);
  if (result != 3) env.error($sformatf("a write with %s ended with %0d, expected 3", what, result));
endtask
