module hw_chk_sva #(
    parameter INF_ENABLE = 1
) (
    input wire          clk,
    input wire          rst_n,
    input wire          js_valid,
    input wire          js_ready,
    input wire [   3:0] job_kill,
    input wire [   3:0] chk_busy,
    input wire          rd_req_valid,
    input wire          rd_req_ready,
    input wire [  39:0] rd_req_addr,
    input wire [   4:0] rd_req_beats,
    input wire [   1:0] rd_req_slot,
    input wire          rd_data_valid,
    input wire          rd_data_ready,
    input wire          rd_data_last,
    input wire          oq_valid,
    input wire          oq_ready,
    input wire [   1:0] oq_slot,
    input wire [   3:0] oq_producer,
    input wire          oq_eoj,
    input wire [  31:0] oq_hdr_off,
    input wire          bp_valid,
    input wire          bp_ready,
    input wire [1023:0] bp_data,
    input wire [   7:0] bp_bytes,
    input wire          bp_last,
    input wire          tk_valid,
    input wire          tk_ready,
    input wire [   2:0] tk_engine,
    input wire [   1:0] tk_slot,
    input wire [  39:0] tk_addr,
    input wire [  22:0] tk_len,
    input wire [  22:0] tk_limit,
    input wire [  31:0] tk_hdr_off,
    input wire          chk_err_valid,
    input wire [   7:0] chk_err_code,
    input wire [   3:0] walk_state_q,
    input wire [  39:0] cfg_addr_q,
    input wire [  31:0] cfg_len_q,
    input wire [  26:0] cur_beat_q,
    input wire          walk_needs_beats,
    input wire          rq_discard,
    input wire          bt_valid,
    input wire          bt_pop,
    input wire [  26:0] bt_tag,
    input wire [   4:0] rq_outstanding,
    input wire [   4:0] trk_count,
    input wire [   3:0] bt_count,
    input wire [   2:0] pk_credit,
    input wire          pk_head_valid,
    input wire [   1:0] pk_head_slot,
    input wire          pk_push,
    input wire          pk_push_ready,
    input wire          trk_valid,
    input wire          trk_pop
);

  localparam [3:0] W_IDLE = 4'd0;

  // stream read requests
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready && !job_kill[rd_req_slot] |=>
      rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_beats
  ) && $stable(
      rd_req_slot
  ));

  a_rd_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_addr[5:0] == 6'd0) && (rd_req_beats != 5'd0) &&
      (rd_req_beats <= 5'd16) && (({1'b0, rd_req_addr[11:6]} + {2'b00, rd_req_beats}) <= 7'd64));

  a_rd_req_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_addr[39:6] >= cfg_addr_q[39:6]) &&
      (({1'b0, rd_req_addr} + {30'd0, rd_req_beats, 6'd0} - 41'd64) <
       ({1'b0, cfg_addr_q} + {9'd0, cfg_len_q})));

  // burst tracking and beat fifo
  a_trk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_count <= rq_outstanding) && (rq_outstanding <= 5'd16));

  a_trk_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && rd_data_ready && !rq_discard |-> (trk_count != 5'd0));

  a_bt_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) bt_pop |-> bt_valid);

  a_bt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bt_count <= 4'd8);

  // beats never run ahead of the cursor
  a_bt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bt_valid && walk_needs_beats |-> (bt_tag <= cur_beat_q));

  // order queue
  a_oq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      oq_valid && !oq_ready && !job_kill[oq_slot] |=>
      oq_valid && $stable(
      oq_slot
  ) && $stable(
      oq_producer
  ) && $stable(
      oq_eoj
  ) && $stable(
      oq_hdr_off
  ));

  a_oq_producer :
  assert property (@(posedge clk) disable iff (!rst_n)
      oq_valid |-> (oq_producer <= 4'd8) && (!oq_eoj || (oq_producer == 4'd0)) &&
      ((INF_ENABLE != 0) || (oq_producer == 4'd0)));

  // bypass lines
  a_bp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bp_valid && !bp_ready |=> bp_valid && $stable(bp_data) && $stable(bp_bytes) && $stable(bp_last));

  a_bp_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      bp_valid |-> (bp_bytes <= 8'd128) && (bp_last || (bp_bytes == 8'd128)));

  a_line_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pk_push |-> pk_push_ready);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pk_credit <= 3'd4);

  // inflate tickets, held through a kill because the engine must close the chunk
  a_tk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_valid && !tk_ready |=>
      tk_valid && $stable(
      tk_engine
  ) && $stable(
      tk_slot
  ) && $stable(
      tk_addr
  ) && $stable(
      tk_len
  ) && $stable(
      tk_limit
  ) && $stable(
      tk_hdr_off
  ));

  a_tk_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_valid |-> (INF_ENABLE != 0) && (tk_len <= tk_limit));

  // errors and busy
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_err_valid |-> (chk_err_code >= 8'h10) && (chk_err_code <= 8'h12));

  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) chk_err_valid |=> !chk_err_valid);

  a_js_idle :
  assert property (@(posedge clk) disable iff (!rst_n) js_ready |-> (walk_state_q == W_IDLE));

  // a killed slot is let go once its lines have drained into staging
  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_kill
      a_kill_release :
      assert property (@(posedge clk) disable iff (!rst_n) job_kill[s] [* 64] |-> !chk_busy[s]);
    end
  endgenerate

  a_trk_pop :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pop |-> trk_valid);

  // reset values
  hw_reset_sva #(
      .WIDTH(8)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({
        js_ready,
        !rd_req_valid,
        !oq_valid,
        !bp_valid,
        !tk_valid,
        !chk_err_valid,
        chk_busy == 4'd0,
        pk_credit == 3'd4
      })
  );

  // the walker takes jobs one at a time
  a_js_take :
  assert property (@(posedge clk) disable iff (!rst_n) js_valid && js_ready |=> !js_ready);

endmodule

bind hw_chk hw_chk_sva #(
    .INF_ENABLE(INF_ENABLE)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .js_valid        (js_valid),
    .js_ready        (js_ready),
    .job_kill        (job_kill),
    .chk_busy        (chk_busy),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (rd_req_ready),
    .rd_req_addr     (rd_req_addr),
    .rd_req_beats    (rd_req_beats),
    .rd_req_slot     (rd_req_slot),
    .rd_data_valid   (rd_data_valid),
    .rd_data_ready   (rd_data_ready),
    .rd_data_last    (rd_data_last),
    .oq_valid        (oq_valid),
    .oq_ready        (oq_ready),
    .oq_slot         (oq_slot),
    .oq_producer     (oq_producer),
    .oq_eoj          (oq_eoj),
    .oq_hdr_off      (oq_hdr_off),
    .bp_valid        (bp_valid),
    .bp_ready        (bp_ready),
    .bp_data         (bp_data),
    .bp_bytes        (bp_bytes),
    .bp_last         (bp_last),
    .tk_valid        (tk_valid),
    .tk_ready        (tk_ready),
    .tk_engine       (tk_engine),
    .tk_slot         (tk_slot),
    .tk_addr         (tk_addr),
    .tk_len          (tk_len),
    .tk_limit        (tk_limit),
    .tk_hdr_off      (tk_hdr_off),
    .chk_err_valid   (chk_err_valid),
    .chk_err_code    (chk_err_code),
    .walk_state_q    (u_walk.walk_state_q),
    .cfg_addr_q      (u_walk.cfg_addr_q),
    .cfg_len_q       (u_walk.cfg_len_q),
    .cur_beat_q      (u_walk.cur_beat_q),
    .walk_needs_beats(u_walk.walk_needs_beats),
    .rq_discard      (rq_discard),
    .bt_valid        (bt_valid),
    .bt_pop          (bt_pop),
    .bt_tag          (bt_tag),
    .rq_outstanding  (rq_outstanding),
    .trk_count       (trk_count),
    .bt_count        (bt_count),
    .pk_credit       (pk_credit),
    .pk_head_valid   (pk_head_valid),
    .pk_head_slot    (pk_head_slot),
    .pk_push         (pk_push),
    .pk_push_ready   (pk_push_ready),
    .trk_valid       (u_rd.trk_valid),
    .trk_pop         (u_rd.rx_burst_end)
);
