// Free-pointer list of the queue manager.
module tu_qm_free
  import tu_pkg::*;
#(
    parameter int unsigned NumDescriptors = 65536
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,

    input logic     push_valid_i,   // phase 0
    input pointer_t push_pointer_i,

    input  logic     pop_valid_i,    // phase 1
    output pointer_t pop_pointer_o,
    output logic     pop_ready_o
);

  localparam int unsigned AddrWidth = width_of(NumDescriptors);
  localparam int unsigned StoredWidth = $clog2(NumDescriptors + 1);
  localparam int unsigned SpareDepth = 2;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [StoredWidth-1:0] stored_t;

  localparam stored_t AllDescriptors = stored_t'(NumDescriptors);
  localparam addr_t LastAddr = addr_t'(NumDescriptors - 1);

  logic           phase0;
  logic           phase1;

  stored_t        fresh_q;  // pointers handed out by the counter
  logic           fresh_left;

  addr_t          write_addr_q;
  addr_t          read_addr_q;
  stored_t        stored_q;  // pointers in the RAM not yet read

  pointer_t       spare_q                                        [SpareDepth];
  logic     [1:0] spare_count_q;
  logic           refill_q;  // a RAM read lands in this phase 0

  logic           push;
  logic           take_fresh;
  logic           take_spare;
  logic           refill;
  logic     [1:0] spare_left;

  logic           ram_req;
  logic           ram_we;
  addr_t          ram_addr;
  addr_t          ram_rdata;

  assign phase0 = !phase_i;
  assign phase1 = phase_i;
  assign fresh_left = fresh_q != AllDescriptors;

  // POP SIDE
  // The counter hands out every pointer once before the RAM is used, so the RAM needs no sweep.
  assign pop_pointer_o = fresh_left ? pointer_t'(fresh_q) : spare_q[0];
  assign pop_ready_o = fresh_left || spare_count_q != '0;

  assign push = phase0 && push_valid_i;
  assign take_fresh = phase1 && pop_valid_i && fresh_left;
  assign take_spare = phase1 && pop_valid_i && !fresh_left;
  assign spare_left = spare_count_q - 2'(take_spare);
  assign refill = phase1 && stored_q != '0 && spare_left < 2'(SpareDepth);

  // RAM SCHEDULE
  // Pushes write in phase 0 and refills read in phase 1.
  assign ram_req = push || refill;
  assign ram_we = phase0;
  assign ram_addr = phase0 ? write_addr_q : read_addr_q;

  tu_ram_1rw #(
      .Depth(NumDescriptors),
      .Width(AddrWidth)
  ) u_free_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(addr_t'(push_pointer_i)),
      .rdata_o(ram_rdata)
  );

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      write_addr_q <= '0;
      read_addr_q <= '0;
      stored_q <= '0;
      refill_q <= 1'b0;
      spare_count_q <= '0;
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end

      if (push) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
        stored_q <= stored_q + 1'b1;
      end

      if (refill) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
        stored_q <= stored_q - 1'b1;
      end
      refill_q <= refill;

      if (refill_q) begin
        spare_count_q <= spare_count_q + 1'b1;
      end else if (take_spare) begin
        spare_count_q <= spare_count_q - 1'b1;
      end
    end
  end

  // SPARE POINTERS
  always_ff @(posedge clk_i) begin
    if (refill_q) begin
      spare_q[spare_count_q[0]] <= pointer_t'(ram_rdata);
    end else if (take_spare) begin
      spare_q[0] <= spare_q[1];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  stored_t free_total;
  logic    window_follows_count;

  assign free_total = AllDescriptors - fresh_q + stored_q + stored_t'(spare_count_q) +
      stored_t'(refill_q);
  assign window_follows_count =
      32'(write_addr_q) == (32'(read_addr_q) + 32'(stored_q)) % NumDescriptors;

  // FREE SET
  // The list holds pointers in the counter range, in the RAM window, in the spares and in a
  // refill in flight. Outside the counter range every held pointer is compared with every
  // other, so the checks are built at the proof and unit sizes only.
  localparam int unsigned MaxWalkedDescriptors = 64;

  if (NumDescriptors <= MaxWalkedDescriptors) begin : gen_free_set
    localparam int unsigned NumSlots = NumDescriptors + SpareDepth + 1;

    pointer_t                      slot_pointer                                         [NumSlots];
    logic     [      NumSlots-1:0] slot_valid;
    logic     [NumDescriptors-1:0] free_set;  // pointers held once or more
    logic                          free_distinct;  // none held twice, none out of range

    always_comb begin
      for (int j = 0; j < NumDescriptors; j++) begin
        slot_pointer[j] = pointer_t'(u_free_ram.gen_behavioral.memory_q[j]);
        slot_valid[j]   = (j + NumDescriptors - 32'(read_addr_q)) % NumDescriptors < 32'(stored_q);
      end
      for (int k = 0; k < SpareDepth; k++) begin
        slot_pointer[NumDescriptors+k] = spare_q[k];
        slot_valid[NumDescriptors+k]   = k < 32'(spare_count_q);
      end
      slot_pointer[NumSlots-1] = pointer_t'(ram_rdata);
      slot_valid[NumSlots-1] = refill_q;

      free_distinct = 1'b1;
      for (int i = 0; i < NumSlots; i++) begin
        if (slot_valid[i] && 32'(slot_pointer[i]) >= 32'(fresh_q)) begin
          free_distinct = 1'b0;
        end
        for (int j = i + 1; j < NumSlots; j++) begin
          if (slot_valid[i] && slot_valid[j] && slot_pointer[i] == slot_pointer[j]) begin
            free_distinct = 1'b0;
          end
        end
      end

      for (int d = 0; d < NumDescriptors; d++) begin
        free_set[d] = 32'(d) >= 32'(fresh_q);
        for (int i = 0; i < NumSlots; i++) begin
          if (slot_valid[i] && slot_pointer[i] == pointer_t'(d)) begin
            free_set[d] = 1'b1;
          end
        end
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        free_pointers_distinct : assert (free_distinct);
      end
    end
`else
    free_pointers_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_distinct);
`endif
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      no_underflow : assert (!(phase1 && pop_valid_i) || pop_ready_o);
      no_overflow : assert (!push || free_total < AllDescriptors);
      free_in_range : assert (free_total <= AllDescriptors);
      spare_in_range : assert (32'(spare_count_q) + 32'(refill_q) <= SpareDepth);
      fresh_in_range : assert (fresh_q <= AllDescriptors);
      stored_in_range : assert (stored_q <= AllDescriptors);
      window_matches : assert (window_follows_count);
      spares_filled :
      assert (!phase0 || refill_q || spare_count_q == 2'(SpareDepth) || stored_q == '0);
      refill_in_phase0 : assert (!refill_q || phase0);
      push_in_phase0 : assert (!push_valid_i || phase0);
      pop_in_phase1 : assert (!pop_valid_i || phase1);
    end
  end
`else
  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase1 && pop_valid_i |-> pop_ready_o);

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> free_total < AllDescriptors);

  free_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_total <= AllDescriptors);

  spare_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(spare_count_q) + 32'(refill_q) <= SpareDepth);

  fresh_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_q <= AllDescriptors);

  stored_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q <= AllDescriptors);

  window_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_follows_count);

  // A refill is started at every phase 1 edge that leaves a spare slot open.
  spares_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase0 |-> refill_q || spare_count_q == 2'(SpareDepth) || stored_q == '0);

  refill_in_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_q |-> phase0);

  push_in_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> phase0);

  pop_in_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> phase1);

  pointer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> 32'(push_pointer_i) < NumDescriptors);
`endif
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
