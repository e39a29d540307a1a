// Window of departures that holds the given number of mean packets at the
// rate, and at least 500,000 cycles. A late departure adds its lateness times
// the rate to the bytes of the window, and returns here can be a few thousand
// cycles late while many nodes share the wheel.
function automatic longint shape_window(tu_env env, real bps, int lengths, int packets);
  real packet_cycles = shape_mean_charge(env, lengths) / tu_model_pkg::bytes_per_cycle(bps);
  longint cycles = longint'(real'(packets) * packet_cycles);
  return cycles < 500_000 ? 500_000 : cycles;
endfunction

function automatic shape_case_t shape_range_case(tu_env env, int level, real bps, int burst,
                                                 int lengths, int packets);
  return shape_case(level, bps, burst, lengths, shape_window(env, bps, lengths, packets));
endfunction

// Every level, length kind and burst at each decade from 100 Mb/s to
// 100 Gb/s, at the given TICK.
task automatic shape_range_fast(tu_env env, int tick);
  real rates[4] = '{100.0e6, 1.0e9, 10.0e9, 100.0e9};
  int bursts[2] = '{1500, 1 << 20};
  shape_case_t cases[$];
  bit slverr;
  foreach (rates[r]) begin
    foreach (bursts[b]) begin
      for (int level = ShapeSubscriber; level <= ShapePort; level++) begin
        for (int lengths = ShapeLen64; lengths <= ShapeLenMixed; lengths++)
          cases.push_back(shape_range_case(env, level, rates[r], bursts[b], lengths, 8));
      end
    end
  end
  shape_start(env, 30_000_000);
  env.model.expect_drain = 1'b1;
  env.reg_write(env.register_value("TICK"), 32'(tick), slverr);
  if (slverr) env.error("TICK write refused");
  shape_run(env, cases, 25_000_000);
  shape_finish(env);
endtask

task automatic test_shape_range_fast(tu_env env);
  shape_range_fast(env, 64);
endtask

// The same at the shortest tick, which the specification names for high rates
// with small bursts.
task automatic test_shape_range_fast_short_tick(tu_env env);
  shape_range_fast(env, ShapeShortTick);
endtask

// The decades from 64 kb/s to 10 Mb/s: every level and both bursts with 64 B
// packets, and a subscriber at 10 Mb/s with 9,216 B and with mixed packets.
task automatic test_shape_range_slow(tu_env env);
  real rates[3] = '{64.0e3, 1.0e6, 10.0e6};
  int bursts[2] = '{1500, 1 << 20};
  shape_case_t cases[$];
  foreach (rates[r]) begin
    foreach (bursts[b]) begin
      for (int level = ShapeSubscriber; level <= ShapePort; level++)
        cases.push_back(shape_range_case(env, level, rates[r], bursts[b], ShapeLen64,
                                         r == 0 ? 2 : 8));
    end
  end
  cases.push_back(shape_range_case(env, ShapeSubscriber, 10.0e6, 1500, ShapeLenJumbo, 3));
  cases.push_back(shape_range_case(env, ShapeSubscriber, 10.0e6, 1500, ShapeLenMixed, 4));
  shape_start(env, 40_000_000);
  env.model.expect_drain = 1'b1;
  shape_run(env, cases, 35_000_000);
  shape_finish(env);
endtask
