module hw_fifo_sva #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               fifo_flush,
    input wire               in_valid,
    input wire               in_ready,
    input wire [  WIDTH-1:0] in_data,
    input wire               out_valid,
    input wire               out_ready,
    input wire [  WIDTH-1:0] out_data,
    input wire [  DEPTH_W:0] fifo_count,
    input wire [DEPTH_W-1:0] wr_ptr,
    input wire [DEPTH_W-1:0] rd_ptr
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reference copy of the entries, addressed by free-running counts rather than the pointers
  reg [WIDTH-1:0] model_mem[DEPTH];
  int pushed_q;
  int popped_q;
  int pointer_gap;

  // some depths are not powers of two, so the gap is taken modulo the depth
  always_comb pointer_gap = (int'(wr_ptr) - int'(rd_ptr) + DEPTH) % DEPTH;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 0;
      popped_q <= 0;
    end else if (fifo_flush) begin
      pushed_q <= 0;
      popped_q <= 0;
    end else begin
      if (push) begin
        model_mem[pushed_q%DEPTH] <= in_data;
        pushed_q <= pushed_q + 1;
      end
      if (pop) begin
        popped_q <= popped_q + 1;
      end
    end
  end

  // occupancy and flags
  fifo_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH);

  fifo_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) == pushed_q - popped_q);

  fifo_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_ready == (fifo_count != DEPTH)) && (out_valid == (fifo_count != 0)));

  fifo_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pointer_gap == (int'(fifo_count) % DEPTH)) && (int'(wr_ptr) < DEPTH) && (int'(rd_ptr) < DEPTH));

  // every user pushes on a credit or a room check and never relies on in_ready to stall
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

  fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_data == model_mem[popped_q%DEPTH]);

  fifo_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !fifo_flush |=> out_valid && $stable(
      out_data
  ));

  fifo_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_flush |=> fifo_count == 0);

  // reset values
  hw_reset_sva #(
      .WIDTH(5)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({fifo_count == 0, !out_valid, in_ready, wr_ptr == 0, rd_ptr == 0})
  );

  fifo_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_count == DEPTH);

endmodule

bind hw_fifo hw_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_flush(fifo_flush),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .fifo_count(fifo_count),
    .wr_ptr    (wr_ptr_q),
    .rd_ptr    (rd_ptr_q)
);
