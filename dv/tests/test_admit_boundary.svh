task automatic test_admit_boundary(tu_env env);
  localparam int QueueStatic = 64;  // port 1
  localparam int QueuePortA = 128;  // port 2
  localparam int QueuePortB = 129;
  localparam int QueueBuffer = 192;  // port 3
  localparam int QueueAlphaOne = 256;  // port 4
  localparam int QueueAlphaEighth = 257;
  localparam int QueueWredGreen = 320;  // port 5
  localparam int QueueWredYellow = 384;  // port 6
  localparam int QueueFill = 448;  // port 7
  localparam int StaticProfile = 1;
  localparam int AlphaOneProfile = 2;
  localparam int AlphaEighthProfile = 3;
  localparam int WredProfile = 1;
  localparam int PoliceMeter = 5;
  localparam longint FillDescriptors = longint'(NumDescriptors) - 17;  // held by the steps before the fill
  localparam longint HeldBytes = 77_811;  // held after the WRED steps

  env.set_cycle_limit(600_000);
  env.start();
  env.set_control(1'b1, 1'b0);

  // STATIC LIMIT AT 10,000 B
  env.set_table(ThresholdTable, StaticProfile, threshold_entry(10_000, 8, 1'b0));
  env.set_table(int'(TableQueueProfile), QueueStatic, profile_entry(StaticProfile, 0, 0, 1'b0));
  void'(env.post_expect(QueueStatic, 9000, 0, 0));
  void'(env.post_expect(QueueStatic, 1001, 0, 7));
  void'(env.post_expect(QueueStatic, 1000, 0, 0));
  void'(env.post_expect(QueueStatic, 1, 0, 7));
  env.wait_posted();

  // PORT LIMIT AT 20,000 B
  env.set_table(ThresholdTable, PortLimitIndex + 2, limit_entry(20_000));
  void'(env.post_expect(QueuePortA, 9216, 0, 0));
  void'(env.post_expect(QueuePortB, 9216, 1, 0));
  void'(env.post_expect(QueuePortA, 1569, 0, 6));
  void'(env.post_expect(QueuePortB, 1568, 0, 0));
  void'(env.post_expect(QueuePortA, 1, 2, 6));
  env.wait_posted();

  // BUFFER SIZE AT 40,000 B, WITH 30,000 B HELD
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(40_000));
  void'(env.post_expect(QueueBuffer, 9216, 0, 0));
  void'(env.post_expect(QueueBuffer, 785, 0, 5));
  void'(env.post_expect(QueueBuffer, 784, 0, 0));
  void'(env.post_expect(QueueBuffer, 1, 0, 5));
  env.wait_posted();

  // DYNAMIC LIMIT
  // Buffer 100,000 B with 40,000 B held. After three 9,216 B packets the queue
  // holds 27,648 B and the free buffer is 32,352 B.
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(100_000));
  env.set_table(ThresholdTable, AlphaOneProfile, threshold_entry(UnlimitedBytes, 8, 1'b1));
  env.set_table(ThresholdTable, AlphaEighthProfile, threshold_entry(UnlimitedBytes, 5, 1'b1));
  env.set_table(int'(TableQueueProfile), QueueAlphaOne, profile_entry(AlphaOneProfile, 0, 0, 1'b0));
  env.set_table(int'(TableQueueProfile), QueueAlphaEighth, profile_entry(
                AlphaEighthProfile, 0, 0, 1'b0));
  repeat (3) void'(env.post_expect(QueueAlphaOne, 9216, 0, 0));
  void'(env.post_expect(QueueAlphaOne, 4705, 0, 8));
  void'(env.post_expect(QueueAlphaOne, 4704, 0, 0));
  void'(env.post_expect(QueueAlphaOne, 1, 0, 8));

  // Alpha 1/8 with 27,648 B free allows 3,456 B.
  void'(env.post_expect(QueueAlphaEighth, 3457, 0, 8));
  void'(env.post_expect(QueueAlphaEighth, 3456, 0, 0));
  void'(env.post_expect(QueueAlphaEighth, 1, 0, 8));
  env.wait_posted();

  // WRED MINIMUM AND MAXIMUM
  // Weight 0 makes the average equal to the bytes held. Green drops above
  // 1,000 B, yellow at 1,001 B and above, red keeps the reset entry.
  env.set_table(WredTable, WredProfile * 4 + 0, wred_entry(1000, 5000, 0));
  env.set_table(WredTable, WredProfile * 4 + 1, wred_entry(100_000, 1001, 0));
  env.set_table(WredTable, WredProfile * 4 + WredWeightSlot, wred_weight_entry(0));
  env.set_table(int'(TableQueueProfile), QueueWredGreen, profile_entry(0, WredProfile, 0, 1'b0));
  env.set_table(int'(TableQueueProfile), QueueWredYellow, profile_entry(0, WredProfile, 0, 1'b0));
  void'(env.post_expect(QueueWredGreen, 1000, 0, 0));
  void'(env.post_expect(QueueWredGreen, 1, 0, 0));
  void'(env.post_expect(QueueWredGreen, 1, 0, 9));
  void'(env.post_expect(QueueWredGreen, 1, 2, 0));
  void'(env.post_expect(QueueWredYellow, 1000, 1, 0));
  void'(env.post_expect(QueueWredYellow, 1, 1, 0));
  void'(env.post_expect(QueueWredYellow, 1, 1, 9));
  env.wait_posted();

  // REASON ORDER
  // The static queue is over its limit. Its port is put over its limit and
  // the buffer made full, then each is lifted in turn.
  env.set_table(ThresholdTable, PortLimitIndex + 1, limit_entry(5000));
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(HeldBytes));
  void'(env.post_expect(QueueStatic, 1, 0, 5));
  void'(env.post_expect(QueueStatic, 0, 0, 1));
  env.wait_posted();
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(100_000));
  void'(env.post_expect(QueueStatic, 1, 0, 6));
  env.wait_posted();
  env.set_table(ThresholdTable, PortLimitIndex + 1, limit_entry(UnlimitedBytes));
  void'(env.post_expect(QueueStatic, 1, 0, 7));
  env.wait_posted();

  // Policing ahead of the buffer, a disabled queue ahead of policing
  env.set_table(MeterTable, PoliceMeter, meter_entry(
                meter_rate(1.0e9, 64), meter_rate(2.0e9, 64), 20_000, 20_000, 1'b1, 1'b1));
  env.set_table(int'(TableQueueProfile), QueueStatic, profile_entry(
                StaticProfile, 0, PoliceMeter, 1'b1));
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(HeldBytes));
  void'(env.post_expect(QueueStatic, 1, 2, 3));
  void'(env.post_expect(QueueStatic, 1, 0, 5));
  env.wait_posted();
  env.set_table(int'(TableQueueProfile), QueueStatic, '0);
  void'(env.post_expect(QueueStatic, 1, 2, 2));
  env.wait_posted();

  // Dynamic limit ahead of WRED: the green WRED queue moves to the alpha-one
  // profile with 500 B free.
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(HeldBytes + 500));
  env.set_table(int'(TableQueueProfile), QueueWredGreen, profile_entry(
                AlphaOneProfile, WredProfile, 0, 1'b0));
  void'(env.post_expect(QueueWredGreen, 1, 0, 8));
  env.wait_posted();

  // No descriptor ahead of the buffer
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(UnlimitedBytes));
  for (longint i = 0; i < FillDescriptors; i++) void'(env.post(QueueFill, 1, 0));
  env.wait_posted();
  env.wait_cycles(50);
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(HeldBytes + FillDescriptors));
  void'(env.post_expect(QueueFill, 1, 0, 4));
  void'(env.post_expect(QueueBuffer, 1, 0, 4));
  env.wait_posted();
  env.wait_cycles(50);
  if (env.discarded != 22)
    env.error($sformatf("%0d discards before the drain, expected 22", env.discarded));

  // DRAIN
  env.set_control(1'b1, 1'b1);
  env.drain(400_000);
  env.check_expected();
  $display("RESULT admit_boundary cases %0d", env.expected_reason.num());
endtask
