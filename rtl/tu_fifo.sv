// Synchronous first-in first-out buffer held in flops.
module tu_fifo #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,

    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  data_t storage_q[Depth];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = count_q != Full;
  assign pop_valid_o = count_q != '0;
  assign pop_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  if (Depth < 1) begin : gen_depth_check
    $error("tu_fifo needs a Depth of at least one");
  end

  logic [CountWidth-1:0] expected_count;
  logic [PointerWidth-1:0] pointer_distance;
  logic pointers_follow_count;

  assign expected_count = count_q + CountWidth'(push) - CountWidth'(pop);
  assign pointer_distance = (write_pointer_q >= read_pointer_q) ?
      write_pointer_q - read_pointer_q : PointerWidth'(Depth - 32'(read_pointer_q - write_pointer_q));
  assign pointers_follow_count = 32'(pointer_distance) == 32'(count_q) % Depth;

`ifdef FORMAL
  logic                  checked_q;  // one cycle out of reset, so the last count is known
  logic [CountWidth-1:0] expected_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      expected_count_q <= '0;
    end else begin
      checked_q <= 1'b1;
      expected_count_q <= expected_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      count_in_range : assert (count_q <= Full);
      pointers_in_range : assert (write_pointer_q <= LastSlot && read_pointer_q <= LastSlot);
      pointer_distance_matches : assert (pointers_follow_count);
      empty_flag : assert (pop_valid_o == (count_q != '0));
      full_flag : assert (push_ready_o == (count_q != Full));
      if (checked_q) begin
        count_tracks_handshakes : assert (count_q == expected_count_q);
      end
    end
  end
`else
  if (Depth + 1 != 2 ** CountWidth) begin : gen_count_check
    count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);
  end

  if (Depth != 2 ** PointerWidth) begin : gen_pointer_check
    pointers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_pointer_q <= LastSlot && read_pointer_q <= LastSlot);
  end

  pointer_distance_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointers_follow_count);

  empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_q != '0));

  full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (count_q != Full));

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == Full |-> !push);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == '0 |-> !pop);

  count_tracks_handshakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_q == $past(
      expected_count
  ));

  pop_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i |=> pop_valid_o && pop_data_o == $past(
      pop_data_o
  ));

  push_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_ready_o && !push_valid_i |=> push_ready_o);

  // The model keeps every accepted entry, so the popped value and the stored entries are
  // checked against it.
  data_t model_q[$];
  logic storage_matches;

  always_comb begin
    storage_matches = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (i < model_q.size() && storage_q[(32'(read_pointer_q)+i)%Depth] != model_q[i]) begin
        storage_matches = 1'b0;
      end
    end
  end

  storage_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) storage_matches);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else begin
      if (pop) begin
        data_order : assert (model_q.size() != 0 && pop_data_o == model_q[0]);
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(push_data_i);
      end
    end
  end
`endif
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
