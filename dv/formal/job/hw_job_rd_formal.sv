module hw_job_rd_formal (
    clk,
    rd_req_valid,
    rd_req_beats,
    rd_req_slot,
    rd_data_ready,
    rd_stream_room,
    rd_bmi_open,
    job_kill,
    job_kill_next,
    m_axi_arready,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid
);

  `include "hw_orc_defs.vh"

  // the stream and the first engine are the clients that request; the bitmap reader and the
  // other engines stay idle, which keeps two of the per-client lists live
  localparam CLIENTS_USED = 2;
  localparam LAND_SLOTS = 16;
  localparam LAND_W = 4;
  localparam BEATS_W = 5;
  localparam BURSTS = 4;
  localparam BURST_W = 2;

  input logic clk;
  input logic [CLIENTS_USED-1:0] rd_req_valid;
  input logic [CLIENTS_USED*HW_RD_BEATS_W-1:0] rd_req_beats;
  input logic [CLIENTS_USED*HW_SLOT_W-1:0] rd_req_slot;
  input logic [HW_CLIENTS-1:0] rd_data_ready;
  input logic rd_stream_room;
  input logic [HW_SLOTS-1:0] rd_bmi_open;
  input logic [HW_SLOTS-1:0] job_kill;
  input logic [HW_SLOTS-1:0] job_kill_next;
  input logic m_axi_arready;
  input logic [3:0] m_axi_rid;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;

  logic rst_n;
  logic reset_done_q = 1'b0;
  logic [HW_SLOTS-1:0] rd_busy;
  logic [3:0] m_axi_arid;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;

  // one reset cycle, then run
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  // addresses and read data do not steer landing slots, so they are held at zero
  hw_job_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_req_valid  ({{(HW_CLIENTS - CLIENTS_USED) {1'b0}}, rd_req_valid}),
      .rd_req_ready  (),
      .rd_req_addr   ('0),
      .rd_req_beats  ({{((HW_CLIENTS - CLIENTS_USED) * HW_RD_BEATS_W) {1'b0}}, rd_req_beats}),
      .rd_req_slot   ({{((HW_CLIENTS - CLIENTS_USED) * HW_SLOT_W) {1'b0}}, rd_req_slot}),
      .rd_data_valid (),
      .rd_data_ready (rd_data_ready),
      .rd_stream_room(rd_stream_room),
      .rd_data       (),
      .rd_data_last  (),
      .rd_bmi_open   (rd_bmi_open),
      .job_kill      (job_kill),
      .job_kill_next (job_kill_next),
      .rd_busy       (rd_busy),
      .rd_err_valid  (),
      .rd_err_slot   (),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // memory model: bursts outstanding per read id, in address order, up to four per id
  logic [BURST_W:0] bursts_q[CLIENTS_USED];
  logic [BURST_W-1:0] burst_head_q[CLIENTS_USED];
  logic [3:0] burst_len_q[CLIENTS_USED][BURSTS];
  logic [3:0] burst_beat_q[CLIENTS_USED];
  logic ar_fire;
  logic r_fire;
  logic ar_id_used;
  logic r_id_used;
  logic [3:0] r_len;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign ar_id_used = (m_axi_arid < CLIENTS_USED);
  assign r_id_used = (m_axi_rid < CLIENTS_USED);
  assign r_len = burst_len_q[m_axi_rid[0]][burst_head_q[m_axi_rid[0]]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CLIENTS_USED; k++) begin
        bursts_q[k] <= '0;
        burst_head_q[k] <= '0;
        burst_beat_q[k] <= '0;
        for (int b = 0; b < BURSTS; b++) burst_len_q[k][b] <= '0;
      end
    end else begin
      for (int k = 0; k < CLIENTS_USED; k++) begin
        automatic logic push = ar_fire && (m_axi_arid == 4'(k));
        automatic logic pop = r_fire && (m_axi_rid == 4'(k)) && m_axi_rlast;
        bursts_q[k] <= bursts_q[k] + (BURST_W + 1)'(push) - (BURST_W + 1)'(pop);
        if (push) burst_len_q[k][BURST_W'(burst_head_q[k] + bursts_q[k][BURST_W-1:0])] <= m_axi_arlen[3:0];
        if (pop) burst_head_q[k] <= burst_head_q[k] + 1'b1;
        if (r_fire && (m_axi_rid == 4'(k))) burst_beat_q[k] <= m_axi_rlast ? '0 : burst_beat_q[k] + 1'b1;
      end
    end
  end

  // The memory takes an address only while it has room for the id, returns the beats of each
  // id in the order of its addresses and ends each burst on its last beat. It may interleave
  // ids, and it presents a beat only while rready is high, which the streamer holds from the
  // second cycle out of reset.
  m_ar_room :
  assume property (@(posedge clk) disable iff (!rst_n)
      !ar_fire || !ar_id_used || (bursts_q[m_axi_arid[0]] < BURSTS));
  m_r_ready :
  assume property (@(posedge clk) disable iff (!rst_n) !m_axi_rvalid || m_axi_rready);
  m_r_owned :
  assume property (@(posedge clk) disable iff (!rst_n)
      !m_axi_rvalid || (r_id_used && (bursts_q[m_axi_rid[0]] != '0)));
  m_r_last :
  assume property (@(posedge clk) disable iff (!rst_n)
      !m_axi_rvalid || (m_axi_rlast == (burst_beat_q[m_axi_rid[0]] == r_len)));

  // Clients ask for one to sixteen beats. The job table holds a kill until no unit is busy
  // with the job, and announces it one cycle ahead on job_kill_next, which stays set with it.
  logic [HW_SLOTS-1:0] kill_busy_q;
  logic [HW_SLOTS-1:0] kill_next_q;

  always_ff @(posedge clk) kill_busy_q <= {HW_SLOTS{rst_n}} & job_kill & rd_busy;
  always_ff @(posedge clk) kill_next_q <= {HW_SLOTS{rst_n}} & job_kill_next;

  m_kill_hold :
  assume property (@(posedge clk) disable iff (!rst_n) (kill_busy_q & ~job_kill) == '0);
  m_kill_announced :
  assume property (@(posedge clk) disable iff (!rst_n) (job_kill & ~kill_next_q) == '0);
  m_kill_next_held :
  assume property (@(posedge clk) disable iff (!rst_n) (job_kill & ~job_kill_next) == '0);

  generate
    for (genvar k = 0; k < CLIENTS_USED; k++) begin : g_client
      m_req_beats :
      assume property (@(posedge clk) disable iff (!rst_n) !rd_req_valid[k] ||
          ((rd_req_beats[k*HW_RD_BEATS_W+:HW_RD_BEATS_W] != '0) &&
           (rd_req_beats[k*HW_RD_BEATS_W+:HW_RD_BEATS_W] <= 5'd16)));
    end
  endgenerate

  // beats taken into and delivered out of every landing slot since it was allocated
  logic [BEATS_W-1:0] arrived_q[LAND_SLOTS];
  logic [BEATS_W-1:0] delivered_q[LAND_SLOTS];
  logic [LAND_SLOTS-1:0] lnd_alloc;
  logic [LAND_SLOTS-1:0] lnd_set;
  logic [LAND_SLOTS-1:0] lnd_release;
  logic take;
  logic [LAND_W-1:0] take_land;
  logic select;
  logic [LAND_W-1:0] select_land;
  logic [BEATS_W-1:0] select_count;
  logic release_ok;
  logic [BEATS_W-1:0] take_beats;
  logic [BEATS_W-1:0] select_beats;

  assign lnd_alloc = u_rd.u_land.rd_lnd_alloc_q;
  assign lnd_set = u_rd.u_land.rd_lnd_alloc_set;
  assign lnd_release = u_rd.u_land.rd_lnd_release;
  assign take = u_rd.u_land.rd_r_take;
  assign take_land = u_rd.u_land.rd_r_land;
  assign select = u_rd.u_land.rd_sel;
  assign select_land = u_rd.u_land.rd_sel_land;
  assign select_count = BEATS_W'(u_rd.u_land.rd_sel_count);

  always_comb begin
    release_ok = 1'b1;
    take_beats = '0;
    select_beats = '0;
    for (int i = 0; i < LAND_SLOTS; i++) begin
      if (lnd_release[i]) begin
        release_ok &= u_rd.u_land.rd_lnd_done_q[i] &&
            (arrived_q[i] == u_rd.u_land.rd_lnd_beats_q[i]) &&
            (u_rd.u_land.rd_lnd_dead_q[i] || (delivered_q[i] == u_rd.u_land.rd_lnd_beats_q[i]));
      end
      if (take_land == LAND_W'(i)) take_beats = u_rd.u_land.rd_lnd_beats_q[i];
      if (select_land == LAND_W'(i)) select_beats = u_rd.u_land.rd_lnd_beats_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAND_SLOTS; i++) begin
        arrived_q[i]   <= '0;
        delivered_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < LAND_SLOTS; i++) begin
        if (lnd_set[i]) begin
          arrived_q[i]   <= '0;
          delivered_q[i] <= '0;
        end else begin
          if (take && (take_land == LAND_W'(i))) arrived_q[i] <= arrived_q[i] + 1'b1;
          if (select && (select_land == LAND_W'(i))) delivered_q[i] <= delivered_q[i] + select_count;
        end
      end
    end
  end

  // class counts match the clients of the allocated slots
  logic [4:0] stream_slots;
  logic [4:0] engine_slots;
  logic [4:0] bitmap_slots;

  always_comb begin
    stream_slots = '0;
    engine_slots = '0;
    bitmap_slots = '0;
    for (int i = 0; i < LAND_SLOTS; i++) begin
      if (lnd_alloc[i]) begin
        if (u_rd.u_land.rd_lnd_client_q[i] == HW_CLIENT_STREAM) stream_slots += 1'b1;
        else if (u_rd.u_land.rd_lnd_client_q[i] == HW_CLIENT_BITMAP) bitmap_slots += 1'b1;
        else engine_slots += 1'b1;
      end
    end
  end

  l_class_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_rd.u_req.rd_stream_held_q == stream_slots) && (u_rd.u_req.rd_engine_held_q == engine_slots) &&
      (u_rd.u_req.rd_bitmap_held_q == bitmap_slots));

  // a slot is owned by one burst at a time and every accepted request gets one
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (lnd_set & lnd_alloc) == '0);
  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !u_rd.rd_alloc || (lnd_set != '0));
  a_ar_client :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_arvalid || ar_id_used);

  // every returned beat lands in its own burst's slot, within the burst
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_rd.u_land.rd_r_valid_q || u_rd.u_land.rd_r_id_ok);
  a_take_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !take ||
      (lnd_alloc[take_land] && (u_rd.u_land.rd_r_id_q == u_rd.u_land.rd_lnd_client_q[take_land]) &&
       (arrived_q[take_land] < take_beats)));
  a_take_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !take || (u_rd.u_land.rd_r_last_q == (arrived_q[take_land] + 1'b1 == take_beats)));

  // beats leave once each, after they arrived, and a slot is freed only when drained
  a_deliver_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) !select ||
      (lnd_alloc[select_land] && (delivered_q[select_land] + select_count <= arrived_q[select_land])));
  a_deliver_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !select || (delivered_q[select_land] + select_count <= select_beats));
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok);
  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_rd.u_land.rd_wr_valid_q && u_rd.u_land.rd_s1_valid_q));

  // reachability
  c_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(lnd_alloc) >= 6);
  c_dead_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (lnd_release & u_rd.u_land.rd_lnd_dead_q) != '0);
  c_live_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (lnd_release & ~u_rd.u_land.rd_lnd_dead_q) != '0);
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && (bursts_q[0] != '0) && (bursts_q[1] != '0) && (burst_beat_q[m_axi_rid[0] ^ 1'b1] != '0));

endmodule
