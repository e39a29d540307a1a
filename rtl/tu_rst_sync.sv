// Reset synchronizer, asserted asynchronously and released on the second clock edge.
module tu_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // verilator lint_off SYNCASYNCNET // unit assertions sample the synchronized reset as a disable condition
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  release_after_two_edges :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
