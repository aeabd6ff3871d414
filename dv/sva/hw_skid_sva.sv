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

  // held until taken, and an instance that drops a killed entry raises out_ready for it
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

  // two entries at most, leaving in the order they came, from a reference copy of the entries
  reg [WIDTH-1:0] model_mem[2];
  int pushed_q;
  int popped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 0;
      popped_q <= 0;
    end else begin
      if (in_valid && in_ready) begin
        model_mem[pushed_q%2] <= in_data;
        pushed_q <= pushed_q + 1;
      end
      if (out_valid && out_ready) begin
        popped_q <= popped_q + 1;
      end
    end
  end

  held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pushed_q - popped_q <= 2) && (out_valid == (pushed_q != popped_q))
      && (spare_valid == (pushed_q - popped_q == 2)));

  out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_data == model_mem[popped_q%2]);

  // reset values
  hw_reset_sva #(
      .WIDTH(2)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({!out_valid, in_ready})
  );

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
