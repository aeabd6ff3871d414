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

  // an announced kill rises in the next cycle unless it is already high
  logic [HW_SLOTS-1:0] kill_prev_q;

  always_ff @(posedge clk) kill_prev_q <= {HW_SLOTS{rst_n}} & job_kill;

  m_kill_follows :
  assume property (@(posedge clk) disable iff (!rst_n) (kill_next_q & ~kill_prev_q & ~job_kill) == '0);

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

  // Lemmas for the induction. They tie the per-client order lists, the read address slice,
  // the memory model and the input register to the landing slots, so that every list
  // position, burst and beat in flight belongs to one slot.
  localparam LIST_DEPTH = 16;
  localparam POS_W = 4;
  localparam AR_W = HW_ID_W + HW_ALIGN_ADDR_W + 4;
  localparam REQ_W = HW_ALIGN_ADDR_W + HW_RD_BEATS_W + HW_SLOT_W;

  // read address slice entries
  logic ar_out_valid;
  logic ar_spare_valid;
  logic [AR_W-1:0] ar_out_entry;
  logic [AR_W-1:0] ar_spare_entry;
  logic [HW_ID_W-1:0] ar_out_client;
  logic [HW_ID_W-1:0] ar_spare_client;

  assign ar_out_valid = u_rd.u_req.u_ar_slice.out_valid_q;
  assign ar_spare_valid = !u_rd.u_req.u_ar_slice.spare_empty_q;
  assign ar_out_entry = u_rd.u_req.u_ar_slice.out_data_q;
  assign ar_spare_entry = u_rd.u_req.u_ar_slice.spare_data_q;
  assign ar_out_client = ar_out_entry[AR_W-1-:HW_ID_W];
  assign ar_spare_client = ar_spare_entry[AR_W-1-:HW_ID_W];

  l_address_clients :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ar_out_valid || (ar_out_client < CLIENTS_USED)) &&
      (!ar_spare_valid || (ar_spare_client < CLIENTS_USED)));

  l_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_rd.u_land.rd_r_valid_q || (u_rd.u_land.rd_r_id_q < CLIENTS_USED));

  // clients that never request keep their slices and lists empty
  generate
    for (genvar c = CLIENTS_USED; c < HW_CLIENTS; c++) begin : g_idle
      l_idle_client :
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_rd.u_req.g_slice[c].u_slice.u_skid.out_valid_q &&
          u_rd.u_req.g_slice[c].u_slice.u_skid.spare_empty_q &&
          (u_rd.u_land.g_order[c].u_arr_fifo.count_q == '0) &&
          (u_rd.u_land.g_order[c].u_del_fifo.count_q == '0));
    end
  endgenerate

  // fields and beat counts of every taken slot
  logic slot_fields_ok;
  logic slot_arrival_ok;
  logic slot_delivery_ok;

  always_comb begin
    slot_fields_ok = 1'b1;
    slot_arrival_ok = 1'b1;
    slot_delivery_ok = 1'b1;
    for (int i = 0; i < LAND_SLOTS; i++) begin
      automatic logic [BEATS_W-1:0] beats = u_rd.u_land.rd_lnd_beats_q[i];
      automatic logic [BEATS_W-1:0] arrived = arrived_q[i];
      automatic logic [BEATS_W-1:0] landed = u_rd.u_land.rd_lnd_arrived_q[i];
      automatic logic complete = (arrived == beats);
      if (lnd_alloc[i]) begin
        slot_fields_ok &= (u_rd.u_land.rd_lnd_client_q[i] < CLIENTS_USED) && (beats != '0) &&
            (beats <= BEATS_W'(HW_RD_MAX_BEATS));
        slot_arrival_ok &= (arrived <= beats) && (u_rd.u_land.rd_lnd_done_q[i] == complete) &&
            (landed == (complete ? arrived : {arrived[BEATS_W-1:1], 1'b0}));
        slot_delivery_ok &= (delivered_q[i] <= landed) &&
            (!u_rd.u_land.rd_lnd_deq_q[i] || u_rd.u_land.rd_lnd_dead_q[i] || (delivered_q[i] == beats));
      end
    end
  end

  l_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fields_ok);
  l_slot_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) slot_arrival_ok);
  l_slot_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) slot_delivery_ok);

  generate
    for (genvar k = 0; k < CLIENTS_USED; k++) begin : g_list
      localparam logic [HW_CLIENT_W-1:0] CLIENT = k;

      logic [POS_W-1:0] arr_rd;
      logic [POS_W-1:0] arr_wr;
      logic [POS_W:0] arr_count;
      logic [POS_W-1:0] del_rd;
      logic [POS_W-1:0] del_wr;
      logic [POS_W:0] del_count;
      logic [LAND_W-1:0] arr_word[LIST_DEPTH];
      logic [LAND_W-1:0] del_word[LIST_DEPTH];
      logic [REQ_W-1:0] req_out_entry;
      logic [REQ_W-1:0] req_spare_entry;

      assign arr_rd = u_rd.u_land.g_order[k].u_arr_fifo.rd_ptr_q;
      assign arr_wr = u_rd.u_land.g_order[k].u_arr_fifo.wr_ptr_q;
      assign arr_count = u_rd.u_land.g_order[k].u_arr_fifo.count_q;
      assign del_rd = u_rd.u_land.g_order[k].u_del_fifo.rd_ptr_q;
      assign del_wr = u_rd.u_land.g_order[k].u_del_fifo.wr_ptr_q;
      assign del_count = u_rd.u_land.g_order[k].u_del_fifo.count_q;
      assign req_out_entry = u_rd.u_req.g_slice[k].u_slice.u_skid.out_data_q;
      assign req_spare_entry = u_rd.u_req.g_slice[k].u_slice.u_skid.spare_data_q;

      for (genvar p = 0; p < LIST_DEPTH; p++) begin : g_word
        assign arr_word[p] = u_rd.u_land.g_order[k].u_arr_fifo.fifo_mem[p];
        assign del_word[p] = u_rd.u_land.g_order[k].u_del_fifo.fifo_mem[p];
      end

      // list heads and the beat held in the input register
      logic [LAND_W-1:0] arr_head;
      logic [LAND_W-1:0] del_head;
      logic arr_valid;
      logic del_valid;
      logic r_mine;
      logic r_last;
      logic r_inner;
      logic ar_out_mine;
      logic ar_spare_mine;
      logic [BEATS_W-1:0] head_beats;
      logic [BEATS_W-1:0] head_arrived;

      assign arr_head = arr_word[arr_rd];
      assign del_head = del_word[del_rd];
      assign arr_valid = (arr_count != '0);
      assign del_valid = (del_count != '0);
      assign r_mine = u_rd.u_land.rd_r_valid_q && (u_rd.u_land.rd_r_id_q == CLIENT);
      assign r_last = r_mine && u_rd.u_land.rd_r_last_q;
      assign r_inner = r_mine && !u_rd.u_land.rd_r_last_q;
      assign ar_out_mine = ar_out_valid && (ar_out_client == CLIENT);
      assign ar_spare_mine = ar_spare_valid && (ar_spare_client == CLIENT);
      assign head_beats = u_rd.u_land.rd_lnd_beats_q[arr_head];
      assign head_arrived = arrived_q[arr_head];

      // pointers and counts
      logic [LAND_SLOTS-1:0] arr_member;
      logic [LAND_SLOTS-1:0] del_member;

      always_comb begin
        for (int i = 0; i < LAND_SLOTS; i++) begin
          arr_member[i] = lnd_alloc[i] && (u_rd.u_land.rd_lnd_client_q[i] == CLIENT) &&
              !u_rd.u_land.rd_lnd_done_q[i];
          del_member[i] = lnd_alloc[i] && (u_rd.u_land.rd_lnd_client_q[i] == CLIENT) &&
              !u_rd.u_land.rd_lnd_deq_q[i];
        end
      end

      l_arrival_list :
      assert property (@(posedge clk) disable iff (!rst_n)
          (arr_wr == POS_W'(arr_rd + arr_count)) && (arr_count <= LIST_DEPTH) &&
          (arr_count == (POS_W + 1)'($countones(arr_member))));

      l_delivery_list :
      assert property (@(posedge clk) disable iff (!rst_n)
          (del_wr == POS_W'(del_rd + del_count)) && (del_count <= LIST_DEPTH) &&
          (del_count == (POS_W + 1)'($countones(del_member))));

      // every position of a list holds its own member slot, and only the head has beats counted
      logic arr_words_ok;
      logic del_words_ok;
      logic arr_distinct_ok;
      logic del_distinct_ok;
      logic [LIST_DEPTH-1:0] arr_used;
      logic [LIST_DEPTH-1:0] del_used;

      always_comb begin
        arr_words_ok = 1'b1;
        del_words_ok = 1'b1;
        for (int p = 0; p < LIST_DEPTH; p++) begin
          arr_used[p] = ({1'b0, POS_W'(POS_W'(p) - arr_rd)} < arr_count);
          del_used[p] = ({1'b0, POS_W'(POS_W'(p) - del_rd)} < del_count);
          if (arr_used[p]) begin
            arr_words_ok &= arr_member[arr_word[p]] &&
                ((POS_W'(p) == arr_rd) || (arrived_q[arr_word[p]] == '0));
          end
          if (del_used[p]) begin
            del_words_ok &= del_member[del_word[p]] &&
                ((POS_W'(p) == del_rd) || (delivered_q[del_word[p]] == '0));
          end
        end
        arr_distinct_ok = 1'b1;
        del_distinct_ok = 1'b1;
        for (int p = 0; p < LIST_DEPTH; p++) begin
          for (int q = p + 1; q < LIST_DEPTH; q++) begin
            if (arr_used[p] && arr_used[q]) arr_distinct_ok &= (arr_word[p] != arr_word[q]);
            if (del_used[p] && del_used[q]) del_distinct_ok &= (del_word[p] != del_word[q]);
          end
        end
      end

      l_arrival_words :
      assert property (@(posedge clk) disable iff (!rst_n) arr_words_ok);
      l_arrival_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) arr_distinct_ok);
      l_delivery_words :
      assert property (@(posedge clk) disable iff (!rst_n) del_words_ok);
      l_delivery_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) del_distinct_ok);

      // beat counters of the list heads
      l_arrival_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_rd.u_land.rd_arr_beat_q[k] == (arr_valid ? head_arrived : '0));

      l_delivery_head :
      assert property (@(posedge clk) disable iff (!rst_n) del_valid ?
          ((u_rd.u_land.rd_del_beat_q[k] == delivered_q[del_head]) && !u_rd.u_land.rd_del_beat_q[k][0] &&
           (u_rd.u_land.rd_del_beat_q[k] < u_rd.u_land.rd_lnd_beats_q[del_head])) :
          (u_rd.u_land.rd_del_beat_q[k] == '0));

      // The arrival list holds, in order, the slot whose last beat waits in the input register,
      // the bursts the memory holds and the entries of the read address slice.
      logic [POS_W-1:0] burst_base;
      logic [POS_W-1:0] ar_base;
      logic burst_lengths_ok;

      assign burst_base = POS_W'(arr_rd + r_last);
      assign ar_base = POS_W'(burst_base + bursts_q[k]);

      always_comb begin
        burst_lengths_ok = 1'b1;
        for (int j = 0; j < BURSTS; j++) begin
          if (j < bursts_q[k]) begin
            burst_lengths_ok &= (u_rd.u_land.rd_lnd_beats_q[arr_word[POS_W'(burst_base + j)]] ==
                BEATS_W'(burst_len_q[k][BURST_W'(burst_head_q[k] + j)]) + 1'b1);
          end
        end
        if (ar_out_mine) begin
          burst_lengths_ok &= (u_rd.u_land.rd_lnd_beats_q[arr_word[ar_base]] ==
              BEATS_W'(ar_out_entry[3:0]) + 1'b1);
        end
        if (ar_spare_mine) begin
          burst_lengths_ok &= (u_rd.u_land.rd_lnd_beats_q[arr_word[POS_W'(ar_base + ar_out_mine)]] ==
              BEATS_W'(ar_spare_entry[3:0]) + 1'b1);
        end
      end

      l_bursts :
      assert property (@(posedge clk) disable iff (!rst_n) (bursts_q[k] <= BURSTS) &&
          (arr_count == (POS_W + 1)'(r_last) + (POS_W + 1)'(bursts_q[k]) + (POS_W + 1)'(ar_out_mine) +
           (POS_W + 1)'(ar_spare_mine)));

      l_burst_lengths :
      assert property (@(posedge clk) disable iff (!rst_n) burst_lengths_ok);

      l_burst_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
          r_last ? ((burst_beat_q[k] == '0) && (head_arrived + 1'b1 == head_beats)) :
          r_inner ? ((bursts_q[k] != '0) && (BEATS_W'(burst_beat_q[k]) == head_arrived + 1'b1) &&
                     (head_arrived + 1'b1 < head_beats)) :
          (BEATS_W'(burst_beat_q[k]) == (arr_valid ? head_arrived : '0)));

      // requests wait in the client's slice with one to sixteen beats
      l_request_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!u_rd.u_req.g_slice[k].u_slice.u_skid.out_valid_q ||
           ((req_out_entry[HW_SLOT_W+:HW_RD_BEATS_W] != '0) &&
            (req_out_entry[HW_SLOT_W+:HW_RD_BEATS_W] <= 5'd16))) &&
          (u_rd.u_req.g_slice[k].u_slice.u_skid.spare_empty_q ||
           ((req_spare_entry[HW_SLOT_W+:HW_RD_BEATS_W] != '0) &&
            (req_spare_entry[HW_SLOT_W+:HW_RD_BEATS_W] <= 5'd16))));
    end
  endgenerate

  // Output register and kills. A beat of a killed job never reaches a client, a dead slot is
  // never selected, and a job reads as idle only when none of its slots or beats remain.
  localparam OUTQ_DEPTH = HW_RD_SKID - 1;
  localparam OUTQ_PTR_W = 3;

  logic [HW_CLIENTS-1:0] out_valid;
  logic [HW_SLOT_W-1:0] out_job;
  logic out_full;
  logic [OUTQ_PTR_W-1:0] outq_rd;
  logic [OUTQ_PTR_W:0] outq_count;
  logic [OUTQ_PTR_W:0] outq_end;
  logic [HW_SLOT_W-1:0] outq_job[OUTQ_DEPTH];
  logic [OUTQ_DEPTH-1:0] outq_used;
  logic [OUTQ_PTR_W:0] s1_beats;
  logic [OUTQ_PTR_W:0] s2_beats;
  logic [OUTQ_PTR_W:0] s3_beats;

  assign out_valid = u_rd.u_land.rd_out_valid_q;
  assign out_job = u_rd.u_land.rd_out_job_q;
  assign out_full = (out_valid != '0);
  assign outq_rd = u_rd.u_land.u_outq.rd_ptr_q;
  assign outq_count = u_rd.u_land.u_outq.count_q;
  assign outq_end = (OUTQ_PTR_W + 1)'(outq_rd) + outq_count;
  assign s1_beats = u_rd.u_land.rd_s1_valid_q ? (u_rd.u_land.rd_s1_two_q ? 4'd2 : 4'd1) : 4'd0;
  assign s2_beats = u_rd.u_land.rd_s2_valid_q ? (u_rd.u_land.rd_s2_two_q ? 4'd2 : 4'd1) : 4'd0;
  assign s3_beats = u_rd.u_land.rd_s3_valid_q ? 4'd1 : 4'd0;

  generate
    for (genvar p = 0; p < OUTQ_DEPTH; p++) begin : g_outq
      assign outq_job[p] = u_rd.u_land.u_outq.fifo_mem[p][1+:HW_SLOT_W];
      assign outq_used[p] = ((p >= outq_rd) ? (OUTQ_PTR_W + 1)'(p - outq_rd) :
                             (OUTQ_PTR_W + 1)'(p + OUTQ_DEPTH - outq_rd)) < outq_count;
    end
  endgenerate

  a_out_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) ((out_valid & (out_valid - 1'b1)) == '0));
  a_out_live :
  assert property (@(posedge clk) disable iff (!rst_n) !out_full || !job_kill[out_job]);
  // the job of a held beat had no kill announced in the cycle before
  l_out_announced :
  assert property (@(posedge clk) disable iff (!rst_n) !out_full || !kill_next_q[out_job]);
  a_dead_unselected :
  assert property (@(posedge clk) disable iff (!rst_n) !select || !u_rd.u_land.rd_lnd_dead_q[select_land]);
  a_outq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_rd.u_land.rd_push || u_rd.u_land.rd_outq_in_ready);

  // a slot of a killed job is marked dead in the next cycle
  logic [LAND_SLOTS-1:0] slot_killed_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LAND_SLOTS; i++) begin
      slot_killed_q[i] <= lnd_alloc[i] && job_kill[u_rd.u_land.rd_lnd_job_q[i]];
    end
  end

  a_killed_dead :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_killed_q & ~u_rd.u_land.rd_lnd_dead_q) == '0);

  // the stages after select hold at most one line, and the credit bounds the beats in flight
  l_pipe_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_rd.u_land.rd_s2_valid_q && u_rd.u_land.rd_s2_two_q && u_rd.u_land.rd_s1_valid_q) &&
      !(u_rd.u_land.rd_s3_valid_q && u_rd.u_land.rd_s2_valid_q) &&
      (!u_rd.u_land.rd_s3_valid_q || u_rd.u_land.rd_s2_two_q) &&
      (u_rd.u_land.rd_inflight_q == s1_beats + s2_beats + s3_beats) && (outq_count <= OUTQ_DEPTH) &&
      (outq_rd < OUTQ_DEPTH) && ((OUTQ_PTR_W + 1)'(u_rd.u_land.u_outq.wr_ptr_q) ==
       ((outq_end >= OUTQ_DEPTH) ? outq_end - OUTQ_DEPTH : outq_end)) &&
      (outq_count + u_rd.u_land.rd_inflight_q + out_full <= HW_RD_SKID));

  // busy covers every slot and beat of the job
  generate
    for (genvar j = 0; j < HW_SLOTS; j++) begin : g_job
      logic [OUTQ_PTR_W:0] queued;
      logic [OUTQ_PTR_W:0] staged;
      logic slot_held;

      always_comb begin
        queued = '0;
        for (int p = 0; p < OUTQ_DEPTH; p++) begin
          if (outq_used[p] && (outq_job[p] == HW_SLOT_W'(j))) queued += 1'b1;
        end
        slot_held = 1'b0;
        for (int i = 0; i < LAND_SLOTS; i++) begin
          if (lnd_alloc[i] && (u_rd.u_land.rd_lnd_job_q[i] == HW_SLOT_W'(j))) slot_held = 1'b1;
        end
      end

      assign staged = ((u_rd.u_land.rd_s1_job_q == HW_SLOT_W'(j)) ? s1_beats : '0) +
          ((u_rd.u_land.rd_s2_job_q == HW_SLOT_W'(j)) ? s2_beats + s3_beats : '0);

      l_pipe_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_rd.u_land.rd_pipe_count_q[j] == staged + queued);

      a_busy_covers :
      assert property (@(posedge clk) disable iff (!rst_n) rd_busy[j] ||
          (!slot_held && (staged == '0) && (queued == '0) && !(out_full && (out_job == HW_SLOT_W'(j)))));
    end
  endgenerate

  // Order to the clients. Every selected beat carries a number counted per client and job,
  // and the flag of the last beat of its slot, both taken at select. A beat leaves the output
  // register to its client, or is dropped for a kill, in the order of those numbers.
  localparam SEQ_W = 4;
  localparam LINE_BEATS = 2;

  logic [SEQ_W-1:0] select_seq_q[CLIENTS_USED][HW_SLOTS];
  logic [SEQ_W-1:0] retire_seq_q[CLIENTS_USED][HW_SLOTS];
  logic [SEQ_W-1:0] s1_seq_q;
  logic [SEQ_W-1:0] s2_seq_q;
  logic [SEQ_W-1:0] queue_seq_q[OUTQ_DEPTH];
  logic [SEQ_W-1:0] out_seq_q;
  logic [LINE_BEATS-1:0] s1_final_q;
  logic [LINE_BEATS-1:0] s2_final_q;
  logic queue_final_q[OUTQ_DEPTH];
  logic out_final_q;
  logic [HW_CLIENT_W-1:0] select_client;
  logic [HW_SLOT_W-1:0] select_job;
  logic [HW_CLIENT_W-1:0] out_client;
  logic [HW_CLIENT_W-1:0] outq_client;
  logic [HW_SLOT_W-1:0] outq_head_job;
  logic [SEQ_W-1:0] select_seq;
  logic [SEQ_W-1:0] push_seq;
  logic push_final;
  logic out_retire;
  logic outq_drop;
  logic out_taken;
  logic [HW_CLIENT_W-1:0] outq_entry_client[OUTQ_DEPTH];
  logic outq_entry_last[OUTQ_DEPTH];

  generate
    for (genvar p = 0; p < OUTQ_DEPTH; p++) begin : g_entry
      assign outq_entry_client[p] = u_rd.u_land.u_outq.fifo_mem[p][HW_SLOT_W+1+:HW_CLIENT_W];
      assign outq_entry_last[p] = u_rd.u_land.u_outq.fifo_mem[p][0];
    end
  endgenerate

  assign select_client = u_rd.u_land.rd_sel_client;
  assign select_job = u_rd.u_land.rd_sel_job;
  assign outq_client = u_rd.u_land.rd_outq_client;
  assign outq_head_job = u_rd.u_land.rd_outq_job;
  assign out_taken = ((out_valid & rd_data_ready) != '0);
  assign out_retire = out_full && (out_taken || u_rd.u_land.rd_out_killed);
  assign outq_drop = u_rd.u_land.rd_outq_pop && u_rd.u_land.rd_outq_killed;
  assign push_seq = u_rd.u_land.rd_s3_valid_q ? s2_seq_q + 1'b1 : s2_seq_q;
  assign push_final = u_rd.u_land.rd_s3_valid_q ? s2_final_q[1] : s2_final_q[0];

  always_comb begin
    out_client = '0;
    for (int c = 0; c < HW_CLIENTS; c++) begin
      if (out_valid[c]) out_client = HW_CLIENT_W'(c);
    end
    select_seq = '0;
    for (int k = 0; k < CLIENTS_USED; k++) begin
      if (select_client == HW_CLIENT_W'(k)) select_seq = select_seq_q[k][select_job];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CLIENTS_USED; k++) begin
        for (int j = 0; j < HW_SLOTS; j++) begin
          select_seq_q[k][j] <= '0;
          retire_seq_q[k][j] <= '0;
        end
      end
    end else begin
      for (int k = 0; k < CLIENTS_USED; k++) begin
        for (int j = 0; j < HW_SLOTS; j++) begin
          if (select && (select_client == HW_CLIENT_W'(k)) && (select_job == HW_SLOT_W'(j))) begin
            select_seq_q[k][j] <= select_seq_q[k][j] + SEQ_W'(select_count);
          end
          retire_seq_q[k][j] <= retire_seq_q[k][j] +
              SEQ_W'(out_retire && (out_client == HW_CLIENT_W'(k)) && (out_job == HW_SLOT_W'(j))) +
              SEQ_W'(outq_drop && (outq_client == HW_CLIENT_W'(k)) && (outq_head_job == HW_SLOT_W'(j)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      s1_seq_q <= select_seq;
      s1_final_q <= {u_rd.u_land.rd_sel_beat + 5'd2 == select_beats, u_rd.u_land.rd_sel_beat + 5'd1 == select_beats};
    end
    if (u_rd.u_land.rd_s1_valid_q) begin
      s2_seq_q <= s1_seq_q;
      s2_final_q <= s1_final_q;
    end
    if (u_rd.u_land.rd_push && u_rd.u_land.rd_outq_in_ready) begin
      queue_seq_q[u_rd.u_land.u_outq.wr_ptr_q] <= push_seq;
      queue_final_q[u_rd.u_land.u_outq.wr_ptr_q] <= push_final;
    end
    if (u_rd.u_land.rd_out_load) begin
      out_seq_q <= queue_seq_q[outq_rd];
      out_final_q <= queue_final_q[outq_rd];
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_taken || (out_client >= CLIENTS_USED) ||
      (out_seq_q == retire_seq_q[out_client[0]][out_job]));
  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n) !out_taken || (u_rd.u_land.rd_out_last_q == out_final_q));

  // a beat is dropped only for a job whose kill is high in the next cycle
  logic [HW_SLOTS-1:0] dropped_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < HW_SLOTS; j++) begin
      dropped_q[j] <= rst_n && ((outq_drop && (outq_head_job == HW_SLOT_W'(j))) ||
          (out_full && !out_taken && u_rd.u_land.rd_out_killed && (out_job == HW_SLOT_W'(j))));
    end
  end

  a_drop_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (dropped_q & ~job_kill) == '0);

  // Every beat between select and its client, oldest first, carries the next number of its
  // client and job and the last flag of its own beat.
  logic order_ok;
  logic final_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int k = 0; k < CLIENTS_USED; k++) begin
      for (int j = 0; j < HW_SLOTS; j++) begin
        automatic logic [SEQ_W-1:0] next = retire_seq_q[k][j];
        automatic logic [HW_CLIENT_W-1:0] client = HW_CLIENT_W'(k);
        automatic logic [HW_SLOT_W-1:0] job = HW_SLOT_W'(j);
        if (out_full && (out_client == client) && (out_job == job)) begin
          order_ok &= (out_seq_q == next);
          next += 1'b1;
        end
        for (int n = 0; n < OUTQ_DEPTH; n++) begin
          automatic int p = (outq_rd + n) % OUTQ_DEPTH;
          if ((n < outq_count) && (outq_entry_client[p] == client) && (outq_job[p] == job)) begin
            order_ok &= (queue_seq_q[p] == next);
            next += 1'b1;
          end
        end
        if (u_rd.u_land.rd_s3_valid_q && (u_rd.u_land.rd_s2_client_q == client) &&
            (u_rd.u_land.rd_s2_job_q == job)) begin
          order_ok &= (s2_seq_q + 1'b1 == next);
          next += 1'b1;
        end
        if (u_rd.u_land.rd_s2_valid_q && (u_rd.u_land.rd_s2_client_q == client) &&
            (u_rd.u_land.rd_s2_job_q == job)) begin
          order_ok &= (s2_seq_q == next);
          next += SEQ_W'(s2_beats);
        end
        if (u_rd.u_land.rd_s1_valid_q && (u_rd.u_land.rd_s1_client_q == client) &&
            (u_rd.u_land.rd_s1_job_q == job)) begin
          order_ok &= (s1_seq_q == next);
          next += SEQ_W'(s1_beats);
        end
        order_ok &= (select_seq_q[k][j] == next);
      end
    end
    final_ok = (!out_full || (u_rd.u_land.rd_out_last_q == out_final_q)) &&
        (!u_rd.u_land.rd_s1_valid_q ||
         (((u_rd.u_land.rd_s1_last_q && !u_rd.u_land.rd_s1_two_q) == s1_final_q[0]) &&
          (!u_rd.u_land.rd_s1_two_q || (u_rd.u_land.rd_s1_last_q == s1_final_q[1])))) &&
        (!u_rd.u_land.rd_s2_valid_q ||
         ((u_rd.u_land.rd_s2_last_q && !u_rd.u_land.rd_s2_two_q) == s2_final_q[0])) &&
        (!(u_rd.u_land.rd_s2_valid_q || u_rd.u_land.rd_s3_valid_q) || !u_rd.u_land.rd_s2_two_q ||
         (u_rd.u_land.rd_s2_last_q == s2_final_q[1]));
    for (int p = 0; p < OUTQ_DEPTH; p++) begin
      if (outq_used[p]) final_ok &= (outq_entry_last[p] == queue_final_q[p]);
    end
  end

  l_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  l_order_last :
  assert property (@(posedge clk) disable iff (!rst_n) final_ok);

  // reachability
  c_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(lnd_alloc) >= 6);
  c_dead_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (lnd_release & u_rd.u_land.rd_lnd_dead_q) != '0);
  c_live_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (lnd_release & ~u_rd.u_land.rd_lnd_dead_q) != '0);
  c_out_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_full && job_kill_next[out_job] && ((out_valid & rd_data_ready) == '0));
  c_queue_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) outq_drop);
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && (bursts_q[0] != '0) && (bursts_q[1] != '0) && (burst_beat_q[m_axi_rid[0] ^ 1'b1] != '0));

endmodule
