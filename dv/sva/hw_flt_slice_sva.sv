module hw_flt_slice_sva #(
    parameter WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      3:0] job_kill,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire [      1:0] in_slot,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire [      1:0] out_slot,
    input wire [      3:0] slice_busy,
    input wire [      1:0] held_0,
    input wire [      1:0] held_1,
    input wire [      1:0] held_2,
    input wire [      1:0] held_3
);

  wire [3:0] held_total = {2'd0, held_0} + {2'd0, held_1} + {2'd0, held_2} + {2'd0, held_3};

  // every producer gates its valid with the kill of the entry's slot in the same cycle
  in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> job_kill[$past(
      in_slot
  )] || (in_valid && $stable(
      {in_slot, in_data}
  )));

  // a killed job's head entry is popped at the next edge without out_ready
  out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !job_kill[out_slot] |=> out_valid && $stable(
      {out_slot, out_data}
  ));

  // two entries at most, and the per-slot counts agree with the buffer
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= 4'd2);

  full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (held_total == 4'd2) |-> !in_ready);

  valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_total != 4'd0));

  head_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> slice_busy[out_slot]);

  slice_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) (held_total == 4'd2) && !out_ready);

endmodule

bind hw_flt_slice hw_flt_slice_sva #(
    .WIDTH(WIDTH)
) u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_kill  (job_kill),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .in_slot   (in_slot),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .out_slot  (out_slot),
    .slice_busy(slice_busy),
    .held_0    (g_slot[0].held_q),
    .held_1    (g_slot[1].held_q),
    .held_2    (g_slot[2].held_q),
    .held_3    (g_slot[3].held_q)
);
