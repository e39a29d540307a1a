// Initialization sweep that visits every entry of a RAM once after reset.
module tu_init_sweep #(
    parameter  int unsigned Entries   = 256,
    localparam int unsigned AddrWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                 valid_o,  // an entry is visited this cycle
    output logic [AddrWidth-1:0] addr_o,
    output logic                 done_o
);

  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Entries - 1);

  logic [AddrWidth-1:0] addr_q;
  logic done_q;

  // The address stops at the last entry, so it never leaves the RAM's range.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      done_q <= 1'b0;
    end else if (!done_q) begin
      if (addr_q == LastAddr) begin
        done_q <= 1'b1;
      end else begin
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  assign valid_o = !done_q;
  assign addr_o  = addr_q;
  assign done_o  = done_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  if (Entries < 1) begin : gen_entries_check
    $error("tu_init_sweep needs at least one entry");
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      address_in_range : assert (32'(addr_q) < Entries);
    end
  end
`else
  address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(addr_q) < Entries);

  done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |=> done_q);

  one_visit_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && addr_q != LastAddr |=>
      addr_q == $past(
      addr_q
  ) + 1'b1);
`endif
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
