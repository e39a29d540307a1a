// Random descriptor for one of the admission groups of admit_random. Group 0
// fills the buffer, and one beat in a hundred is malformed.
function automatic bit [127:0] admit_random_beat(tu_env env, bit fill_buffer);
  localparam int GroupQueues = 8;
  localparam int GroupStride = 64;  // one group per port under the reset tree map
  localparam int DisabledQueue = 448;
  int pick = env.rand_range(0, 99);
  int group;
  int queue_id;
  int length = env.packet_length(LenMix);
  int precedence = env.rand_range(0, 3);

  if (pick == 0) begin
    case (env.rand_range(
        0, 2
    ))
      0: length = 0;
      1: length = env.rand_range(MaxPacketBytes + 1, 65_535);
      default: return env.make_beat(env.rand_range(NumQueues, 65_535), length, precedence);
    endcase
  end
  if (pick == 1) return env.make_beat(DisabledQueue, length, precedence);
  group = fill_buffer && pick < 40 ? 0 : env.rand_range(1, 6);
  queue_id = group * GroupStride + env.rand_range(0, GroupQueues - 1);
  return env.make_beat(queue_id, length, precedence);
endfunction

task automatic test_admit_random(tu_env env);
  localparam int MixBeats = 16_000;
  localparam int FillPort = 8;
  localparam int FillQueue = FillPort * 64;
  localparam int SlowDrain = 4;  // bytes per cycle on the mixed ports
  localparam longint BufferBytes = 400_000;
  localparam int StaticProfile = 1;
  localparam int DynamicProfile = 2;
  localparam int WredProfile = 1;
  localparam int AwareMeter = 1;
  localparam int BlindPoliceMeter = 2;
  localparam int BlindMarkMeter = 3;
  longint slow_rate = meter_rate(1.0e6, 64);
  longint fast_rate = meter_rate(100.0e9, 64);
  int fired = 0;

  env.set_cycle_limit(1_500_000);
  for (int p = 0; p < 8; p++) begin
    env.set_drain(p, SlowDrain, 1);
    env.set_pool(p, 12_000);
  end
  env.set_pool(FillPort, 0);
  env.set_drain(FillPort, 64, 1);
  env.start();

  // THRESHOLDS, WRED AND METERS
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(BufferBytes));
  env.set_table(ThresholdTable, PortLimitIndex + 5, limit_entry(24_000));
  env.set_table(ThresholdTable, StaticProfile, threshold_entry(6000, 8, 1'b0));
  env.set_table(ThresholdTable, DynamicProfile, threshold_entry(UnlimitedBytes, 5, 1'b1));
  env.set_table(WredTable, WredProfile * 4 + 0, wred_entry(3000, 12_000, 9000));
  env.set_table(WredTable, WredProfile * 4 + 1, wred_entry(1500, 6000, 4500));
  env.set_table(WredTable, WredProfile * 4 + 2, wred_entry(0, 3000, 3000));
  env.set_table(WredTable, WredProfile * 4 + WredWeightSlot, wred_weight_entry(2));
  env.set_table(MeterTable, AwareMeter, meter_entry(
                fast_rate, fast_rate, 1_048_576, 1_048_576, 1'b1, 1'b1));
  env.set_table(MeterTable, BlindPoliceMeter, meter_entry(
                slow_rate, 2 * slow_rate, 100_000, 200_000, 1'b0, 1'b1));
  env.set_table(MeterTable, BlindMarkMeter, meter_entry(
                slow_rate, 2 * slow_rate, 30_000, 60_000, 1'b0, 1'b0));
  env.set_table(int'(TableQueueProfile), 448, '0);
  for (int q = 0; q < 8; q++) begin
    env.set_table(int'(TableQueueProfile), 64 + q, profile_entry(StaticProfile, 0, 0, 1'b0));
    env.set_table(int'(TableQueueProfile), 128 + q, profile_entry(DynamicProfile, 0, 0, 1'b0));
    env.set_table(int'(TableQueueProfile), 192 + q, profile_entry(0, WredProfile, 0, 1'b0));
    env.set_table(int'(TableQueueProfile), 256 + q, profile_entry(0, WredProfile, AwareMeter, 1'b1
                  ));
    env.set_table(int'(TableQueueProfile), 320 + q, profile_entry(0, 0, BlindPoliceMeter, 1'b1));
    env.set_table(int'(TableQueueProfile), 384 + q, profile_entry(
                  StaticProfile, 0, BlindMarkMeter, 1'b1));
  end

  // PER-QUEUE LIMITS, THEN THE BUFFER FILLING
  for (int i = 0; i < 2 * MixBeats; i++) begin
    env.post_raw(admit_random_beat(env, i >= MixBeats));
    env.wait_cycles(env.rand_range(1, 5));
  end

  // EVERY DESCRIPTOR IN USE
  // One-byte packets to a port without credit hold the descriptors while the
  // mix goes on.
  for (int i = 0; i < NumDescriptors; i++) begin
    void'(env.post(FillQueue + i % 8, 1, 0));
    if (i % 8 == 0) env.post_raw(admit_random_beat(env, 1'b0));
    if (i % 64 == 0) env.wait_posted();
  end
  for (int i = 0; i < MixBeats / 4; i++) begin
    env.post_raw(admit_random_beat(env, 1'b0));
    env.wait_cycles(env.rand_range(1, 5));
  end

  // RELEASE AND DRAIN
  env.credit_return(FillPort, 1_048_576);
  for (int i = 0; i < MixBeats / 4; i++) begin
    env.post_raw(admit_random_beat(env, 1'b0));
    env.wait_cycles(env.rand_range(1, 5));
  end
  env.wait_posted();
  env.drain(600_000);

  // NOTHING LEFT COUNTED
  // With every queue empty and back on the reset profile, a buffer and port
  // limit of one maximum packet must admit one maximum packet on each queue.
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(longint'(MaxPacketBytes)));
  for (int p = 0; p <= FillPort; p++) begin
    env.set_table(ThresholdTable, PortLimitIndex + p, limit_entry(longint'(MaxPacketBytes)));
    for (int q = 0; q < 8; q++) begin
      env.set_table(int'(TableQueueProfile), p * 64 + q, profile_entry(0, 0, 0, 1'b0));
      void'(env.post_expect(p * 64 + q, MaxPacketBytes, 0, 0));
      env.wait_posted();
      env.drain(20_000);
    end
  end
  env.check_expected();

  for (int r = 1; r <= 9; r++) begin
    $display("RESULT admit_random reason_%0d %0d drops", r, env.model.reason_count[r]);
    if (env.model.reason_count[r] != 0) fired++;
  end
  $display("RESULT admit_random reasons_fired %0d of 9", fired);
  if (fired != 9) env.error($sformatf("only %0d of the 9 drop reasons fired", fired));
endtask
