// A 64 B class quantum under 9,216 B packets needs 144 rounds per packet,
// which must not cost the shaped subscriber its rate.
task automatic test_shape_empty_rounds(tu_env env);
  real rates[3] = '{20.0e9, 50.0e9, 100.0e9};
  shape_case_t cases[$];
  foreach (rates[i]) begin
    shape_case_t entry = shape_case(ShapeSubscriber, rates[i], 1500, ShapeLenJumbo, 300_000);
    entry.class_quantum = MinPacketBytes;
    cases.push_back(entry);
  end
  shape_start(env, 2_000_000);
  env.model.expect_drain = 1'b1;
  shape_run(env, cases, 1_500_000);
  shape_finish(env);
endtask
