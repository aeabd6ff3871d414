module hw_job_rd_land (
    clk,
    rst_n,
    rd_alloc,
    rd_alloc_grant,
    rd_alloc_set,
    rd_alloc_land,
    rd_alloc_client,
    rd_alloc_job,
    rd_alloc_beats,
    rd_lnd_alloc,
    rd_release,
    rd_release_client,
    rd_data_valid,
    rd_data_ready,
    rd_stream_room,
    rd_data,
    rd_data_last,
    job_kill,
    job_kill_next,
    rd_req_busy,
    rd_busy,
    rd_err_valid,
    rd_err_slot,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAND_SLOTS = 16;
  localparam LAND_W = 4;
  localparam LAND_BEATS_W = 5;
  localparam LINE_W = 2 * HW_DATA_W;
  localparam LINES = 128;
  localparam LINE_ADDR_W = 7;
  localparam CLIENT_FIFO_DEPTH = 16;
  localparam CLIENT_FIFO_W = 4;
  localparam OUTQ_DEPTH = HW_RD_SKID - 1;
  localparam OUTQ_DEPTH_W = 3;
  localparam OUTQ_W = HW_DATA_W + HW_CLIENT_W + HW_SLOT_W + 1;
  localparam PIPE_CNT_W = 4;
  localparam AXI_RESP_OKAY = 2'b00;

  input wire clk;
  input wire rst_n;

  // landing slots taken and freed
  input wire rd_alloc;
  input wire [HW_CLIENTS-1:0] rd_alloc_grant;
  input wire [LAND_SLOTS-1:0] rd_alloc_set;
  input wire [LAND_W-1:0] rd_alloc_land;
  input wire [HW_CLIENT_W-1:0] rd_alloc_client;
  input wire [HW_SLOT_W-1:0] rd_alloc_job;
  input wire [LAND_BEATS_W-1:0] rd_alloc_beats;
  output wire [LAND_SLOTS-1:0] rd_lnd_alloc;
  output wire rd_release;
  output reg [HW_CLIENT_W-1:0] rd_release_client;

  // clients
  output wire [HW_CLIENTS-1:0] rd_data_valid;
  input wire [HW_CLIENTS-1:0] rd_data_ready;
  input wire rd_stream_room;
  output wire [HW_DATA_W-1:0] rd_data;
  output wire rd_data_last;

  // teardown and errors
  input wire [HW_SLOTS-1:0] job_kill;
  input wire [HW_SLOTS-1:0] job_kill_next;
  input wire [HW_SLOTS-1:0] rd_req_busy;
  output wire [HW_SLOTS-1:0] rd_busy;
  output wire rd_err_valid;
  output wire [HW_SLOT_W-1:0] rd_err_slot;

  // memory read data channel
  input wire [3:0] m_axi_rid;
  input wire [511:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  integer i;
  integer c;
  genvar g;

  // channel ready, high once out of reset
  reg rd_rready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rready_q <= 1'b0;
    end else begin
      rd_rready_q <= 1'b1;
    end
  end

  assign m_axi_rready = rd_rready_q;

  // landing slot state
  reg [LAND_SLOTS-1:0] rd_lnd_alloc_q;
  reg [LAND_SLOTS-1:0] rd_lnd_dead_q;
  reg [LAND_SLOTS-1:0] rd_lnd_done_q;
  reg [LAND_SLOTS-1:0] rd_lnd_deq_q;
  reg [HW_SLOT_W-1:0] rd_lnd_job_q[0:LAND_SLOTS-1];
  reg [LAND_BEATS_W-1:0] rd_lnd_beats_q[0:LAND_SLOTS-1];
  reg [LAND_BEATS_W-1:0] rd_lnd_arrived_q[0:LAND_SLOTS-1];
  reg [HW_CLIENT_W-1:0] rd_lnd_client_q[0:LAND_SLOTS-1];

  // per-client order of landing slots, one list for arrival and one for delivery
  wire [HW_CLIENTS-1:0] rd_arr_pop;
  wire [HW_CLIENTS-1:0] rd_arr_valid;
  wire [HW_CLIENTS*LAND_W-1:0] rd_arr_land;
  wire [HW_CLIENTS-1:0] rd_del_pop;
  wire [HW_CLIENTS-1:0] rd_del_valid;
  wire [HW_CLIENTS*LAND_W-1:0] rd_del_land;

  // input readies watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_CLIENTS-1:0] rd_arr_in_ready;
  wire [HW_CLIENTS-1:0] rd_del_in_ready;
  wire rd_outq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (g = 0; g < HW_CLIENTS; g = g + 1) begin : g_order
      wire order_push = rd_alloc && rd_alloc_grant[g];

      // levels watched by the bound checker
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CLIENT_FIFO_W:0] arr_count;
      wire [CLIENT_FIFO_W:0] del_count;
      /* verilator lint_on UNUSEDSIGNAL */

      hw_fifo #(
          .WIDTH  (LAND_W),
          .DEPTH  (CLIENT_FIFO_DEPTH),
          .DEPTH_W(CLIENT_FIFO_W)
      ) u_arr_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .fifo_flush(1'b0),
          .in_valid  (order_push),
          .in_ready  (rd_arr_in_ready[g]),
          .in_data   (rd_alloc_land),
          .out_valid (rd_arr_valid[g]),
          .out_ready (rd_arr_pop[g]),
          .out_data  (rd_arr_land[g*LAND_W+:LAND_W]),
          .fifo_count(arr_count)
      );

      hw_fifo #(
          .WIDTH  (LAND_W),
          .DEPTH  (CLIENT_FIFO_DEPTH),
          .DEPTH_W(CLIENT_FIFO_W)
      ) u_del_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .fifo_flush(1'b0),
          .in_valid  (order_push),
          .in_ready  (rd_del_in_ready[g]),
          .in_data   (rd_alloc_land),
          .out_valid (rd_del_valid[g]),
          .out_ready (rd_del_pop[g]),
          .out_data  (rd_del_land[g*LAND_W+:LAND_W]),
          .fifo_count(del_count)
      );
    end
  endgenerate

  // read data input register
  reg rd_r_valid_q;
  reg [HW_CLIENT_W-1:0] rd_r_id_q;
  reg [HW_DATA_W-1:0] rd_r_data_q;
  reg rd_r_err_q;
  reg rd_r_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_r_valid_q <= 1'b0;
    end else begin
      rd_r_valid_q <= m_axi_rvalid && rd_rready_q;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      rd_r_id_q   <= m_axi_rid;
      rd_r_data_q <= m_axi_rdata;
      rd_r_err_q  <= (m_axi_rresp != AXI_RESP_OKAY);
      rd_r_last_q <= m_axi_rlast;
    end
  end

  // landing: pair beats into lines
  reg [LAND_BEATS_W-1:0] rd_arr_beat_q[0:HW_CLIENTS-1];
  reg [LAND_W-1:0] rd_r_land;
  reg [LAND_BEATS_W-1:0] rd_r_beat;
  reg rd_r_id_ok;

  always @(*) begin
    rd_r_land  = {LAND_W{1'b0}};
    rd_r_beat  = {LAND_BEATS_W{1'b0}};
    rd_r_id_ok = 1'b0;
    for (c = 0; c < HW_CLIENTS; c = c + 1) begin
      if (rd_r_id_q == c[HW_CLIENT_W-1:0]) begin
        rd_r_land  = rd_arr_land[c*LAND_W+:LAND_W];
        rd_r_beat  = rd_arr_beat_q[c];
        rd_r_id_ok = rd_arr_valid[c];
      end
    end
  end

  wire rd_r_take = rd_r_valid_q && rd_r_id_ok;
  wire rd_r_line_done = rd_r_beat[0] || rd_r_last_q;

  generate
    for (g = 0; g < HW_CLIENTS; g = g + 1) begin : g_arrive
      assign rd_arr_pop[g] = rd_r_take && rd_r_last_q && (rd_r_id_q == g);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < HW_CLIENTS; c = c + 1) begin
        rd_arr_beat_q[c] <= {LAND_BEATS_W{1'b0}};
      end
    end else if (rd_r_take) begin
      for (c = 0; c < HW_CLIENTS; c = c + 1) begin
        if (rd_r_id_q == c[HW_CLIENT_W-1:0]) begin
          rd_arr_beat_q[c] <= rd_r_last_q ? {LAND_BEATS_W{1'b0}} : rd_r_beat + 1'b1;
        end
      end
    end
  end

  // The first beat of a line waits in the gather ram, one word per client, which is read
  // while the next beat is still on the bus. When that beat is the partner of the one being
  // written, the ram returns the old word, so the copy kept in the line register is used.
  wire rd_gather_write = rd_r_take && !rd_r_line_done;
  wire [HW_DATA_W-1:0] rd_gather_rdata;
  reg rd_gather_fwd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gather_fwd_q <= 1'b0;
    end else begin
      rd_gather_fwd_q <= rd_gather_write && m_axi_rvalid && (m_axi_rid == rd_r_id_q);
    end
  end

  hw_ram_1r1w #(
      .WIDTH (HW_DATA_W),
      .DEPTH (HW_CLIENTS),
      .ADDR_W(HW_CLIENT_W)
  ) u_gather_ram (
      .clk      (clk),
      .ram_we   (rd_gather_write),
      .ram_waddr(rd_r_id_q),
      .ram_wdata(rd_r_data_q),
      .ram_re   (m_axi_rvalid),
      .ram_raddr(m_axi_rid),
      .ram_rdata(rd_gather_rdata)
  );

  // line write, one cycle after the last beat of the line
  reg rd_wr_valid_q;
  reg [LINE_ADDR_W-1:0] rd_wr_addr_q;
  reg [LINE_W-1:0] rd_wr_line_q;
  wire rd_wr_next = rd_r_take && rd_r_line_done;
  wire [HW_DATA_W-1:0] rd_wr_low = !rd_r_beat[0] ? rd_r_data_q :
      rd_gather_fwd_q ? rd_wr_line_q[HW_DATA_W-1:0] : rd_gather_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wr_valid_q <= 1'b0;
    end else begin
      rd_wr_valid_q <= rd_wr_next;
    end
  end

  always @(posedge clk) begin
    if (rd_gather_write) begin
      rd_wr_line_q[HW_DATA_W-1:0] <= rd_r_data_q;
    end
    if (rd_wr_next) begin
      rd_wr_addr_q <= {rd_r_land, rd_r_beat[3:1]};
      rd_wr_line_q <= {rd_r_data_q, rd_wr_low};
    end
  end

  // bus error report
  reg rd_err_valid_q;
  reg [HW_SLOT_W-1:0] rd_err_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_valid_q <= 1'b0;
      rd_err_slot_q  <= {HW_SLOT_W{1'b0}};
    end else begin
      rd_err_valid_q <= rd_r_take && rd_r_err_q && !rd_lnd_dead_q[rd_r_land];
      rd_err_slot_q  <= rd_lnd_job_q[rd_r_land];
    end
  end

  assign rd_err_valid = rd_err_valid_q;
  assign rd_err_slot  = rd_err_slot_q;

  // delivery select
  reg [LAND_BEATS_W-1:0] rd_del_beat_q[0:HW_CLIENTS-1];
  wire [HW_CLIENTS-1:0] rd_del_dead;
  wire [HW_CLIENTS-1:0] rd_del_elig;
  wire [HW_CLIENTS-1:0] rd_del_grant;
  reg rd_s1_valid_q;
  reg rd_s1_two_q;
  reg [OUTQ_DEPTH_W:0] rd_inflight_q;
  wire [OUTQ_DEPTH_W:0] rd_outq_count;
  reg [HW_CLIENTS-1:0] rd_out_valid_q;
  wire rd_out_full = |rd_out_valid_q;

  // The output register counts against the credit, so that no more than HW_RD_SKID beats are
  // ever between select and the clients. hw_chk sizes its stream room on that number.
  wire rd_credit_ok = (rd_outq_count + rd_inflight_q + {{OUTQ_DEPTH_W{1'b0}}, rd_out_full})
      <= (HW_RD_SKID - 2);

  // a read lands in the cycle after select, so skip cycles whose port slot is taken by a
  // line write or by the second beat of the previous line
  wire rd_sel_open = !rd_wr_next && !(rd_s1_valid_q && rd_s1_two_q) && rd_credit_ok;

  generate
    for (g = 0; g < HW_CLIENTS; g = g + 1) begin : g_del
      wire [LAND_W-1:0] head = rd_del_land[g*LAND_W+:LAND_W];
      wire room = (g != HW_CLIENT_STREAM) || rd_stream_room;
      assign rd_del_dead[g] = rd_del_valid[g] && rd_lnd_dead_q[head];
      assign rd_del_elig[g] = rd_del_valid[g] && !rd_lnd_dead_q[head] &&
          (rd_lnd_arrived_q[head] > rd_del_beat_q[g]) && rd_data_ready[g] && room && rd_sel_open;
    end
  endgenerate

  hw_job_rr #(
      .WIDTH(HW_CLIENTS)
  ) u_del_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(rd_del_elig),
      .rr_advance(1'b1),
      .rr_grant  (rd_del_grant)
  );

  reg [HW_CLIENT_W-1:0] rd_sel_client;
  reg [LAND_W-1:0] rd_sel_land;
  reg [LAND_BEATS_W-1:0] rd_sel_beat;

  always @(*) begin
    rd_sel_client = {HW_CLIENT_W{1'b0}};
    rd_sel_land   = {LAND_W{1'b0}};
    rd_sel_beat   = {LAND_BEATS_W{1'b0}};
    for (c = 0; c < HW_CLIENTS; c = c + 1) begin
      if (rd_del_grant[c]) begin
        rd_sel_client = rd_sel_client | c[HW_CLIENT_W-1:0];
        rd_sel_land   = rd_sel_land | rd_del_land[c*LAND_W+:LAND_W];
        rd_sel_beat   = rd_sel_beat | rd_del_beat_q[c];
      end
    end
  end

  wire rd_sel = |rd_del_grant;
  wire [LAND_BEATS_W-1:0] rd_sel_beats = rd_lnd_beats_q[rd_sel_land];
  wire [LAND_BEATS_W-1:0] rd_sel_beat_two = rd_sel_beat + 5'd2;
  wire rd_sel_two = (rd_sel_beat + 1'b1) < rd_sel_beats;
  wire rd_sel_last = rd_sel_beat_two >= rd_sel_beats;
  wire [HW_SLOT_W-1:0] rd_sel_job = rd_lnd_job_q[rd_sel_land];

  assign rd_del_pop = (rd_sel_last ? rd_del_grant : {HW_CLIENTS{1'b0}}) | rd_del_dead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < HW_CLIENTS; c = c + 1) begin
        rd_del_beat_q[c] <= {LAND_BEATS_W{1'b0}};
      end
    end else begin
      for (c = 0; c < HW_CLIENTS; c = c + 1) begin
        if (rd_del_pop[c]) begin
          rd_del_beat_q[c] <= {LAND_BEATS_W{1'b0}};
        end else if (rd_del_grant[c]) begin
          rd_del_beat_q[c] <= rd_sel_beat_two;
        end
      end
    end
  end

  // landing ram
  reg [LINE_ADDR_W-1:0] rd_s1_addr_q;
  reg rd_s1_last_q;
  reg [HW_CLIENT_W-1:0] rd_s1_client_q;
  reg [HW_SLOT_W-1:0] rd_s1_job_q;
  wire [LINE_W-1:0] rd_ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_valid_q <= 1'b0;
      rd_s1_two_q   <= 1'b0;
    end else begin
      rd_s1_valid_q <= rd_sel;
      rd_s1_two_q   <= rd_sel && rd_sel_two;
    end
  end

  always @(posedge clk) begin
    if (rd_sel) begin
      rd_s1_addr_q   <= {rd_sel_land, rd_sel_beat[3:1]};
      rd_s1_last_q   <= rd_sel_last;
      rd_s1_client_q <= rd_sel_client;
      rd_s1_job_q    <= rd_sel_job;
    end
  end

  hw_ram_1p #(
      .WIDTH (LINE_W),
      .DEPTH (LINES),
      .ADDR_W(LINE_ADDR_W)
  ) u_land_ram (
      .clk      (clk),
      .ram_en   (rd_wr_valid_q || rd_s1_valid_q),
      .ram_we   (rd_wr_valid_q),
      .ram_addr (rd_wr_valid_q ? rd_wr_addr_q : rd_s1_addr_q),
      .ram_wdata(rd_wr_line_q),
      .ram_rdata(rd_ram_rdata)
  );

  // beat push, low half then high half
  reg rd_s2_valid_q;
  reg rd_s2_two_q;
  reg rd_s2_last_q;
  reg [HW_CLIENT_W-1:0] rd_s2_client_q;
  reg [HW_SLOT_W-1:0] rd_s2_job_q;
  reg rd_s3_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s2_valid_q <= 1'b0;
      rd_s3_valid_q <= 1'b0;
    end else begin
      rd_s2_valid_q <= rd_s1_valid_q;
      rd_s3_valid_q <= rd_s2_valid_q && rd_s2_two_q;
    end
  end

  always @(posedge clk) begin
    if (rd_s1_valid_q) begin
      rd_s2_two_q    <= rd_s1_two_q;
      rd_s2_last_q   <= rd_s1_last_q;
      rd_s2_client_q <= rd_s1_client_q;
      rd_s2_job_q    <= rd_s1_job_q;
    end
  end

  wire rd_push = rd_s2_valid_q || rd_s3_valid_q;
  wire [OUTQ_W-1:0] rd_push_entry = rd_s3_valid_q ?
      {rd_ram_rdata[LINE_W-1:HW_DATA_W], rd_s2_client_q, rd_s2_job_q, rd_s2_last_q} :
      {rd_ram_rdata[HW_DATA_W-1:0], rd_s2_client_q, rd_s2_job_q, rd_s2_last_q && !rd_s2_two_q};

  // delivery queue
  wire rd_outq_valid;
  wire [OUTQ_W-1:0] rd_outq_data;
  wire [HW_CLIENT_W-1:0] rd_outq_client = rd_outq_data[HW_SLOT_W+1+:HW_CLIENT_W];
  wire [HW_SLOT_W-1:0] rd_outq_job = rd_outq_data[1+:HW_SLOT_W];
  wire rd_outq_pop;

  hw_fifo #(
      .WIDTH  (OUTQ_W),
      .DEPTH  (OUTQ_DEPTH),
      .DEPTH_W(OUTQ_DEPTH_W)
  ) u_outq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (rd_push),
      .in_ready  (rd_outq_in_ready),
      .in_data   (rd_push_entry),
      .out_valid (rd_outq_valid),
      .out_ready (rd_outq_pop),
      .out_data  (rd_outq_data),
      .fifo_count(rd_outq_count)
  );

  // output register
  reg [HW_DATA_W-1:0] rd_out_data_q;
  reg rd_out_last_q;
  reg [HW_SLOT_W-1:0] rd_out_job_q;

  // Kills are taken one cycle early from the job table, so that a beat of a killed job is
  // dropped or withdrawn at the edge where job_kill rises. rd_data carries no slot, and the
  // client drops the job at that edge without a handshake.
  wire rd_outq_killed = job_kill_next[rd_outq_job];
  wire rd_out_killed = job_kill_next[rd_out_job_q];
  wire rd_out_taken = |(rd_out_valid_q & rd_data_ready);
  wire rd_out_free = !rd_out_full || rd_out_taken || rd_out_killed;
  wire rd_out_load = rd_outq_valid && !rd_outq_killed && rd_out_free;

  assign rd_outq_pop = rd_outq_valid && (rd_outq_killed || rd_out_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid_q <= {HW_CLIENTS{1'b0}};
    end else if (rd_out_free) begin
      for (c = 0; c < HW_CLIENTS; c = c + 1) begin
        rd_out_valid_q[c] <= rd_out_load && (rd_outq_client == c[HW_CLIENT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (rd_out_load) begin
      rd_out_data_q <= rd_outq_data[OUTQ_W-1-:HW_DATA_W];
      rd_out_last_q <= rd_outq_data[0];
      rd_out_job_q  <= rd_outq_job;
    end
  end

  assign rd_data_valid = rd_out_valid_q;
  assign rd_data = rd_out_data_q;
  assign rd_data_last = rd_out_last_q;

  // beats selected but not yet queued
  wire [OUTQ_DEPTH_W:0] rd_sel_count = rd_sel ? (rd_sel_two ? 2 : 1) : 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inflight_q <= {(OUTQ_DEPTH_W + 1) {1'b0}};
    end else begin
      rd_inflight_q <= rd_inflight_q + rd_sel_count - {{OUTQ_DEPTH_W{1'b0}}, rd_push};
    end
  end

  // beats per slot between select and the output register
  reg [PIPE_CNT_W-1:0] rd_pipe_count_q[0:HW_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        rd_pipe_count_q[i] <= {PIPE_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        rd_pipe_count_q[i] <= rd_pipe_count_q[i]
            + ((rd_sel_job == i[HW_SLOT_W-1:0]) ? rd_sel_count : {(OUTQ_DEPTH_W + 1) {1'b0}})
            - {{(PIPE_CNT_W - 1) {1'b0}}, (rd_outq_pop && (rd_outq_job == i[HW_SLOT_W-1:0]))};
      end
    end
  end

  // landing slot release, one per cycle
  wire [LAND_SLOTS-1:0] rd_lnd_releasable = rd_lnd_alloc_q & rd_lnd_deq_q & rd_lnd_done_q;
  wire [LAND_SLOTS-1:0] rd_lnd_release = rd_lnd_releasable & (~rd_lnd_releasable + 1'b1);
  reg  [LAND_SLOTS-1:0] rd_lnd_deq_set;

  always @(*) begin
    rd_release_client = {HW_CLIENT_W{1'b0}};
    for (i = 0; i < LAND_SLOTS; i = i + 1) begin
      if (rd_lnd_release[i]) begin
        rd_release_client = rd_release_client | rd_lnd_client_q[i];
      end
    end
    rd_lnd_deq_set = {LAND_SLOTS{1'b0}};
    for (c = 0; c < HW_CLIENTS; c = c + 1) begin
      if (rd_del_pop[c]) begin
        rd_lnd_deq_set = rd_lnd_deq_set | ({{(LAND_SLOTS - 1) {1'b0}}, 1'b1} << rd_del_land[c*LAND_W+:LAND_W]);
      end
    end
  end

  assign rd_release   = |rd_lnd_releasable;
  assign rd_lnd_alloc = rd_lnd_alloc_q;

  // landing slot flags
  wire [LAND_SLOTS-1:0] rd_lnd_alloc_set = rd_alloc_set;
  wire [LAND_SLOTS-1:0] rd_lnd_arrive =
      (rd_r_take && rd_r_line_done) ? ({{(LAND_SLOTS - 1) {1'b0}}, 1'b1} << rd_r_land) :
      {LAND_SLOTS{1'b0}};
  reg [LAND_SLOTS-1:0] rd_lnd_killed;

  always @(*) begin
    for (i = 0; i < LAND_SLOTS; i = i + 1) begin
      rd_lnd_killed[i] = job_kill[rd_lnd_job_q[i]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lnd_alloc_q <= {LAND_SLOTS{1'b0}};
      rd_lnd_dead_q  <= {LAND_SLOTS{1'b0}};
      rd_lnd_done_q  <= {LAND_SLOTS{1'b0}};
      rd_lnd_deq_q   <= {LAND_SLOTS{1'b0}};
      for (i = 0; i < LAND_SLOTS; i = i + 1) begin
        rd_lnd_arrived_q[i] <= {LAND_BEATS_W{1'b0}};
      end
    end else begin
      rd_lnd_alloc_q <= (rd_lnd_alloc_q & ~rd_lnd_release) | rd_lnd_alloc_set;
      rd_lnd_dead_q <= ((rd_lnd_dead_q | (rd_lnd_alloc_q & rd_lnd_killed)) & ~rd_lnd_alloc_set);
      rd_lnd_done_q  <= ((rd_lnd_done_q | (rd_r_last_q ? rd_lnd_arrive : {LAND_SLOTS{1'b0}}))
          & ~rd_lnd_alloc_set);
      rd_lnd_deq_q <= (rd_lnd_deq_q | rd_lnd_deq_set) & ~rd_lnd_alloc_set;
      for (i = 0; i < LAND_SLOTS; i = i + 1) begin
        if (rd_lnd_alloc_set[i]) begin
          rd_lnd_arrived_q[i] <= {LAND_BEATS_W{1'b0}};
        end else if (rd_lnd_arrive[i]) begin
          rd_lnd_arrived_q[i] <= rd_r_beat + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LAND_SLOTS; i = i + 1) begin
        rd_lnd_job_q[i]    <= {HW_SLOT_W{1'b0}};
        rd_lnd_beats_q[i]  <= {LAND_BEATS_W{1'b0}};
        rd_lnd_client_q[i] <= {HW_CLIENT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < LAND_SLOTS; i = i + 1) begin
        if (rd_lnd_alloc_set[i]) begin
          rd_lnd_job_q[i]    <= rd_alloc_job;
          rd_lnd_beats_q[i]  <= rd_alloc_beats;
          rd_lnd_client_q[i] <= rd_alloc_client;
        end
      end
    end
  end

  // busy per job slot
  reg [HW_SLOTS-1:0] rd_busy_land;

  always @(*) begin
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      rd_busy_land[i] = (rd_pipe_count_q[i] != {PIPE_CNT_W{1'b0}}) ||
          (rd_out_full && (rd_out_job_q == i[HW_SLOT_W-1:0]));
      for (c = 0; c < LAND_SLOTS; c = c + 1) begin
        if (rd_lnd_alloc_q[c] && (rd_lnd_job_q[c] == i[HW_SLOT_W-1:0])) begin
          rd_busy_land[i] = 1'b1;
        end
      end
    end
  end

  assign rd_busy = rd_busy_land | rd_req_busy;

endmodule
