module hw_reset_sva #(
    parameter WIDTH = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire [WIDTH-1:0] reset_state
);

  // Checked from the second edge of a reset, because flops behind the reset synchronizer
  // that start at a random value see no reset edge and are only cleared by the first rising
  // edge. Every bit of reset_state is one output condition that must hold in reset.
  reg reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= !rst_n;

  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> &reset_state);

endmodule
