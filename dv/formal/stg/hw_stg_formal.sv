module hw_stg_formal (
    clk,
    oq_valid,
    oq_slot,
    oq_producer,
    oq_eoj,
    pl_valid,
    pl_bytes,
    pl_last,
    sb_ready,
    job_kill
);

  `include "hw_orc_defs.vh"

  input logic clk;
  input logic oq_valid;
  input logic [HW_SLOT_W-1:0] oq_slot;
  input logic [HW_PROD_W-1:0] oq_producer;
  input logic oq_eoj;
  input logic [HW_PRODUCERS-1:0] pl_valid;
  input logic [HW_PRODUCERS*HW_LINE_BYTES_W-1:0] pl_bytes;
  input logic [HW_PRODUCERS-1:0] pl_last;
  input logic sb_ready;
  input logic [HW_SLOTS-1:0] job_kill;

  localparam PAGES = 4;
  localparam PAGE_W = 2;
  localparam ENGINES = 2;
  localparam OQ_DEPTH = 4;
  localparam OQ_W = 2;
  localparam PRODUCERS = ENGINES + 1;
  localparam SLOTS_USED = 2;
  localparam RESERVE = 2;
  localparam PAGE_CAP = 32;

  logic                                                 rst_n;
  logic [             HW_SOFF_W-1:0]                    oq_hdr_off;
  logic [HW_PRODUCERS*HW_LINE_W-1:0]                    pl_data;
  logic                                                 reset_done_q = 1'b0;
  logic                                                 oq_ready;
  logic [          HW_PRODUCERS-1:0]                    pl_ready;
  logic                                                 sb_valid;
  logic [             HW_DATA_W-1:0]                    sb_data;
  logic [                       6:0]                    sb_bytes;
  logic [             HW_SLOT_W-1:0]                    sb_slot;
  logic                                                 sb_eoj;
  logic [             HW_SOFF_W-1:0]                    sb_chunk_off;
  logic [             HW_DOFF_W-1:0]                    sb_dec_off;
  logic [              HW_SLOTS-1:0]                    stg_busy;
  logic                                                 stg_err_valid;
  logic [             HW_SLOT_W-1:0]                    stg_err_slot;
  logic [                       7:0]                    stg_err_code;
  logic [             HW_SOFF_W-1:0]                    stg_err_soff;
  logic [             HW_DOFF_W-1:0]                    stg_err_doff;
  logic                                                 stg_ecc_fixed;
  logic [             HW_SLOT_W-1:0]                    stg_ecc_fixed_slot;

  logic                                                 oq_push_kept;
  logic [             PRODUCERS-1:0]                    pl_close;
  logic [             PRODUCERS-1:0]                    producer_open_q;
  logic                                                 harness_ok;
  logic                                                 oq_waiting_q;
  logic                                                 oq_withdrawn_q;
  logic [     HW_SLOT_W+HW_PROD_W:0]                    oq_held_q;
  logic [             PRODUCERS-1:0]                    pl_waiting_q;
  logic [             PRODUCERS-1:0][HW_LINE_BYTES_W:0] pl_held_q;
  logic [            SLOTS_USED-1:0]                    kill_busy_q;
  logic [             PRODUCERS-1:0]                    award_ok;

  // one reset cycle, then run
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  // offsets and line data do not steer pages, so they are held at zero to keep traces short
  assign oq_hdr_off = '0;
  assign pl_data = '0;

  hw_stg #(
      .PAGES   (PAGES),
      .PAGE_W  (PAGE_W),
      .ENGINES (ENGINES),
      .OQ_DEPTH(OQ_DEPTH),
      .OQ_W    (OQ_W)
  ) u_stg (
      .clk               (clk),
      .rst_n             (rst_n),
      .oq_valid          (oq_valid),
      .oq_ready          (oq_ready),
      .oq_slot           (oq_slot),
      .oq_producer       (oq_producer),
      .oq_eoj            (oq_eoj),
      .oq_hdr_off        (oq_hdr_off),
      .pl_valid          (pl_valid),
      .pl_ready          (pl_ready),
      .pl_data           (pl_data),
      .pl_bytes          (pl_bytes),
      .pl_last           (pl_last),
      .sb_valid          (sb_valid),
      .sb_ready          (sb_ready),
      .sb_data           (sb_data),
      .sb_bytes          (sb_bytes),
      .sb_slot           (sb_slot),
      .sb_eoj            (sb_eoj),
      .sb_chunk_off      (sb_chunk_off),
      .sb_dec_off        (sb_dec_off),
      .job_kill          (job_kill),
      .stg_busy          (stg_busy),
      .stg_err_valid     (stg_err_valid),
      .stg_err_slot      (stg_err_slot),
      .stg_err_code      (stg_err_code),
      .stg_err_soff      (stg_err_soff),
      .stg_err_doff      (stg_err_doff),
      .stg_ecc_fixed     (stg_ecc_fixed),
      .stg_ecc_fixed_slot(stg_ecc_fixed_slot)
  );

  // open chunks per producer
  assign oq_push_kept = oq_valid && oq_ready && !oq_eoj && !job_kill[oq_slot];
  assign pl_close = pl_valid[PRODUCERS-1:0] & pl_ready[PRODUCERS-1:0] & pl_last[PRODUCERS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      producer_open_q <= '0;
    end else begin
      for (int p = 0; p < PRODUCERS; p++) begin
        // a push and the close of the previous chunk can share a cycle
        if (oq_push_kept && (oq_producer == HW_PROD_W'(p)))
          producer_open_q[p] <= producer_open_q[p] || !pl_close[p];
        else if (pl_close[p]) producer_open_q[p] <= 1'b0;
      end
    end
  end

  // An award is registered a cycle ahead, so the writer's conditions for the line it takes must
  // already hold. A line that waited is known, a line that follows a taken one is not.
  always_comb begin
    for (int p = 0; p < PRODUCERS; p++) begin
      automatic logic [OQ_W-1:0] entry = u_stg.u_wr.wr_entry_q[p];
      automatic logic head = u_stg.oq_head_valid && (entry == u_stg.oq_head_entry);
      automatic logic [PAGE_W:0] free = u_stg.pg_free_count;
      award_ok[p] = !u_stg.u_wr.wr_ready_q[p] ||
          ((u_stg.u_wr.wr_count_q[p] != '0) &&
           (u_stg.oq_entry_dead[entry] || (pl_waiting_q[p] && (pl_held_q[p][HW_LINE_BYTES_W:1] == '0)) ||
            ((u_stg.u_wr.wr_line_q[p][0] != u_stg.stg_phase) &&
             ((u_stg.u_wr.wr_line_q[p] != '0) ||
              (((free > RESERVE) || (head && (free != '0))) &&
               (head || (u_stg.u_wr.wr_taken_q[p] != PAGE_CAP)))))));
    end
  end

  // harness state against the design
  always_comb begin
    harness_ok = ((u_stg.u_wr.wr_ready_q & (u_stg.u_wr.wr_ready_q - 1'b1)) == '0);
    for (int p = 0; p < PRODUCERS; p++) begin
      // a chunk stays open in the writer until its last line is taken
      harness_ok &= (u_stg.u_wr.wr_count_q[p] == (OQ_W + 1)'(producer_open_q[p]));
      harness_ok &= award_ok[p];
    end
    for (int e = 0; e < OQ_DEPTH; e++) begin
      if (OQ_W'(OQ_W'(e) - u_stg.u_oq.oq_head_q) < u_stg.u_oq.oq_count_q) begin
        harness_ok &= (u_stg.u_oq.oq_slot_q[e] < SLOTS_USED);
      end
    end
  end

  l_harness :
  assert property (@(posedge clk) disable iff (!rst_n) harness_ok);

  // last cycle of each handshake, where a waiting entry of a killed slot may leave unaccepted
  always_ff @(posedge clk) begin
    oq_waiting_q   <= rst_n && oq_valid && !oq_ready && !job_kill[oq_slot];
    oq_withdrawn_q <= rst_n && oq_valid && !oq_ready && job_kill[oq_slot];
    oq_held_q      <= {oq_slot, oq_producer, oq_eoj};
    kill_busy_q    <= {SLOTS_USED{rst_n}} & job_kill[SLOTS_USED-1:0] & stg_busy[SLOTS_USED-1:0];
    for (int p = 0; p < PRODUCERS; p++) begin
      pl_waiting_q[p] <= rst_n && pl_valid[p] && !pl_ready[p];
      pl_held_q[p]    <= {pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W], pl_last[p]};
    end
  end

  // order-queue pushes
  m_oq_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      !oq_waiting_q || (oq_valid && ({oq_slot, oq_producer, oq_eoj} == oq_held_q)));
  m_oq_slot :
  assume property (@(posedge clk) disable iff (!rst_n) !oq_valid || (oq_slot < SLOTS_USED));
  m_oq_producer :
  assume property (@(posedge clk) disable iff (!rst_n) !oq_valid || oq_eoj || (oq_producer < PRODUCERS));
  // one chunk per producer in the writer at a time
  m_oq_one_open :
  assume property (@(posedge clk) disable iff (!rst_n)
      !oq_valid || oq_eoj || (u_stg.u_wr.wr_count_q[oq_producer] == '0) ||
      ((u_stg.u_wr.wr_count_q[oq_producer] == 1) && pl_close[oq_producer]));

  // kill held until the slot is idle
  m_kill_unused :
  assume property (@(posedge clk) job_kill[HW_SLOTS-1:SLOTS_USED] == '0);
  m_kill_hold :
  assume property (@(posedge clk) disable iff (!rst_n) (kill_busy_q & ~job_kill[SLOTS_USED-1:0]) == '0);

  // producer lines
  m_pl_unused :
  assume property (@(posedge clk) pl_valid[HW_PRODUCERS-1:PRODUCERS] == '0);

  generate
    for (genvar p = 0; p < PRODUCERS; p++) begin : g_pl
      m_pl_entry :
      assume property (@(posedge clk) disable iff (!rst_n)
          !pl_valid[p] || producer_open_q[p] || (oq_push_kept && (oq_producer == HW_PROD_W'(p))));
      m_pl_hold :
      assume property (@(posedge clk) disable iff (!rst_n) !pl_waiting_q[p] ||
          (pl_valid[p] && ({pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W], pl_last[p]} == pl_held_q[p])));
      m_pl_bytes :
      assume property (@(posedge clk) disable iff (!rst_n)
          !pl_valid[p] || (pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W] <= HW_LINE_BYTES));
      m_pl_short_last :
      assume property (@(posedge clk) disable iff (!rst_n)
          !pl_valid[p] || (pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W] == HW_LINE_BYTES) || pl_last[p]);
    end
  endgenerate

  // withdrawn entry
  c_oq_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) oq_withdrawn_q && !oq_valid);

endmodule
