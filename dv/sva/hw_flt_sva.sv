module hw_flt_sva #(
    parameter FLT_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,
    input wire dv_valid,
    input wire dv_ready,
    input wire [1:0] dv_slot,
    input wire [7:0] job_width,
    input wire [11:0] job_mode,
    input wire [3:0] job_bmo_en,
    input wire [3:0] job_kill,
    input wire [3:0] flt_busy,
    input wire rd_req_valid,
    input wire rd_req_ready,
    input wire [39:0] rd_req_addr,
    input wire [4:0] rd_req_beats,
    input wire [1:0] rd_req_slot,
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
    input wire bb_ready,
    input wire [511:0] bb_data,
    input wire [6:0] bb_bytes,
    input wire [1:0] bb_slot,
    input wire bb_eoj,
    input wire acc_accept,
    input wire [8:0] acc_after,
    input wire [5:0] acc_offset,
    input wire [8:0] acc_fill,
    input wire acc_partial
);

  localparam SLOTS = 4;

  // bitmap clients
  generate
    if (FLT_ENABLE == 0) begin : g_idle
      bitmap_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !rd_req_valid && rd_data_ready && !bb_valid);
    end
  endgenerate

  rd_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_ready);

  // the reader withdraws a killed slot's request at the next edge
  rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid && !rd_req_ready && !job_kill[rd_req_slot] |=>
      rd_req_valid && $stable(
      {rd_req_addr, rd_req_beats, rd_req_slot}
  ));

  rd_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid |-> (rd_req_addr[5:0] == 6'd0) && (rd_req_beats >= 5'd1) && (rd_req_beats <= 5'd16) &&
      ({1'b0, rd_req_addr[11:6]} + {2'b0, rd_req_beats} <= 7'd64));

  // a killed job's beat is still offered and leaves at the next edge, taken or not
  bb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bb_valid && !bb_ready && !job_kill[bb_slot] |=>
      bb_valid && $stable(
      {bb_data, bb_bytes, bb_slot, bb_eoj}
  ));

  bb_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    bb_valid |-> (bb_eoj ? (bb_bytes == 7'd0) : ((bb_bytes >= 7'd1) && (bb_bytes <= 7'd64))));

  bb_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid |-> job_bmo_en[bb_slot]);

  bb_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid |-> flt_busy[bb_slot]);

  rd_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> flt_busy[rd_req_slot]);

  // output beats, dropped like the bitmap beats
  ob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid && !ob_ready && !job_kill[ob_slot] |=>
      ob_valid && $stable(
      {ob_data, ob_bytes, ob_slot, ob_eoj, ob_values, ob_rows}
  ));

  ob_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid |-> (ob_eoj ? (ob_bytes == 7'd0) : ((ob_bytes >= 7'd1) && (ob_bytes <= 7'd64))));

  ob_mode_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid && ob_eoj && (job_mode[ob_slot*3+:3] == 3'd0) |-> ob_rows == ob_values);

  ob_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && ob_eoj |-> ob_rows <= ob_values);

  ob_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid |-> flt_busy[ob_slot]);

  dv_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && dv_ready && !job_kill[dv_slot] |=> flt_busy[$past(
      dv_slot
  )]);

  // only the last data beat of a job may be partial, and the bytes add up to the rows
  reg [SLOTS-1:0] partial_q;
  reg [SLOTS-1:0] bb_partial_q;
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

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bb_partial_q[s] <= 1'b0;
        end else if (job_kill[s] || (bb_valid && bb_ready && (bb_slot == s) && bb_eoj)) begin
          bb_partial_q[s] <= 1'b0;
        end else if (bb_valid && bb_ready && (bb_slot == s)) begin
          bb_partial_q[s] <= (bb_bytes != 7'd64);
        end
      end
    end
  endgenerate

  partial_last :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && !ob_eoj |-> !partial_q[ob_slot]);

  bb_partial_last :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid && !bb_eoj |-> !bb_partial_q[bb_slot]);

  // a killed job's end token may stay on offer after its count was cleared
  bytes_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_valid && ob_eoj && !job_kill[ob_slot] |-> bytes_q[ob_slot] == ob_expect);

  // accumulator
  accept_offset :
  assert property (@(posedge clk) disable iff (!rst_n) acc_accept |-> acc_after < 9'd128 && acc_after[5:0] == acc_offset);

  fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acc_fill < 9'd256);

  partial_below_beat :
  assert property (@(posedge clk) disable iff (!rst_n) acc_partial |-> acc_fill < 9'd64);

  // reset values
  hw_reset_sva #(
      .WIDTH(7)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_state({
        dv_ready,
        rd_data_ready,
        !rd_req_valid,
        !ob_valid,
        !bb_valid,
        flt_busy == 4'd0,
        acc_fill == 9'd0
      })
  );

endmodule

module hw_flt_bmo_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] job_kill,
    input wire        bm_valid,
    input wire        bm_ready,
    input wire [15:0] bm_select,
    input wire [ 4:0] bm_count,
    input wire [ 8:0] bm_row,
    input wire [ 1:0] bm_slot,
    input wire        bm_eoj
);

  // the bitmap side of the selector fork holds its entry until taken, unless its job is killed
  bm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bm_valid && !bm_ready |=> job_kill[$past(
      bm_slot
  )] || (bm_valid && $stable(
      {bm_select, bm_count, bm_row, bm_slot, bm_eoj}
  )));

  bm_stall_cover :
  cover property (@(posedge clk) disable iff (!rst_n) bm_valid && !bm_ready);

  bm_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_valid |-> (bm_eoj ? (bm_count == 5'd0) : (bm_count <= 5'd16)) &&
      ((bm_select >> bm_count) == 16'd0));

endmodule

bind hw_flt hw_flt_sva #(
    .FLT_ENABLE(FLT_ENABLE)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dv_valid     (dv_valid),
    .dv_ready     (dv_ready),
    .dv_slot      (dv_slot),
    .job_width    (job_width),
    .job_mode     (job_mode),
    .job_bmo_en   (job_bmo_en),
    .job_kill     (job_kill),
    .flt_busy     (flt_busy),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_req_beats (rd_req_beats),
    .rd_req_slot  (rd_req_slot),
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
    .bb_ready     (bb_ready),
    .bb_data      (bb_data),
    .bb_bytes     (bb_bytes),
    .bb_slot      (bb_slot),
    .bb_eoj       (bb_eoj),
    .acc_accept   (u_pack.acc_accept),
    .acc_after    (u_pack.acc_after),
    .acc_offset   (u_pack.rt_offset_s1),
    .acc_fill     (u_pack.acc_fill_q),
    .acc_partial  (u_pack.push_partial)
);

bind hw_flt_bmo hw_flt_bmo_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_kill (job_kill),
    .bm_valid (bm_valid),
    .bm_ready (bm_ready),
    .bm_select(bm_select),
    .bm_count (bm_count),
    .bm_row   (bm_row),
    .bm_slot  (bm_slot),
    .bm_eoj   (bm_eoj)
);
