module hw_job_sva (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_arready,
    input wire aw_full,
    input wire w_full,
    input wire ar_full,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [1:0] s_axil_bresp,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [1:0] s_axil_rresp,
    input wire js_valid,
    input wire js_ready,
    input wire [1:0] js_slot,
    input wire [3:0] job_kill,
    input wire [3:0] chk_busy,
    input wire [3:0] inf_busy,
    input wire [3:0] stg_busy,
    input wire [3:0] hdr_busy,
    input wire [3:0] dec_busy,
    input wire [3:0] flt_busy,
    input wire [3:0] rd_busy,
    input wire [3:0] wr_busy,
    input wire [127:0] job_count,
    input wire [3:0] job_zlib,
    input wire rec_valid,
    input wire rec_ready,
    input wire [33:0] rec_addr,
    input wire [511:0] rec_data,
    input wire [1:0] rec_slot,
    input wire rec_done_valid,
    input wire [1:0] rec_done_slot,
    input wire fetch_alloc_valid,
    input wire fetch_alloc_aborted,
    input wire [7:0] fetch_alloc_code,
    input wire [3:0] fetch_alloc_index,
    input wire [2:0] slots_used,
    input wire [1:0] alloc_ptr,
    input wire [1:0] free_ptr,
    input wire [7:0] slot_state,
    input wire fetch_ram_req,
    input wire fetch_ram_grant,
    input wire [7:0] fetch_ram_addr,
    input wire [9:0] rd_data_valid,
    input wire [9:0] rd_req_valid,
    input wire [19:0] rd_req_slot
);

  localparam SLOTS = 4;
  localparam SLOT_FREE = 2'd0;
  localparam SLOT_RETIRING = 2'd3;

  wire js_fire = js_valid && js_ready;
  wire rec_fire = rec_valid && rec_ready;
  wire [3:0] any_busy = chk_busy | inf_busy | stg_busy | hdr_busy | dec_busy | flt_busy |
                        rd_busy | wr_busy;

  // reference bookkeeping
  reg [SLOTS-1:0] no_start_q;
  reg [SLOTS-1:0] rec_out_q;
  reg [1:0] rec_expect_q;
  reg [3:0] ring_expect_q;
  reg [3:0] alloc_ring_expect_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_start_q <= '0;
      rec_out_q <= '0;
      rec_expect_q <= '0;
      ring_expect_q <= '0;
      alloc_ring_expect_q <= '0;
    end else begin
      if (fetch_alloc_valid) begin
        no_start_q[alloc_ptr] <= (fetch_alloc_code != 8'd0) || fetch_alloc_aborted;
        alloc_ring_expect_q   <= alloc_ring_expect_q + 1'b1;
      end
      if (rec_fire) begin
        rec_out_q[rec_slot] <= 1'b1;
        rec_expect_q <= rec_expect_q + 1'b1;
        ring_expect_q <= ring_expect_q + 1'b1;
      end
      if (rec_done_valid) begin
        rec_out_q[rec_done_slot] <= 1'b0;
      end
    end
  end

  // register bus; the first edge is skipped because a reset held from time zero has not
  // been seen by the asynchronous clears in simulation yet
  reg sva_clocked_q = 1'b0;

  always @(posedge clk) sva_clocked_q <= 1'b1;

  lite_ready_in_reset :
  assert property (@(posedge clk) sva_clocked_q && !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // each ready flop is the inverse of its holding flag from the second cycle out of reset
  reg lite_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_running_q <= 1'b0;
    end else begin
      lite_running_q <= 1'b1;
    end
  end

  lite_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) lite_running_q |->
    (s_axil_awready == !aw_full) && (s_axil_wready == !w_full) && (s_axil_arready == !ar_full));

  lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // job start
  js_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    js_valid && !js_ready |=> js_valid && $stable(
      js_slot
  ));

  js_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    js_fire |-> !job_kill[js_slot] && !no_start_q[js_slot]);

  js_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    js_valid |-> slot_state[js_slot*2+:2] != SLOT_FREE);

  // allocation
  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_alloc_valid |-> slots_used < 3'd4);

  alloc_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_alloc_valid |-> fetch_alloc_index == alloc_ring_expect_q);

  // records
  rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_slot
  ) && $stable(
      rec_addr
  ) && $stable(
      rec_data
  ));

  rec_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> !rec_out_q[rec_slot]);

  rec_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> rec_slot == rec_expect_q && rec_data[3:0] == ring_expect_q && rec_data[31]);

  rec_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> slot_state[rec_slot*2+:2] == SLOT_RETIRING && !job_kill[rec_slot]);

  rec_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_done_valid |-> rec_done_slot == free_ptr && rec_out_q[rec_done_slot]);

  // descriptor reads wait for the ring port, which register accesses take first
  fetch_ram_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_ram_req && !fetch_ram_grant |=> fetch_ram_req && $stable(
      fetch_ram_addr
  ));

  fetch_ram_wait_cover :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_ram_req && !fetch_ram_grant);

  // reset values
  hw_reset_sva #(
      .WIDTH(9)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_state({
        !js_valid,
        job_kill == 4'd0,
        !rec_valid,
        !rec_done_valid,
        !fetch_alloc_valid,
        !fetch_ram_req,
        rd_data_valid == 10'd0,
        slots_used == 3'd0,
        slot_state == 8'd0
      })
  );

  // kill and configuration per slot
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      kill_until_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        job_kill[s] && any_busy[s] |=> job_kill[s]);

      kill_retiring_only :
      assert property (@(posedge clk) disable iff (!rst_n)
        job_kill[s] |-> slot_state[s*2+:2] == SLOT_RETIRING);

      config_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_state[s*2+:2] != SLOT_FREE && !(fetch_alloc_valid && alloc_ptr == s) |=>
          $stable(
          job_count[s*32+:32]
      ) && $stable(
          job_zlib[s]
      ));
    end
  endgenerate

  // a raised read request is counted busy by its client until the streamer takes it
  genvar c;
  generate
    for (c = 0; c < 10; c = c + 1) begin : g_client
      req_slot_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[c] |-> any_busy[rd_req_slot[c*2+:2]]);
    end
  endgenerate

endmodule

bind hw_job hw_job_sva u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_arready     (s_axil_arready),
    .aw_full            (u_regs.aw_full_q),
    .w_full             (u_regs.w_full_q),
    .ar_full            (u_regs.ar_full_q),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .js_valid           (js_valid),
    .js_ready           (js_ready),
    .js_slot            (js_slot),
    .job_kill           (job_kill),
    .chk_busy           (chk_busy),
    .inf_busy           (inf_busy),
    .stg_busy           (stg_busy),
    .hdr_busy           (hdr_busy),
    .dec_busy           (dec_busy),
    .flt_busy           (flt_busy),
    .rd_busy            (rd_busy),
    .wr_busy            (wr_busy),
    .job_count          (job_count),
    .job_zlib           (job_zlib),
    .rec_valid          (rec_valid),
    .rec_ready          (rec_ready),
    .rec_addr           (rec_addr),
    .rec_data           (rec_data),
    .rec_slot           (rec_slot),
    .rec_done_valid     (rec_done_valid),
    .rec_done_slot      (rec_done_slot),
    .fetch_alloc_valid  (fetch_alloc_valid),
    .fetch_alloc_aborted(fetch_alloc_aborted),
    .fetch_alloc_code   (fetch_alloc_code),
    .fetch_alloc_index  (fetch_alloc_index),
    .slots_used         (table_slots_used),
    .alloc_ptr          (u_slots.alloc_ptr_q[1:0]),
    .free_ptr           (u_slots.free_ptr_q[1:0]),
    .slot_state         (u_slots.state_q),
    .fetch_ram_req      (fetch_ram_req),
    .fetch_ram_grant    (fetch_ram_grant),
    .fetch_ram_addr     (fetch_ram_addr),
    .rd_data_valid      (rd_data_valid),
    .rd_req_valid       (rd_req_valid),
    .rd_req_slot        (rd_req_slot)
);

module hw_job_rr_sva #(
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire [WIDTH-1:0] rr_request,
    input wire             rr_advance,
    input wire [WIDTH-1:0] rr_grant
);

  // one grant, to a requester, whenever any requests
  rr_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rr_grant));

  rr_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rr_grant & ~rr_request) == '0);

  rr_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (rr_request != '0) == (rr_grant != '0));

  // a requester that keeps asking is granted within one round of advancing grants
  int wait_q[WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WIDTH; i++) wait_q[i] <= 0;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        if (!rr_request[i] || rr_grant[i]) wait_q[i] <= 0;
        else if (rr_advance) wait_q[i] <= wait_q[i] + 1;
      end
    end
  end

  generate
    for (genvar i = 0; i < WIDTH; i++) begin : g_wait
      rr_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] < WIDTH);
    end
  endgenerate

endmodule

bind hw_job_rr hw_job_rr_sva #(
    .WIDTH(WIDTH)
) u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rr_request(rr_request),
    .rr_advance(rr_advance),
    .rr_grant  (rr_grant)
);
