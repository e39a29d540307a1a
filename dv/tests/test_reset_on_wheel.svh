// Reset in mid-traffic while shaped subscribers wait on the wheel. Subscribers
// 0 to 31 at 20 Mb/s and subscriber 32 at 1 Mb/s behind a 9,216 B packet are
// spent by random traffic when the reset comes. After it every shaper entry
// must read back open with full buckets, every one of those subscribers must
// send again, and a shaper written afresh must start from its burst with no
// trace of the wait it had before.
localparam int WheelSubscribers = 32;  // subscribers 0 to 31 on ports 0 to 3
localparam int WheelParked = 32;  // group 4 on port 4
localparam int WheelTrafficSubscribers = 40;

// Table 11 entry of a node after reset: open rates, 1 MB bursts and buckets,
// no wait flag.
function automatic bit [127:0] wheel_reset_entry();
  localparam int Burst = tu_model_pkg::OpenBurstBytes;
  bit [127:0] entry = '0;
  entry[tu_model_pkg::ShaperCbsBit+:tu_model_pkg::ShaperBurstBits] = 21'(Burst);
  entry[tu_model_pkg::ShaperPbsBit+:tu_model_pkg::ShaperBurstBits] = 21'(Burst);
  entry[97:76] = 22'(Burst);  // CIR bucket
  entry[119:98] = 22'(Burst);  // PIR bucket
  return entry;
endfunction

task automatic test_reset_on_wheel(tu_env env);
  localparam real ShapedRate = 20.0e6;
  localparam real ParkedRate = 1.0e6;
  localparam real AfterRate = 100.0e6;
  localparam int Burst = 1500;
  localparam int TrafficCycles = 20_000;
  // The last packet of the burst leaves the bucket 12 B short, which refills
  // in 384 cycles at 100 Mb/s, so a longer gap would count the next packet.
  localparam longint GapCycles = 200;
  localparam int MinWaiting = 8;
  int parked_node = env.model.shaper.subscriber_node(WheelParked);
  shape_feed_q_t feed = '{shape_feed_of(8 * WheelParked, ShapeLen64, AfterRate)};
  bit [127:0] entry;
  int result;
  int waiting = 0;
  int silent = 0;
  int wrong_entries = 0;
  int expected_burst;
  int burst_count;

  shape_start(env, 1_500_000);
  env.model.expect_drain = 1'b1;
  env.gap_percent = 10;
  expected_burst = (Burst + MinPacketBytes + int'(env.model.overhead) - 1) /
      (MinPacketBytes + int'(env.model.overhead));

  // SUBSCRIBERS ON THE WHEEL
  for (int s = 0; s < WheelSubscribers; s++)
    shape_set(env, env.model.shaper.subscriber_node(s), tu_model_pkg::OpenRateBps, ShapedRate,
              tu_model_pkg::OpenBurstBytes, Burst);
  shape_set(env, parked_node, tu_model_pkg::OpenRateBps, ParkedRate,
            tu_model_pkg::OpenBurstBytes, Burst);
  void'(env.post(8 * WheelParked, MaxPacketBytes));
  void'(env.post(8 * WheelParked, MinPacketBytes));
  env.wait_posted();
  env.traffic(1, 4, 0, 8 * WheelTrafficSubscribers - 1, LenMix);
  env.wait_cycles(TrafficCycles);
  for (int s = 0; s < WheelSubscribers; s++)
    if (env.model.shaper.surely_waiting(env.model.shaper.subscriber_node(s), env.cycle)) waiting++;
  env.table_read(int'(TableShaper), parked_node, entry, result);
  $display("RESULT reset_on_wheel_waiting %0d of %0d subscribers on the wheel, parked flag %0d",
           waiting, WheelSubscribers, entry[120]);
  if (waiting < MinWaiting)
    env.error($sformatf("only %0d subscribers wait on the wheel at the reset", waiting));
  if (result != 0 || !entry[120]) env.error("the parked subscriber does not read as waiting");

  // RESET UNDER TRAFFIC
  env.reset(20);
  env.wait_ready();

  // ENTRIES BACK AT RESET
  for (int s = 0; s <= WheelParked; s++) begin
    env.table_read(int'(TableShaper), env.model.shaper.subscriber_node(s), entry, result);
    if (result != 0 || entry != wheel_reset_entry()) begin
      wrong_entries++;
      if (wrong_entries <= 4)
        $display("subscriber %0d reads %h after the reset (result %0d)", s, entry, result);
    end
  end
  $display("RESULT reset_on_wheel_entries %0d of %0d entries not at their reset value (target 0)",
           wrong_entries, WheelParked + 1);
  if (wrong_entries != 0)
    env.error($sformatf("%0d shaper entries not at their reset value", wrong_entries));

  // EVERY SUBSCRIBER SENDS AGAIN
  env.wait_cycles(TrafficCycles);
  for (int s = 0; s <= WheelParked; s++)
    if (env.model.shaper.sent_packets[env.model.shaper.subscriber_node(s)] == 0) silent++;
  $display("RESULT reset_on_wheel_silent %0d of %0d subscribers sent nothing after the reset",
           silent, WheelParked + 1);
  if (silent != 0) env.error($sformatf("%0d subscribers sent nothing after the reset", silent));
  env.traffic_stop();
  env.drain(200_000);

  // FRESH SHAPER ON THE PARKED SUBSCRIBER
  shape_set(env, parked_node, tu_model_pkg::OpenRateBps, AfterRate,
            tu_model_pkg::OpenBurstBytes, Burst);
  env.model.shaper.measure_node(parked_node, env.cycle, 1);
  shape_burst(env, 8 * WheelParked, expected_burst + 2, parked_node, GapCycles, burst_count);
  $display("RESULT reset_on_wheel_burst %0d packets (target %0d)", burst_count, expected_burst);
  if (burst_count != expected_burst)
    env.error($sformatf("burst of %0d packets after the reset, expected %0d", burst_count,
                        expected_burst));
  shape_measure(env, feed, parked_node, 150_000, 600_000);
  void'(shape_judge(env, "reset_on_wheel_100Mbps", parked_node, AfterRate));

  shape_open(env, parked_node);
  shape_finish(env);
endtask
