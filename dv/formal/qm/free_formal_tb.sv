// Proof harness of the free-pointer list alone: pops and pushes from a free owner set.
module free_formal_tb
  import tu_pkg::*;
#(
    parameter int unsigned NumDescriptors = TuFormalCfg.NumDescriptors
) (
    input logic clk_i,

    // free choices of the environment
    input logic     pop_go,
    input logic     push_go,
    input pointer_t push_choice
);

  localparam int unsigned AddrWidth = width_of(NumDescriptors);
  localparam int unsigned TallyWidth = $clog2(NumDescriptors + 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [TallyWidth-1:0] tally_t;

  // RESET AND PHASE
  logic [1:0] reset_count_q = '0;
  logic rst_n;
  logic phase_q;

  assign rst_n = reset_count_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  // DUT
  logic     push_valid;
  logic     pop_valid;
  pointer_t pop_pointer;
  logic     pop_ready;

  tu_qm_free #(
      .NumDescriptors(NumDescriptors)
  ) u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase_q),
      .push_valid_i  (push_valid),
      .push_pointer_i(push_choice),
      .pop_valid_i   (pop_valid),
      .pop_pointer_o (pop_pointer),
      .pop_ready_o   (pop_ready)
  );

  // OWNERS
  // A pop hands its pointer to an owner in phase 1, as an enqueue does, and an owner gives
  // any pointer it holds back in phase 0, as a send does.
  logic [NumDescriptors-1:0] owned_q;

  assign pop_valid = rst_n && phase_q && pop_go && pop_ready;
  assign push_valid = rst_n && !phase_q && push_go && 32'(push_choice) < NumDescriptors &&
      owned_q[addr_t'(push_choice)];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (pop_valid) begin
        owned_q[addr_t'(pop_pointer)] <= 1'b1;
      end
      if (push_valid) begin
        owned_q[addr_t'(push_choice)] <= 1'b0;
      end
    end
  end

  // Every pointer is held by the list or by an owner, never both and never neither.
  logic   pop_unowned;
  logic   held_once;
  tally_t owned_count;

  always_comb begin
    owned_count = '0;
    for (int d = 0; d < NumDescriptors; d++) begin
      owned_count = owned_count + tally_t'(owned_q[d]);
    end
  end

  assign pop_unowned = 32'(pop_pointer) < NumDescriptors && !owned_q[addr_t'(pop_pointer)];
  assign held_once = u_free.gen_free_set.free_set == ~owned_q &&
      32'(u_free.free_total) + 32'(owned_count) == NumDescriptors;

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (pop_valid) begin
        pop_pointer_unowned : assert (pop_unowned);
      end
      pointers_held_once : assert (held_once);
    end
  end

endmodule
