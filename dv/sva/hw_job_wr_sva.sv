module hw_job_wr_sva (
    input wire clk,
    input wire rst_n,
    input wire [135:0] job_out_addr,
    input wire [127:0] job_out_cap,
    input wire [135:0] job_bmo_addr,
    input wire [3:0] job_bmo_en,
    input wire [127:0] job_count,
    input wire ob_valid,
    input wire ob_ready,
    input wire [6:0] ob_bytes,
    input wire ob_eoj,
    input wire bb_valid,
    input wire bb_ready,
    input wire [6:0] bb_bytes,
    input wire bb_eoj,
    input wire rec_valid,
    input wire rec_ready,
    input wire [3:0] job_kill,
    input wire [3:0] m_axi_awid,
    input wire [39:0] m_axi_awaddr,
    input wire [7:0] m_axi_awlen,
    input wire [2:0] m_axi_awsize,
    input wire [1:0] m_axi_awburst,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [511:0] m_axi_wdata,
    input wire [63:0] m_axi_wstrb,
    input wire m_axi_wlast,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire [1:0] aw_slot,
    input wire wq_push,
    input wire wq_push_ready,
    input wire wfifo_push,
    input wire wfifo_push_ready,
    input wire [2:0] bq_push,
    input wire [2:0] bq_push_ready,
    input wire [3:0] outstanding,
    input wire ob_held_valid,
    input wire [1:0] ob_held_slot,
    input wire bb_held_valid,
    input wire [1:0] bb_held_slot,
    input wire [3:0] wr_busy
);

  localparam MAX_BURSTS = 8;

  // previous-cycle payloads
  reg [51:0] aw_payload_q;
  reg [576:0] w_payload_q;
  reg aw_valid_q;
  reg aw_ready_q;

  always @(posedge clk) begin
    aw_payload_q <= {m_axi_awid, m_axi_awaddr, m_axi_awlen};
    w_payload_q  <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_ready_q <= 1'b0;
    end else begin
      aw_valid_q <= m_axi_awvalid;
      aw_ready_q <= m_axi_awready;
    end
  end

  // handshakes
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> ({m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_payload_q));

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_payload_q));

  b_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n ##1 rst_n |-> m_axi_bready);

  ob_eoj_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && ob_eoj |-> ob_bytes == 7'd0);

  bb_eoj_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid && bb_eoj |-> bb_bytes == 7'd0);

  // burst shape and the 4 KiB rule
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awlen < 8'd32) && (m_axi_awaddr[5:0] == 6'd0)
      && (m_axi_awsize == 3'd6) && (m_axi_awburst == 2'b01) && (m_axi_awid < 4'd3));

  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:6]} + m_axi_awlen[6:0]) < 7'd64);

  aw_record_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && (m_axi_awid == 4'd2) |-> m_axi_awlen == 8'd0);

  // outstanding bursts
  reg [4:0] bursts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q <= 5'd0;
    end else begin
      bursts_q <= bursts_q + {4'd0, m_axi_awvalid && m_axi_awready}
          - {4'd0, m_axi_bvalid && m_axi_bready};
    end
  end

  bursts_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_q <= MAX_BURSTS);

  internal_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_BURSTS);

  // bursts in address order, taken when the address is first shown
  reg [3:0] aw_id_m[0:15];
  reg [33:0] aw_addr_m[0:15];
  reg [4:0] aw_len_m[0:15];
  reg [1:0] aw_slot_m[0:15];
  reg [3:0] aw_head_q;
  reg [3:0] aw_tail_q;
  reg [4:0] w_beat_q;
  wire aw_new = m_axi_awvalid && !(aw_valid_q && !aw_ready_q);
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire w_known = (aw_head_q != aw_tail_q);
  wire [4:0] w_len = aw_len_m[aw_head_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q <= 4'd0;
      aw_tail_q <= 4'd0;
      w_beat_q  <= 5'd0;
    end else begin
      if (aw_new) begin
        aw_tail_q <= aw_tail_q + 4'd1;
      end
      if (w_fire && w_known) begin
        w_beat_q <= m_axi_wlast ? 5'd0 : w_beat_q + 5'd1;
        if (m_axi_wlast) begin
          aw_head_q <= aw_head_q + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_new) begin
      aw_id_m[aw_tail_q]   <= m_axi_awid;
      aw_addr_m[aw_tail_q] <= m_axi_awaddr[39:6];
      aw_len_m[aw_tail_q]  <= m_axi_awlen[4:0];
      aw_slot_m[aw_tail_q] <= aw_slot;
    end
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_known);

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && w_known |-> (m_axi_wlast == (w_beat_q == w_len)));

  // every written byte inside the output or bitmap window of the burst's slot
  reg w_outside;
  reg [33:0] beat_addr;
  reg [33:0] base;
  reg [31:0] window;
  reg [39:0] byte_off;
  reg [1:0] slot;
  reg [31:0] bmo_count;
  integer j;

  always @(*) begin
    w_outside = 1'b0;
    slot = aw_slot_m[aw_head_q];
    beat_addr = aw_addr_m[aw_head_q] + {29'd0, w_beat_q};
    bmo_count = job_count[slot*32+:32];
    if (aw_id_m[aw_head_q] == 4'd0) begin
      base   = job_out_addr[slot*34+:34];
      window = job_out_cap[slot*32+:32];
    end else begin
      base   = job_bmo_addr[slot*34+:34];
      window = job_bmo_en[slot] ? ({3'd0, bmo_count[31:3]} + {31'd0, |bmo_count[2:0]}) : 32'd0;
    end
    for (j = 0; j < 64; j = j + 1) begin
      byte_off = {beat_addr - base, 6'd0} + j;
      if (m_axi_wstrb[j] && ((beat_addr < base) || (byte_off >= {8'd0, window}))) begin
        w_outside = 1'b1;
      end
    end
  end

  w_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && w_known && (aw_id_m[aw_head_q] != 4'd2) |-> !w_outside);

  w_record_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && w_known && (aw_id_m[aw_head_q] == 4'd2) |-> m_axi_wstrb == 64'hffff_ffff_ffff_ffff);

  // queues
  wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_push_ready);

  wfifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_push |-> wfifo_push_ready);

  bq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (bq_push & ~bq_push_ready) == 3'd0);

  // a beat in an input slice keeps its job slot busy
  ob_held_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ob_held_valid |-> wr_busy[ob_held_slot]);

  bb_held_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bb_held_valid |-> wr_busy[bb_held_slot]);

  rec_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_ready |-> rec_valid);

endmodule

bind hw_job_wr hw_job_wr_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_out_addr    (job_out_addr),
    .job_out_cap     (job_out_cap),
    .job_bmo_addr    (job_bmo_addr),
    .job_bmo_en      (job_bmo_en),
    .job_count       (job_count),
    .ob_valid        (ob_valid),
    .ob_ready        (ob_ready),
    .ob_bytes        (ob_bytes),
    .ob_eoj          (ob_eoj),
    .bb_valid        (bb_valid),
    .bb_ready        (bb_ready),
    .bb_bytes        (bb_bytes),
    .bb_eoj          (bb_eoj),
    .rec_valid       (rec_valid),
    .rec_ready       (rec_ready),
    .job_kill        (job_kill),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .aw_slot         (u_wmux.wm_aw_slot_q),
    .wq_push         (u_wmux.wm_aw_load),
    .wq_push_ready   (u_wmux.wm_wq_ready),
    .wfifo_push      (u_wmux.wm_rd1_valid_q),
    .wfifo_push_ready(u_wmux.wm_wf_in_ready),
    .bq_push         (u_wmux.wm_bq_push),
    .bq_push_ready   (u_wmux.wm_bq_in_ready),
    .outstanding     (u_wmux.wm_outstanding_q),
    .ob_held_valid   (wr_ob_valid),
    .ob_held_slot    (wr_ob_slot),
    .bb_held_valid   (wr_bb_valid),
    .bb_held_slot    (wr_bb_slot),
    .wr_busy         (wr_busy)
);

module hw_job_wbuf_sva #(
    parameter HALF_BEATS = 32,
    parameter HALF_W = 5
) (
    input wire            clk,
    input wire            rst_n,
    input wire [     3:0] job_kill,
    input wire            burst_valid,
    input wire            burst_ready,
    input wire [    33:0] burst_addr,
    input wire [HALF_W:0] burst_beats,
    input wire [     1:0] burst_slot,
    input wire            burst_half,
    input wire            burst_queued,
    input wire            release_valid,
    input wire            release_draining,
    input wire            fill_both,
    input wire            store,
    input wire            store_draining,
    input wire            store_queued,
    input wire            store_released,
    input wire [HALF_W:0] store_address,
    input wire            drain_en,
    input wire            drain_draining,
    input wire [HALF_W:0] drain_address,
    input wire            drain_inside,
    input wire            eoj_valid,
    input wire            ovf_valid,
    input wire [     3:0] buf_busy
);

  // a queued burst is offered until the writer takes it, unless its job is killed
  burst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid && !burst_ready |=> job_kill[$past(
      burst_slot
  )] || (burst_valid && $stable(
      {burst_addr, burst_beats, burst_slot, burst_half}
  )));

  burst_stall_cover :
  cover property (@(posedge clk) disable iff (!rst_n) burst_valid && !burst_ready);

  burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid |-> burst_queued && (burst_beats != '0) && (burst_beats <= HALF_BEATS) &&
      ({1'b0, burst_addr[5:0]} + {1'b0, burst_beats} <= 7'd64));

  // one half fills at a time, and only a half being drained is released
  fill_one :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_both);

  release_drained :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_draining);

  // reads stay inside a draining half's burst
  drain_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_en |-> drain_draining && drain_inside);

  // a beat goes into a draining half only with its last read, and never over unread data
  store_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) store && store_draining |-> store_released);

  store_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> !store_queued);

  store_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    store && drain_en |-> store_address != drain_address);

  store_drain_cover :
  cover property (@(posedge clk) disable iff (!rst_n) store && store_draining);

  // reset values
  hw_reset_sva #(
      .WIDTH(4)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({!burst_valid, !eoj_valid, !ovf_valid, buf_busy == 4'd0})
  );

endmodule

bind hw_job_wbuf hw_job_wbuf_sva #(
    .HALF_BEATS(HALF_BEATS),
    .HALF_W    (HALF_W)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_kill        (job_kill),
    .burst_valid     (burst_valid),
    .burst_ready     (burst_ready),
    .burst_addr      (burst_addr),
    .burst_beats     (burst_beats),
    .burst_slot      (burst_slot),
    .burst_half      (burst_half),
    .burst_queued    (wb_state_q[burst_half] == HALF_QUEUED),
    .release_valid   (release_valid),
    .release_draining(wb_state_q[release_half] == HALF_DRAIN),
    .fill_both       ((wb_state_q[0] == HALF_FILL) && (wb_state_q[1] == HALF_FILL)),
    .store           (wb_store),
    .store_draining  (wb_state_q[wb_fill_q] == HALF_DRAIN),
    .store_queued    (wb_state_q[wb_fill_q] == HALF_QUEUED),
    .store_released  (release_valid && (release_half == wb_fill_q)),
    .store_address   ({wb_fill_q, wb_index[HALF_W-1:0]}),
    .drain_en        (drain_en),
    .drain_draining  (wb_state_q[drain_half] == HALF_DRAIN),
    .drain_address   ({drain_half, drain_index}),
    .drain_inside    ({1'b0, drain_index} < wb_count_q[drain_half]),
    .eoj_valid       (eoj_valid),
    .ovf_valid       (ovf_valid),
    .buf_busy        (buf_busy)
);
