module hw_skid_sva #(
    parameter WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire             spare_valid
);

  // an offered beat stays put until taken or flushed
  out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // the spare is only ever used behind a full output register
  spare_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);

  ready_from_spare :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !spare_valid);

  // accepted beats leave in order: a beat taken into an empty buffer is offered next cycle
  empty_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && !out_valid |=> out_valid && out_data == $past(
      in_data
  ));

  skid_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) spare_valid && out_valid && !out_ready);

endmodule

bind hw_skid hw_skid_sva #(
    .WIDTH(WIDTH)
) u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .spare_valid(spare_valid)
);
