// Proof harness of the FIFO cell against a reference queue of the same depth.
module fifo_formal_tb #(
    parameter int unsigned Depth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic       pop_ready_i
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [3:0] data_t;
  typedef logic [PointerWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t Full = count_t'(Depth);

  // DUT
  logic   push_ready;
  logic   pop_valid;
  data_t  pop_data;
  count_t count;

  tu_fifo #(
      .Depth (Depth),
      .data_t(data_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // RESET FIRST
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE QUEUE
  data_t  model_q       [Depth];
  slot_t  model_head_q;
  count_t model_count_q;
  logic   push;
  logic   pop;
  slot_t  model_tail;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;
  assign model_tail = slot_t'((32'(model_head_q) + 32'(model_count_q)) % Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (pop) begin
        model_head_q <= slot_t'((32'(model_head_q) + 1) % Depth);
      end
      model_count_q <= model_count_q + count_t'(push) - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      model_q[model_tail] <= push_data_i;
    end
  end

  // Storage of the cell against the reference, entry by entry from the head.
  logic storage_matches;

  always_comb begin
    storage_matches = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (count_t'(i) < model_count_q &&
          u_fifo.storage_q[(32'(u_fifo.read_pointer_q) + i) % Depth] !=
          model_q[(32'(model_head_q) + i) % Depth]) begin
        storage_matches = 1'b0;
      end
    end
  end

  // HANDSHAKE HISTORY
  logic  stalled_q;  // pop_valid without pop_ready in the last cycle
  data_t stalled_data_q;
  logic  idle_ready_q;  // push_ready without push_valid in the last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      idle_ready_q <= 1'b0;
    end else begin
      stalled_q <= pop_valid && !pop_ready_i;
      idle_ready_q <= push_ready && !push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_data_q <= pop_data;
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (pop) begin
        pop_in_order : assert (pop_data == model_q[model_head_q]);
      end
      count_matches : assert (count == model_count_q);
      empty_flag : assert (pop_valid == (model_count_q != '0));
      full_flag : assert (push_ready == (model_count_q != Full));
      if (stalled_q) begin
        pop_valid_held : assert (pop_valid && pop_data == stalled_data_q);
      end
      if (idle_ready_q) begin
        push_ready_held : assert (push_ready);
      end
      storage_in_order : assert (storage_matches);
      model_in_range : assert (model_count_q <= Full && 32'(model_head_q) < Depth);
    end
  end

endmodule
