module hw_flt_sva (
    input wire clk,
    input wire rst_n,
    input wire dv_valid,
    input wire dv_ready,
    input wire [1:0] dv_slot,
    input wire [7:0] job_width,
    input wire [3:0] job_kill,
    input wire [3:0] flt_busy,
    input wire rd_req_valid,
    input wire rd_data_ready,
    input wire ob_valid,
    input wire ob_ready,
    input wire [511:0] ob_data,
    input wire [6:0] ob_bytes,
    input wire [1:0] ob_slot,
    input wire ob_eoj,
    input wire [31:0] ob_values,
    input wire [31:0] ob_rows,
    input wire bb_valid,
    input wire acc_accept,
    input wire [7:0] acc_after,
    input wire [5:0] acc_offset,
    input wire [7:0] acc_fill,
    input wire acc_partial
);

  localparam SLOTS = 4;

  // idle clients of this build
  bitmap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_req_valid && rd_data_ready && !bb_valid);

  // output beats, a killed job's beat may be withdrawn
  ob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid && !ob_ready |=>
      job_kill[ob_slot] ||
        (ob_valid && $stable(
      {ob_data, ob_bytes, ob_slot, ob_eoj, ob_values, ob_rows}
  )));

  ob_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid |-> (ob_eoj ? (ob_bytes == 7'd0) : ((ob_bytes >= 7'd1) && (ob_bytes <= 7'd64))));

  ob_mode_none :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && ob_eoj |-> ob_rows == ob_values);

  ob_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid |-> flt_busy[ob_slot]);

  dv_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && dv_ready && !job_kill[dv_slot] |=> flt_busy[$past(
      dv_slot
  )]);

  // only the last data beat of a job may be partial, and the bytes add up to the rows
  reg [SLOTS-1:0] partial_q;
  reg [39:0] bytes_q[0:SLOTS-1];
  wire [1:0] ob_width = job_width[ob_slot*2+:2];
  wire [39:0] ob_expect = {8'd0, ob_rows} << ob_width;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          partial_q[s] <= 1'b0;
          bytes_q[s]   <= 40'd0;
        end else if (job_kill[s] || (ob_valid && ob_ready && (ob_slot == s) && ob_eoj)) begin
          partial_q[s] <= 1'b0;
          bytes_q[s]   <= 40'd0;
        end else if (ob_valid && ob_ready && (ob_slot == s)) begin
          partial_q[s] <= (ob_bytes != 7'd64);
          bytes_q[s]   <= bytes_q[s] + {33'd0, ob_bytes};
        end
      end
    end
  endgenerate

  partial_last :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && !ob_eoj |-> !partial_q[ob_slot]);

  bytes_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid && ob_eoj |-> bytes_q[ob_slot] == ob_expect);

  // accumulator
  accept_offset :
  assert property (@(posedge clk) disable iff (!rst_n) acc_accept |-> acc_after == {2'd0, acc_offset});

  fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acc_fill < 8'd192);

  partial_below_beat :
  assert property (@(posedge clk) disable iff (!rst_n) acc_partial |-> acc_fill < 8'd64);

endmodule

bind hw_flt hw_flt_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dv_valid     (dv_valid),
    .dv_ready     (dv_ready),
    .dv_slot      (dv_slot),
    .job_width    (job_width),
    .job_kill     (job_kill),
    .flt_busy     (flt_busy),
    .rd_req_valid (rd_req_valid),
    .rd_data_ready(rd_data_ready),
    .ob_valid     (ob_valid),
    .ob_ready     (ob_ready),
    .ob_data      (ob_data),
    .ob_bytes     (ob_bytes),
    .ob_slot      (ob_slot),
    .ob_eoj       (ob_eoj),
    .ob_values    (ob_values),
    .ob_rows      (ob_rows),
    .bb_valid     (bb_valid),
    .acc_accept   (u_pack.acc_accept),
    .acc_after    (u_pack.acc_after),
    .acc_offset   (u_pack.rt_offset_s2),
    .acc_fill     (u_pack.acc_fill_q),
    .acc_partial  (u_pack.push_partial)
);
