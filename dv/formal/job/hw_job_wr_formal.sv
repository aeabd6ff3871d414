module hw_job_wr_formal (
    clk,
    cfg_out_addr,
    cfg_out_cap,
    cfg_bmo_addr,
    cfg_bmo_en,
    cfg_count,
    job_start,
    ob_valid,
    ob_bytes,
    ob_slot,
    ob_eoj,
    bb_valid,
    bb_bytes,
    bb_slot,
    bb_eoj,
    rec_valid,
    rec_addr,
    rec_slot,
    job_kill,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid
);

  `include "hw_orc_defs.vh"

  localparam BUFFERS = 2;
  localparam BUF_OUTPUT = 0;
  localparam BUF_BITMAP = 1;
  localparam COUNT_W = 6;
  localparam WINDOW_W = HW_ALIGN_ADDR_W + 1;
  localparam HALF_FREE = 2'd0;
  localparam HALF_FILL = 2'd1;
  localparam HALF_QUEUED = 2'd2;
  localparam HALF_DRAIN = 2'd3;
  localparam SRC_OUTPUT = 2'd0;
  localparam SRC_BITMAP = 2'd1;
  localparam SRC_RECORD = 2'd2;
  localparam WQ_DEPTH = 8;
  localparam WQ_PTR_W = 3;
  localparam WFIFO_DEPTH = 3;
  localparam WFIFO_PTR_W = 2;
  localparam LAST_BIT = HW_DATA_W + HW_STRB_W;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_W = 4;
  localparam LEN_W = 5;

  input logic clk;
  input logic [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] cfg_out_addr;
  input logic [HW_SLOTS*HW_COUNT_W-1:0] cfg_out_cap;
  input logic [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] cfg_bmo_addr;
  input logic [HW_SLOTS-1:0] cfg_bmo_en;
  input logic [HW_SLOTS*HW_COUNT_W-1:0] cfg_count;
  input logic [HW_SLOTS-1:0] job_start;
  input logic ob_valid;
  input logic [6:0] ob_bytes;
  input logic [HW_SLOT_W-1:0] ob_slot;
  input logic ob_eoj;
  input logic bb_valid;
  input logic [6:0] bb_bytes;
  input logic [HW_SLOT_W-1:0] bb_slot;
  input logic bb_eoj;
  input logic rec_valid;
  input logic [HW_ALIGN_ADDR_W-1:0] rec_addr;
  input logic [HW_SLOT_W-1:0] rec_slot;
  input logic [HW_SLOTS-1:0] job_kill;
  input logic m_axi_awready;
  input logic m_axi_wready;
  input logic [3:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;

  logic rst_n;
  logic reset_done_q = 1'b0;
  logic rec_ready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic ob_ready;
  logic bb_ready;
  logic wr_eoj_valid;
  logic [HW_SLOT_W-1:0] wr_eoj_slot;
  logic [HW_SLOTS-1:0] wr_busy;

  // one reset cycle, then run
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  // A slot's fields are taken in the reset cycle and again at each job start of the slot,
  // and held in between as the job table does.
  logic [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_out_addr;
  logic [HW_SLOTS*HW_COUNT_W-1:0] job_out_cap;
  logic [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmo_addr;
  logic [HW_SLOTS-1:0] job_bmo_en;
  logic [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  logic [HW_ALIGN_ADDR_W-1:0] out_base[HW_SLOTS];
  logic [HW_COUNT_W-1:0] out_cap[HW_SLOTS];
  logic [HW_ALIGN_ADDR_W-1:0] bmo_base[HW_SLOTS];
  logic [HW_COUNT_W-1:0] count[HW_SLOTS];

  logic [HW_SLOTS-1:0] start;

  assign start = job_start & {HW_SLOTS{rst_n}};

  always_ff @(posedge clk) begin
    for (int s = 0; s < HW_SLOTS; s++) begin
      if (!reset_done_q || start[s]) begin
        job_out_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] <= cfg_out_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
        job_out_cap[s*HW_COUNT_W+:HW_COUNT_W] <= cfg_out_cap[s*HW_COUNT_W+:HW_COUNT_W];
        job_bmo_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] <= cfg_bmo_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
        job_bmo_en[s] <= cfg_bmo_en[s];
        job_count[s*HW_COUNT_W+:HW_COUNT_W] <= cfg_count[s*HW_COUNT_W+:HW_COUNT_W];
      end
    end
  end

  generate
    for (genvar s = 0; s < HW_SLOTS; s++) begin : g_cfg
      assign out_base[s] = job_out_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
      assign out_cap[s] = job_out_cap[s*HW_COUNT_W+:HW_COUNT_W];
      assign bmo_base[s] = job_bmo_addr[s*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
      assign count[s] = job_count[s*HW_COUNT_W+:HW_COUNT_W];
    end
  endgenerate

  // beat data and records do not steer the writers, so they are held at zero
  hw_job_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_out_addr    (job_out_addr),
      .job_out_cap     (job_out_cap),
      .job_bmo_addr    (job_bmo_addr),
      .job_bmo_en      (job_bmo_en),
      .job_count       (job_count),
      .ob_valid        (ob_valid),
      .ob_ready        (ob_ready),
      .ob_data         ('0),
      .ob_bytes        (ob_bytes),
      .ob_slot         (ob_slot),
      .ob_eoj          (ob_eoj),
      .ob_values       ('0),
      .ob_rows         ('0),
      .bb_valid        (bb_valid),
      .bb_ready        (bb_ready),
      .bb_data         ('0),
      .bb_bytes        (bb_bytes),
      .bb_slot         (bb_slot),
      .bb_eoj          (bb_eoj),
      .wr_eoj_valid    (wr_eoj_valid),
      .wr_eoj_slot     (wr_eoj_slot),
      .wr_eoj_values   (),
      .wr_eoj_rows     (),
      .wr_eoj_out_bytes(),
      .wr_eoj_bmo_bytes(),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_addr        (rec_addr),
      .rec_data        ('0),
      .rec_slot        (rec_slot),
      .rec_done_valid  (),
      .rec_done_slot   (),
      .rec_done_err    (),
      .job_kill        (job_kill),
      .wr_busy         (wr_busy),
      .wr_err_valid    (),
      .wr_err_slot     (),
      .wr_err_code     (),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (),
      .m_axi_wstrb     (),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    ()
  );

  // windows in beats from the base, ceil(bytes / 64)
  logic [HW_COUNT_W-1:0] bmo_bytes[HW_SLOTS];
  logic [HW_COUNT_W-1:0] window_bytes[BUFFERS][HW_SLOTS];
  logic [WINDOW_W-1:0] window_beats[BUFFERS][HW_SLOTS];
  logic [HW_ALIGN_ADDR_W-1:0] window_base[BUFFERS][HW_SLOTS];
  logic window_on[BUFFERS][HW_SLOTS];

  always_comb begin
    for (int s = 0; s < HW_SLOTS; s++) begin
      bmo_bytes[s] = job_bmo_en[s] ? (count[s] >> 3) + HW_COUNT_W'(count[s][2:0] != '0) : '0;
      window_bytes[BUF_OUTPUT][s] = out_cap[s];
      window_bytes[BUF_BITMAP][s] = bmo_bytes[s];
      window_base[BUF_OUTPUT][s] = out_base[s];
      window_base[BUF_BITMAP][s] = bmo_base[s];
      window_on[BUF_OUTPUT][s] = 1'b1;
      window_on[BUF_BITMAP][s] = job_bmo_en[s];
      for (int b = 0; b < BUFFERS; b++) begin
        window_beats[b][s] = WINDOW_W'((HW_COUNT_W + 1)'(window_bytes[b][s]) + 7'd63 >> 6);
      end
    end
  end

  // The descriptor check rejects a window that runs past 2^40, so no window wraps.
  generate
    for (genvar s = 0; s < HW_SLOTS; s++) begin : g_window
      m_out_window :
      assume property (@(posedge clk)
          WINDOW_W'(out_base[s]) + window_beats[BUF_OUTPUT][s] <= WINDOW_W'(1) << HW_ALIGN_ADDR_W);
      m_bmo_window :
      assume property (@(posedge clk) !job_bmo_en[s] ||
          (WINDOW_W'(bmo_base[s]) + window_beats[BUF_BITMAP][s] <= WINDOW_W'(1) << HW_ALIGN_ADDR_W));
    end
  endgenerate

  // Job life per slot. A job has ended once the writers report its end of job or it is
  // killed, and its end-of-job tokens close its output and bitmap streams.
  logic [HW_SLOTS-1:0] ended_q;
  logic [HW_SLOTS-1:0] ob_closed_q;
  logic [HW_SLOTS-1:0] bb_closed_q;
  logic [HW_SLOTS-1:0] kill_busy_q;
  logic [HW_SLOTS-1:0] kill_token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
      ob_closed_q <= '0;
      bb_closed_q <= '0;
      kill_busy_q <= '0;
      kill_token_q <= '0;
    end else begin
      for (int s = 0; s < HW_SLOTS; s++) begin
        automatic logic ob_mine = ob_valid && (ob_slot == HW_SLOT_W'(s));
        automatic logic bb_mine = bb_valid && (bb_slot == HW_SLOT_W'(s));
        ended_q[s] <= !start[s] && (ended_q[s] || job_kill[s] || (wr_eoj_valid && (wr_eoj_slot == HW_SLOT_W'(s))));
        ob_closed_q[s] <= !start[s] && (ob_closed_q[s] || (ob_mine && ob_ready && ob_eoj));
        bb_closed_q[s] <= !start[s] && (bb_closed_q[s] || (bb_mine && bb_ready && bb_eoj));
        kill_busy_q[s] <= job_kill[s] && wr_busy[s];
        kill_token_q[s] <= job_kill[s] && (ob_mine || bb_mine);
      end
    end
  end

  // The job table starts a job only in a slot that has ended and is idle, and holds a kill
  // until the slot has been idle for a cycle. hw_flt sends nothing after a job's end of
  // job, nothing of an ended job once its kill is released, and keeps a killed job's token
  // counted in its own busy, so the kill is still high in the cycle after the token.
  m_start :
  assume property (@(posedge clk) disable iff (!rst_n) (start & ~(ended_q & ~wr_busy & ~job_kill)) == '0);
  m_kill_hold :
  assume property (@(posedge clk) disable iff (!rst_n) (kill_busy_q & ~job_kill) == '0);
  m_kill_token :
  assume property (@(posedge clk) disable iff (!rst_n) (kill_token_q & ~job_kill) == '0);
  m_ob_token :
  assume property (@(posedge clk) disable iff (!rst_n) !ob_valid ||
      (!ob_closed_q[ob_slot] && (!ended_q[ob_slot] || job_kill[ob_slot])));
  m_bb_token :
  assume property (@(posedge clk) disable iff (!rst_n) !bb_valid ||
      (!bb_closed_q[bb_slot] && (!ended_q[bb_slot] || job_kill[bb_slot])));

  // buffer state, one row per writer
  logic [1:0] half_state[BUFFERS][2];
  logic [HW_SLOT_W-1:0] half_slot[BUFFERS][2];
  logic [COUNT_W-1:0] half_count[BUFFERS][2];
  logic [HW_ALIGN_ADDR_W-1:0] half_addr[BUFFERS][2];
  logic [BUFFERS-1:0] fill_half;
  logic [BUFFERS-1:0] job_valid;
  logic [HW_SLOT_W-1:0] job_slot[BUFFERS];
  logic [HW_ALIGN_ADDR_W-1:0] job_next[BUFFERS];
  logic [HW_COUNT_W:0] job_room[BUFFERS];
  logic [BUFFERS-1:0] take_beat;
  logic [BUFFERS-1:0] take_end;
  logic [BUFFERS-1:0] room_short;
  logic [HW_SLOT_W-1:0] take_slot[BUFFERS];
  logic [6:0] take_bytes[BUFFERS];

  generate
    for (genvar h = 0; h < 2; h++) begin : g_half
      assign half_state[BUF_OUTPUT][h] = u_wr.u_obuf.wb_state_q[h];
      assign half_slot[BUF_OUTPUT][h] = u_wr.u_obuf.wb_slot_q[h];
      assign half_count[BUF_OUTPUT][h] = u_wr.u_obuf.wb_count_q[h];
      assign half_addr[BUF_OUTPUT][h] = u_wr.u_obuf.wb_addr_q[h];
      assign half_state[BUF_BITMAP][h] = u_wr.u_bbuf.wb_state_q[h];
      assign half_slot[BUF_BITMAP][h] = u_wr.u_bbuf.wb_slot_q[h];
      assign half_count[BUF_BITMAP][h] = COUNT_W'(u_wr.u_bbuf.wb_count_q[h]);
      assign half_addr[BUF_BITMAP][h] = u_wr.u_bbuf.wb_addr_q[h];
    end
  endgenerate

  assign fill_half = {u_wr.u_bbuf.wb_fill_q, u_wr.u_obuf.wb_fill_q};
  assign job_valid = {u_wr.u_bbuf.wb_job_valid_q, u_wr.u_obuf.wb_job_valid_q};
  assign job_slot[BUF_OUTPUT] = u_wr.u_obuf.wb_job_slot_q;
  assign job_slot[BUF_BITMAP] = u_wr.u_bbuf.wb_job_slot_q;
  assign job_next[BUF_OUTPUT] = u_wr.u_obuf.wb_next_addr_q;
  assign job_next[BUF_BITMAP] = u_wr.u_bbuf.wb_next_addr_q;
  assign job_room[BUF_OUTPUT] = u_wr.u_obuf.wb_room_q;
  assign job_room[BUF_BITMAP] = u_wr.u_bbuf.wb_room_q;
  assign take_beat = {u_wr.u_bbuf.wb_beat, u_wr.u_obuf.wb_beat};
  assign take_end = {u_wr.u_bbuf.wb_end, u_wr.u_obuf.wb_end};
  assign room_short = {u_wr.u_bbuf.wb_room_short, u_wr.u_obuf.wb_room_short};
  assign take_slot[BUF_OUTPUT] = u_wr.u_obuf.in_slot;
  assign take_slot[BUF_BITMAP] = u_wr.u_bbuf.in_slot;
  assign take_bytes[BUF_OUTPUT] = u_wr.u_obuf.in_bytes;
  assign take_bytes[BUF_BITMAP] = u_wr.u_bbuf.in_bytes;

  // buffer ram ports, the read half and index as the multiplexer drives them
  logic [BUFFERS-1:0] store;
  logic [BUFFERS-1:0] read;
  logic [BUFFERS-1:0] read_half;
  logic [BUFFERS-1:0] read_release;
  logic [COUNT_W-1:0] read_beat[BUFFERS];

  assign store = {u_wr.u_bbuf.wb_store, u_wr.u_obuf.wb_store};
  assign read = {u_wr.u_bbuf.drain_en, u_wr.u_obuf.drain_en};
  assign read_half = {u_wr.u_bbuf.drain_half, u_wr.u_obuf.drain_half};
  assign read_release = {u_wr.u_bbuf.release_valid, u_wr.u_obuf.release_valid};
  assign read_beat[BUF_OUTPUT] = COUNT_W'(u_wr.u_obuf.drain_index);
  assign read_beat[BUF_BITMAP] = COUNT_W'(u_wr.u_bbuf.drain_index);

  // input slice entries, slot in the low bits and the end-of-job flag above the counts
  localparam OB_EOJ_BIT = HW_SLOT_W + 2 * HW_COUNT_W;
  localparam BB_EOJ_BIT = HW_SLOT_W;

  logic [BUFFERS-1:0] held_out_valid;
  logic [BUFFERS-1:0] held_out_eoj;
  logic [HW_SLOT_W-1:0] held_out_slot[BUFFERS];
  logic [BUFFERS-1:0] held_spare_valid;
  logic [BUFFERS-1:0] held_spare_eoj;
  logic [HW_SLOT_W-1:0] held_spare_slot[BUFFERS];
  logic [BUFFERS-1:0][HW_SLOTS-1:0] held_count_ok;
  logic [BUFFERS-1:0][HW_SLOTS-1:0] closed;
  logic [BUFFERS-1:0][HW_SLOTS-1:0] done;
  logic [BUFFERS-1:0] reported;
  logic [HW_SLOT_W-1:0] reported_slot[BUFFERS];

  assign held_out_valid = {u_wr.u_bb_slice.u_skid.out_valid_q, u_wr.u_ob_slice.u_skid.out_valid_q};
  assign held_out_eoj = {u_wr.u_bb_slice.u_skid.out_data_q[BB_EOJ_BIT], u_wr.u_ob_slice.u_skid.out_data_q[OB_EOJ_BIT]};
  assign held_out_slot[BUF_OUTPUT] = u_wr.u_ob_slice.u_skid.out_data_q[HW_SLOT_W-1:0];
  assign held_out_slot[BUF_BITMAP] = u_wr.u_bb_slice.u_skid.out_data_q[HW_SLOT_W-1:0];
  assign held_spare_valid = ~{u_wr.u_bb_slice.u_skid.spare_empty_q, u_wr.u_ob_slice.u_skid.spare_empty_q};
  assign held_spare_eoj = {u_wr.u_bb_slice.u_skid.spare_data_q[BB_EOJ_BIT],
                           u_wr.u_ob_slice.u_skid.spare_data_q[OB_EOJ_BIT]};
  assign held_spare_slot[BUF_OUTPUT] = u_wr.u_ob_slice.u_skid.spare_data_q[HW_SLOT_W-1:0];
  assign held_spare_slot[BUF_BITMAP] = u_wr.u_bb_slice.u_skid.spare_data_q[HW_SLOT_W-1:0];
  assign closed = {bb_closed_q, ob_closed_q};
  assign done = {u_wr.wr_bb_done_q, u_wr.wr_ob_done_q};
  assign reported = {u_wr.u_bbuf.wb_eoj_valid_q, u_wr.u_obuf.wb_eoj_valid_q};
  assign reported_slot[BUF_OUTPUT] = u_wr.u_obuf.wb_eoj_slot_q;
  assign reported_slot[BUF_BITMAP] = u_wr.u_bbuf.wb_eoj_slot_q;

  generate
    for (genvar s = 0; s < HW_SLOTS; s++) begin : g_held
      assign held_count_ok[BUF_OUTPUT][s] = (u_wr.u_ob_slice.g_count[s].count_q ==
          2'(held_out_valid[BUF_OUTPUT] && (held_out_slot[BUF_OUTPUT] == s)) +
          2'(held_spare_valid[BUF_OUTPUT] && (held_spare_slot[BUF_OUTPUT] == s)));
      assign held_count_ok[BUF_BITMAP][s] = (u_wr.u_bb_slice.g_count[s].count_q ==
          2'(held_out_valid[BUF_BITMAP] && (held_out_slot[BUF_BITMAP] == s)) +
          2'(held_spare_valid[BUF_BITMAP] && (held_spare_slot[BUF_BITMAP] == s)));
    end
  endgenerate

  // a slot whose last beat taken was short, until its end of job or kill
  logic [BUFFERS-1:0][HW_SLOTS-1:0] short_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int s = 0; s < HW_SLOTS; s++) short_q[b][s] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int s = 0; s < HW_SLOTS; s++) begin
          automatic logic mine = (take_slot[b] == HW_SLOT_W'(s));
          if (start[s] || job_kill[s] || (take_end[b] && mine)) short_q[b][s] <= 1'b0;
          else if (take_beat[b] && mine && (take_bytes[b] < 7'd64)) short_q[b][s] <= 1'b1;
        end
      end
    end
  end

  // hw_flt packs 64 bytes into every beat but the last of a job. The rule is applied to the
  // beats leaving the input slices, which pass hw_flt's tokens in order.
  generate
    for (genvar b = 0; b < BUFFERS; b++) begin : g_in
      m_beat_bytes :
      assume property (@(posedge clk) disable iff (!rst_n) !take_beat[b] ||
          ((take_bytes[b] != '0) && (take_bytes[b] <= 7'd64) && !short_q[b][take_slot[b]]));
    end
  endgenerate

  // A job's bitmap is ceil(count / 8) bytes, exactly its window, so it never runs short of
  // room. The output may pass its capacity, which the writer reports as OUT_OVERFLOW.
  m_bmo_fits :
  assume property (@(posedge clk) disable iff (!rst_n) !take_beat[BUF_BITMAP] || !room_short[BUF_BITMAP]);

  // Buffer halves and the job register. A half holds 1 to HALF_BEATS beats in one 4 KiB page,
  // only the fill half is open, and a half that is open or waits for the writer lies in its
  // job's window. The job register's room is the window less 64 bytes a beat until a short
  // beat is taken. Once the room is zero every further beat is dropped, so the next address
  // may pass the window and an open half no longer ends there.
  generate
    for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
      localparam HALF_BEATS = (b == BUF_OUTPUT) ? 32 : 8;
      logic [HW_ALIGN_ADDR_W-1:0] job_offset;
      logic [HW_ALIGN_ADDR_W+HW_BEAT_W:0] job_used;

      assign job_offset = job_next[b] - window_base[b][job_slot[b]];
      assign job_used = {1'b0, job_offset, {HW_BEAT_W{1'b0}}} + (HW_ALIGN_ADDR_W + HW_BEAT_W + 1)'(job_room[b]);

      l_job :
      assert property (@(posedge clk) disable iff (!rst_n) !job_valid[b] ||
          (window_on[b][job_slot[b]] &&
           ((job_room[b] == '0) || short_q[b][job_slot[b]] ||
            (job_used == (HW_ALIGN_ADDR_W + HW_BEAT_W + 1)'(window_bytes[b][job_slot[b]])))));

      // Job life of each slot. The slice counts match its entries, a stream closed by its end
      // of job holds nothing after it, and an ended slot has nothing left in the slice or the
      // job register, so a new job never meets the state of the last one.
      for (genvar s = 0; s < HW_SLOTS; s++) begin : g_slot
        logic out_mine;
        logic spare_mine;
        logic held;
        logic held_eoj;
        logic register_mine;
        logic quiet;
        logic finished;
        logic open_half;

        assign out_mine = held_out_valid[b] && (held_out_slot[b] == s);
        assign spare_mine = held_spare_valid[b] && (held_spare_slot[b] == s);
        assign held = out_mine || spare_mine;
        assign held_eoj = (out_mine && held_out_eoj[b]) || (spare_mine && held_spare_eoj[b]);
        assign register_mine = job_valid[b] && (job_slot[b] == s);
        assign quiet = !held && !register_mine;
        assign finished = closed[b][s] && quiet;
        assign open_half = ((half_state[b][0] == HALF_FILL) || (half_state[b][0] == HALF_QUEUED)) &&
            (half_slot[b][0] == s) ||
            ((half_state[b][1] == HALF_FILL) || (half_state[b][1] == HALF_QUEUED)) && (half_slot[b][1] == s);

        l_slot_held :
        assert property (@(posedge clk) disable iff (!rst_n) held_count_ok[b][s] &&
            (held_out_valid[b] || !held_spare_valid[b]) && (!held_eoj || closed[b][s]) &&
            !(out_mine && held_out_eoj[b] && spare_mine) &&
            (!closed[b][s] || ((!spare_mine || held_spare_eoj[b]) &&
                               (!(out_mine && !held_out_eoj[b]) || (spare_mine && held_spare_eoj[b])))));
        l_slot_job :
        assert property (@(posedge clk) disable iff (!rst_n) !register_mine ||
            (!ended_q[s] && (!closed[b][s] || held_eoj)));
        l_slot_done :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(done[b][s] || (reported[b] && (reported_slot[b] == s))) || finished);
        l_slot_report :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(u_wr.wr_eoj_valid_q && (u_wr.wr_eoj_slot_q == s)) || finished || !window_on[b][s]);
        l_slot_ended :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(ended_q[s] && !job_kill[s]) || quiet || !window_on[b][s]);

        // the bitmap window register follows the count one cycle after a job start
        if (b == BUF_BITMAP) begin : g_bmo
          l_bmo_window :
          assert property (@(posedge clk) disable iff (!rst_n)
              (u_wr.wr_bmo_window_q[s] == bmo_bytes[s]) || (quiet && !open_half));
        end
      end

      // A half drains while the address queue holds its one burst, of the half's count, and
      // the read index stays inside the burst at the head of the queue.
      logic [WQ_PTR_W:0] queued_half[2];
      logic half_drain_ok;

      always_comb begin
        automatic logic [WQ_PTR_W-1:0] queue_rd = u_wr.u_wmux.u_wq.rd_ptr_q;
        automatic logic [WQ_PTR_W:0] queue_level = u_wr.u_wmux.u_wq.count_q;
        automatic logic [8:0] queue_head = u_wr.u_wmux.u_wq.fifo_mem[queue_rd];
        automatic logic [5:0] queue_index = u_wr.u_wmux.wm_rd_index_q;
        half_drain_ok = (queue_level <= WQ_DEPTH) &&
            (u_wr.u_wmux.u_wq.wr_ptr_q == WQ_PTR_W'(queue_rd + queue_level));
        queued_half[0] = '0;
        queued_half[1] = '0;
        for (int i = 0; i < WQ_DEPTH; i++) begin
          automatic logic [8:0] entry = u_wr.u_wmux.u_wq.fifo_mem[WQ_PTR_W'(queue_rd + i)];
          if ((i < queue_level) && (entry[8:7] == 2'(b))) begin
            queued_half[entry[6]] += 1'b1;
            half_drain_ok &= (entry[5:0] == 6'(half_count[b][entry[6]]));
          end
        end
        for (int h = 0; h < 2; h++) begin
          half_drain_ok &= (queued_half[h] == (WQ_PTR_W + 1)'(half_state[b][h] == HALF_DRAIN));
        end
        half_drain_ok &= (queue_level == '0) ? (queue_index == '0) :
            ((queue_head[8:7] != 2'(b)) || (queue_index < queue_head[5:0]));
      end

      l_half_drain :
      assert property (@(posedge clk) disable iff (!rst_n) half_drain_ok);

      // reads stay inside a draining half, and a beat goes into a draining half only with its
      // last read and never at the index read
      a_read_drained :
      assert property (@(posedge clk) disable iff (!rst_n) !read[b] ||
          ((half_state[b][read_half[b]] == HALF_DRAIN) && (read_beat[b] < half_count[b][read_half[b]])));
      a_store_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(store[b] && (half_state[b][fill_half[b]] == HALF_DRAIN)) ||
          (read_release[b] && (read_half[b] == fill_half[b]) && (read_beat[b] != '0)));
      a_store_unread :
      assert property (@(posedge clk) disable iff (!rst_n)
          !store[b] || (half_state[b][fill_half[b]] != HALF_QUEUED));

      for (genvar h = 0; h < 2; h++) begin : g_half
        logic [HW_SLOT_W-1:0] slot;
        logic [HW_ALIGN_ADDR_W-1:0] offset;
        logic [6:0] page_end;

        assign slot = half_slot[b][h];
        assign offset = half_addr[b][h] - window_base[b][slot];
        assign page_end = {1'b0, half_addr[b][h][HW_BEAT_W-1:0]} + 7'(half_count[b][h]);

        l_half_shape :
        assert property (@(posedge clk) disable iff (!rst_n) (half_state[b][h] == HALF_FREE) ||
            ((half_count[b][h] != '0) && (half_count[b][h] <= HALF_BEATS) &&
             ((half_state[b][h] == HALF_FILL) ?
              ((half_count[b][h] < HALF_BEATS) && (page_end < 7'd64) && (fill_half[b] == h)) :
              (page_end <= 7'd64))));

        l_half_job :
        assert property (@(posedge clk) disable iff (!rst_n) (half_state[b][h] != HALF_FILL) ||
            (job_valid[b] && (job_slot[b] == slot) &&
             ((job_room[b] == '0) || (job_next[b] == half_addr[b][h] + HW_ALIGN_ADDR_W'(half_count[b][h])))));

        l_half_window :
        assert property (@(posedge clk) disable iff (!rst_n)
            !((half_state[b][h] == HALF_FILL) || (half_state[b][h] == HALF_QUEUED)) ||
            (window_on[b][slot] &&
             (WINDOW_W'(offset) + WINDOW_W'(half_count[b][h]) <= window_beats[b][slot])));
      end
    end
  endgenerate

  // address register of the multiplexer
  logic aw_valid;
  logic [1:0] aw_src;
  logic [HW_ALIGN_ADDR_W-1:0] aw_addr;
  logic [5:0] aw_len;
  logic [HW_SLOT_W-1:0] aw_slot;
  logic aw_data;
  logic aw_buffer;
  logic [HW_ALIGN_ADDR_W-1:0] aw_offset;

  assign aw_valid = u_wr.u_wmux.wm_aw_valid_q;
  assign aw_src = u_wr.u_wmux.wm_aw_src_q;
  assign aw_addr = u_wr.u_wmux.wm_aw_addr_q;
  assign aw_len = u_wr.u_wmux.wm_aw_len_q;
  assign aw_slot = u_wr.u_wmux.wm_aw_slot_q;
  assign aw_data = (aw_src == SRC_OUTPUT) || (aw_src == SRC_BITMAP);
  assign aw_buffer = (aw_src == SRC_BITMAP);
  assign aw_offset = aw_addr - window_base[aw_buffer][aw_slot];

  // the record taken with the last record grant
  logic [HW_ALIGN_ADDR_W-1:0] rec_addr_q;

  always_ff @(posedge clk) begin
    if (rec_valid && rec_ready) rec_addr_q <= rec_addr;
  end

  l_aw_source :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_valid ||
      (aw_data ? ((aw_len < (aw_buffer ? 6'd8 : 6'd32)) &&
                  ({1'b0, aw_addr[HW_BEAT_W-1:0]} + 7'(aw_len) < 7'd64)) :
       ((aw_src == SRC_RECORD) && (aw_len == '0))));
  l_aw_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_valid && aw_data) ||
      (window_on[aw_buffer][aw_slot] &&
       (WINDOW_W'(aw_offset) + WINDOW_W'(aw_len) < window_beats[aw_buffer][aw_slot])));
  l_aw_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_valid && (aw_src == SRC_RECORD)) || (aw_addr == rec_addr_q));

  // Bursts between address load and B response. The response queues hold the slots of the
  // bursts whose address was taken, so a slot is busy from its burst's load to its response
  // and no job start can change the window of a burst in the address register.
  localparam BQ_DEPTH = 8;
  localparam BQ_PTR_W = 3;
  localparam SOURCES = 3;

  logic [BQ_PTR_W:0] bq_count[SOURCES];
  logic [BQ_PTR_W-1:0] bq_rd[SOURCES];
  logic [BQ_PTR_W-1:0] bq_wr[SOURCES];
  logic [HW_SLOT_W-1:0] bq_entry[SOURCES][BQ_DEPTH];
  logic bursts_ok;

  generate
    for (genvar g = 0; g < SOURCES; g++) begin : g_bq
      assign bq_count[g] = u_wr.u_wmux.g_bq[g].u_bq.count_q;
      assign bq_rd[g] = u_wr.u_wmux.g_bq[g].u_bq.rd_ptr_q;
      assign bq_wr[g] = u_wr.u_wmux.g_bq[g].u_bq.wr_ptr_q;
      for (genvar i = 0; i < BQ_DEPTH; i++) begin : g_entry
        assign bq_entry[g][i] = u_wr.u_wmux.g_bq[g].u_bq.fifo_mem[i];
      end
    end
  endgenerate

  always_comb begin
    automatic logic [4:0] total = 5'(aw_valid);
    bursts_ok = 1'b1;
    for (int g = 0; g < SOURCES; g++) begin
      bursts_ok &= (bq_count[g] <= BQ_DEPTH) && (bq_wr[g] == BQ_PTR_W'(bq_rd[g] + bq_count[g]));
      total += 5'(bq_count[g]);
    end
    bursts_ok &= (5'(u_wr.u_wmux.wm_outstanding_q) == total) && (total <= 5'd8);
    for (int j = 0; j < HW_SLOTS; j++) begin
      automatic logic [4:0] held = 5'(aw_valid && aw_data && (aw_slot == HW_SLOT_W'(j)));
      for (int g = 0; g < SOURCES - 1; g++) begin
        for (int i = 0; i < BQ_DEPTH; i++) begin
          if ((i < bq_count[g]) && (bq_entry[g][BQ_PTR_W'(bq_rd[g] + i)] == HW_SLOT_W'(j))) held += 1'b1;
        end
      end
      bursts_ok &= (5'(u_wr.u_wmux.wm_slot_count_q[j]) == held);
    end
  end

  l_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_ok);

  // Every burst lies in the window of its job: the output window for ID 0, the bitmap-out
  // window for ID 1, and for ID 2 the record address that came with the record. The job of
  // a burst is the slot the writer keeps for its B response.
  logic [HW_ALIGN_ADDR_W-1:0] port_beat;
  logic [WINDOW_W-1:0] port_first;
  logic [WINDOW_W-1:0] port_end;
  logic [WINDOW_W-1:0] port_window_first;
  logic [WINDOW_W-1:0] port_window_end;
  logic port_bitmap;

  assign port_beat = m_axi_awaddr[HW_ADDR_W-1:HW_BEAT_W];
  assign port_bitmap = (m_axi_awid == HW_WID_BITMAP);
  assign port_first = WINDOW_W'(port_beat);
  assign port_end = WINDOW_W'(port_beat) + WINDOW_W'(m_axi_awlen) + 1'b1;
  assign port_window_first = WINDOW_W'(window_base[port_bitmap][aw_slot]);
  assign port_window_end = port_window_first + window_beats[port_bitmap][aw_slot];

  a_aw_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axi_awvalid && ((m_axi_awid == HW_WID_OUTPUT) || port_bitmap)) ||
      (window_on[port_bitmap][aw_slot] && (port_first >= port_window_first) && (port_end <= port_window_end)));
  a_aw_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axi_awvalid && (m_axi_awid == HW_WID_RECORD)) || (port_beat == rec_addr_q));

  // legal bursts that stay in one 4 KiB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid ||
      ((m_axi_awsize == 3'd6) && (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) &&
       (m_axi_awprot == 3'b000) && (m_axi_awaddr[HW_BEAT_W-1:0] == '0) && (m_axi_awid <= HW_WID_RECORD) &&
       (m_axi_awlen < 8'd32) && ((m_axi_awid != HW_WID_BITMAP) || (m_axi_awlen < 8'd8)) &&
       ((m_axi_awid != HW_WID_RECORD) || (m_axi_awlen == '0))));
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid ||
      ({1'b0, m_axi_awaddr[11:HW_BEAT_W]} + m_axi_awlen[6:0] < 7'd64));

  // handshakes hold
  logic aw_held_q;
  logic w_held_q;
  logic [51:0] aw_payload_q;
  logic w_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      aw_held_q <= m_axi_awvalid && !m_axi_awready;
      w_held_q  <= m_axi_wvalid && !m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    aw_payload_q <= {m_axi_awid, m_axi_awaddr, m_axi_awlen};
    w_last_q <= m_axi_wlast;
  end

  a_aw_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_held_q ||
      (m_axi_awvalid && ({m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_payload_q)));
  a_w_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !w_held_q || (m_axi_wvalid && (m_axi_wlast == w_last_q)));

  // a burst of a killed job is not started
  logic [HW_SLOTS-1:0] kill_q;

  always_ff @(posedge clk) kill_q <= job_kill;

  a_aw_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axi_awvalid && !aw_held_q && aw_data) || !kill_q[aw_slot]);

  // Bursts in address order, each entered when its address is first shown. Write data must
  // belong to a burst whose address has been shown, carries AWLEN + 1 beats with WLAST on
  // the last, and once started runs without a gap, whatever the kills.
  logic [QUEUE_DEPTH-1:0][LEN_W-1:0] queue_len_q;
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W:0] queue_count_q;
  logic [LEN_W-1:0] w_beat_q;
  logic aw_new;
  logic w_fire;
  logic [QUEUE_W:0] shown_count;
  logic [LEN_W-1:0] head_len;

  assign aw_new = m_axi_awvalid && !aw_held_q;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign shown_count = queue_count_q + (QUEUE_W + 1)'(aw_new);

  function automatic logic [LEN_W-1:0] shown_len(input logic [QUEUE_W:0] index);
    shown_len = (index == queue_count_q) ? m_axi_awlen[LEN_W-1:0] : queue_len_q[QUEUE_W'(queue_head_q + index)];
  endfunction

  assign head_len = shown_len('0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
      w_beat_q      <= '0;
    end else begin
      queue_count_q <= shown_count - (QUEUE_W + 1)'(w_fire && m_axi_wlast);
      if (w_fire && m_axi_wlast) queue_head_q <= queue_head_q + 1'b1;
      if (w_fire) w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) queue_len_q[QUEUE_W'(queue_head_q + queue_count_q)] <= m_axi_awlen[LEN_W-1:0];
  end

  a_w_shown :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_wvalid || (shown_count != '0));
  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_wvalid || (m_axi_wlast == (w_beat_q == head_len)));
  a_w_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) (w_beat_q == '0) || m_axi_wvalid);

  // Lemmas for the write data. The address queue holds the shown bursts that are not yet
  // read from the buffers, and the beats between the read and the W channel continue the
  // bursts in order.
  logic [WQ_PTR_W-1:0] wq_rd;
  logic [WQ_PTR_W:0] wq_count;
  logic [WFIFO_PTR_W-1:0] wf_rd;
  logic [WFIFO_PTR_W:0] wf_count;
  logic [5:0] read_index;
  logic rd1_valid;
  logic rd1_last;
  logic w_valid;
  logic w_last;
  logic [QUEUE_W:0] read_done;
  logic [8:0] wq_entry[WQ_DEPTH];
  logic wf_last[WFIFO_DEPTH];

  assign wq_rd = u_wr.u_wmux.u_wq.rd_ptr_q;
  assign wq_count = u_wr.u_wmux.u_wq.count_q;
  assign wf_rd = u_wr.u_wmux.u_wfifo.rd_ptr_q;
  assign wf_count = u_wr.u_wmux.u_wfifo.count_q;
  assign read_index = u_wr.u_wmux.wm_rd_index_q;
  assign rd1_valid = u_wr.u_wmux.wm_rd1_valid_q;
  assign rd1_last = u_wr.u_wmux.wm_rd1_last_q;
  assign w_valid = u_wr.u_wmux.wm_w_valid_q;
  assign w_last = u_wr.u_wmux.wm_w_data_q[LAST_BIT];
  assign read_done = shown_count - (QUEUE_W + 1)'(wq_count);

  generate
    for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq
      assign wq_entry[i] = u_wr.u_wmux.u_wq.fifo_mem[i];
    end
    for (genvar i = 0; i < WFIFO_DEPTH; i++) begin : g_wf
      assign wf_last[i] = u_wr.u_wmux.u_wfifo.fifo_mem[i][LAST_BIT];
    end
  endgenerate

  l_fifo_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wq_count <= WQ_DEPTH) && (u_wr.u_wmux.u_wq.wr_ptr_q == WQ_PTR_W'(wq_rd + wq_count)) &&
      (wf_count <= WFIFO_DEPTH) && (wf_rd < WFIFO_DEPTH) &&
      (u_wr.u_wmux.u_wfifo.wr_ptr_q == ((wf_rd + wf_count) % WFIFO_DEPTH)) &&
      (wf_count + rd1_valid + w_valid <= 4) && (queue_count_q <= 14));
  a_wf_room :
  assert property (@(posedge clk) disable iff (!rst_n) !rd1_valid || u_wr.u_wmux.wm_wf_in_ready);
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) !u_wr.u_wmux.wm_aw_load || u_wr.u_wmux.wm_wq_ready);

  // beats in flight, oldest first: the data register, the data FIFO and the read stage
  localparam FLIGHT = WFIFO_DEPTH + 2;

  logic [FLIGHT-1:0] flight_valid;
  logic [FLIGHT-1:0] flight_last;
  logic data_ok;

  always_comb begin
    flight_valid[0] = w_valid;
    flight_last[0] = w_last;
    for (int i = 0; i < WFIFO_DEPTH; i++) begin
      flight_valid[i+1] = (i < wf_count);
      flight_last[i+1] = wf_last[(wf_rd + i) % WFIFO_DEPTH];
    end
    flight_valid[FLIGHT-1] = rd1_valid;
    flight_last[FLIGHT-1] = rd1_last;
  end

  always_comb begin
    automatic logic [QUEUE_W:0] burst = '0;
    automatic logic [LEN_W:0] beat = (LEN_W + 1)'(w_beat_q);
    data_ok = (read_done <= shown_count);

    // queued bursts follow the bursts read out
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (i < wq_count) begin
        data_ok &= (wq_entry[WQ_PTR_W'(wq_rd + i)][5:0] ==
            6'(shown_len(read_done + (QUEUE_W + 1)'(i))) + 1'b1);
      end
    end

    for (int i = 0; i < FLIGHT; i++) begin
      if (flight_valid[i]) begin
        automatic logic [LEN_W:0] len = (LEN_W + 1)'(shown_len(burst));
        data_ok &= (burst < shown_count) && (beat <= len) && (flight_last[i] == (beat == len));
        if (flight_last[i]) begin
          burst += 1'b1;
          beat = '0;
        end else beat += 1'b1;
      end
    end
    data_ok &= (burst == read_done) && (beat == (LEN_W + 1)'(read_index)) &&
        ((wq_count == '0) ? (read_index == '0) : (beat <= (LEN_W + 1)'(shown_len(burst))));
  end

  l_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok);

  // A read is skipped only on a full credit, so the beat after a non-last one is never more
  // than one stage behind it.
  logic wf_young_last;

  assign wf_young_last = wf_last[(wf_rd + wf_count + 2'd2) % WFIFO_DEPTH];

  l_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!w_valid || w_last || (wf_count != '0)) &&
      ((wf_count == '0) || wf_young_last || rd1_valid || (wf_count + w_valid >= 3)));

  // reachability
  c_long_burst :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (m_axi_awid == HW_WID_OUTPUT) &&
      (m_axi_awlen >= 8'd8));
  c_page_cut :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (m_axi_awid == HW_WID_OUTPUT) &&
      (m_axi_awlen != '0) && (port_end[HW_BEAT_W-1:0] == '0) && (m_axi_awlen < 8'd31));
  c_bitmap_burst :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && port_bitmap && (m_axi_awlen == 8'd7));
  c_record :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (m_axi_awid == HW_WID_RECORD));
  c_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (m_axi_awid == HW_WID_OUTPUT) &&
      (port_end == port_window_end) && (out_cap[aw_slot][HW_BEAT_W-1:0] != '0));
  c_beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) take_beat[BUF_OUTPUT] && u_wr.u_obuf.wb_spill &&
      (half_state[BUF_OUTPUT][fill_half[BUF_OUTPUT]] == HALF_FILL));
  c_store_drained :
  cover property (@(posedge clk) disable iff (!rst_n) store[BUF_OUTPUT] &&
      (half_state[BUF_OUTPUT][fill_half[BUF_OUTPUT]] == HALF_DRAIN));
  c_killed_burst :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && (w_beat_q != '0) && (job_kill != '0));
  logic [HW_SLOTS-1:0] restarted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restarted_q <= '0;
    else restarted_q <= restarted_q | start;
  end

  c_second_job :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (m_axi_awid == HW_WID_OUTPUT) &&
      restarted_q[aw_slot]);
  c_data_first :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && aw_held_q && (queue_count_q == 5'd1));

endmodule
