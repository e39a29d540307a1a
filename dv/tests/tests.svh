`include "test_smoke.svh"
`include "test_random.svh"
`include "test_throughput.svh"
`include "test_drops.svh"
`include "test_one_queue_line_rate.svh"
`include "test_credit.svh"
`include "test_pause_burst.svh"
`include "test_reset_mid_traffic.svh"
`include "test_first_cycle.svh"
`include "test_drr_class.svh"
`include "test_drr_node.svh"
`include "test_strict_wait.svh"
`include "test_jumbo_small_quantum.svh"
`include "test_empty_at_visit.svh"
`include "test_config_regs.svh"
`include "test_config_midtraffic.svh"
`include "test_tree_map.svh"

task automatic run_test(string name, tu_env env);
  case (name)
    "smoke": test_smoke(env);
    "random": test_random(env);
    "throughput": test_throughput(env);
    "drops": test_drops(env);
    "one_queue_line_rate": test_one_queue_line_rate(env);
    "credit": test_credit(env);
    "pause_burst": test_pause_burst(env);
    "reset_mid_traffic": test_reset_mid_traffic(env);
    "first_cycle": test_first_cycle(env);
    "drr_class": test_drr_class(env);
    "drr_node": test_drr_node(env);
    "strict_wait": test_strict_wait(env);
    "jumbo_small_quantum": test_jumbo_small_quantum(env);
    "empty_at_visit": test_empty_at_visit(env);
    "config_regs": test_config_regs(env);
    "config_midtraffic": test_config_midtraffic(env);
    "tree_map": test_tree_map(env);
    default: env.error($sformatf("no test named %s", name));
  endcase
endtask
