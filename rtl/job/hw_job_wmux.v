module hw_job_wmux (
    clk,
    rst_n,
    out_burst_valid,
    out_burst_ready,
    out_burst_addr,
    out_burst_beats,
    out_burst_slot,
    out_burst_half,
    out_drain_en,
    out_drain_half,
    out_drain_index,
    out_drain_data,
    out_release_valid,
    out_release_half,
    bmp_burst_valid,
    bmp_burst_ready,
    bmp_burst_addr,
    bmp_burst_beats,
    bmp_burst_slot,
    bmp_burst_half,
    bmp_drain_en,
    bmp_drain_half,
    bmp_drain_index,
    bmp_drain_data,
    bmp_release_valid,
    bmp_release_half,
    rec_valid,
    rec_ready,
    rec_addr,
    rec_data,
    rec_slot,
    rec_done_valid,
    rec_done_slot,
    rec_done_err,
    berr_valid,
    berr_slot,
    mux_busy,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_HALF_W = 5;
  localparam BMP_HALF_W = 3;
  localparam BEATS_W = 6;
  localparam ENTRY_W = HW_DATA_W + HW_STRB_W;
  localparam MAX_BURSTS = 8;
  localparam OUTSTANDING_W = 4;
  localparam SOURCES = 3;
  localparam SRC_W = 2;
  localparam SRC_OUTPUT = 2'd0;
  localparam SRC_BITMAP = 2'd1;
  localparam SRC_RECORD = 2'd2;
  localparam WQ_W = SRC_W + 1 + BEATS_W;
  localparam WQ_DEPTH = 8;
  localparam WQ_DEPTH_W = 3;
  localparam WFIFO_W = ENTRY_W + 1;
  localparam WDATA_SLOTS = 4;
  localparam WFIFO_DEPTH = WDATA_SLOTS - 1;
  localparam WFIFO_DEPTH_W = 2;
  localparam BQ_DEPTH = 8;
  localparam BQ_DEPTH_W = 3;
  localparam SLOT_CNT_W = 4;
  localparam AXI_SIZE_BEAT = 3'd6;
  localparam AXI_BURST_INCR = 2'b01;
  localparam AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam AXI_RESP_OKAY = 2'b00;

  input wire clk;
  input wire rst_n;

  // output buffer
  input wire out_burst_valid;
  output wire out_burst_ready;
  input wire [HW_ALIGN_ADDR_W-1:0] out_burst_addr;
  input wire [OUT_HALF_W:0] out_burst_beats;
  input wire [HW_SLOT_W-1:0] out_burst_slot;
  input wire out_burst_half;
  output wire out_drain_en;
  output wire out_drain_half;
  output wire [OUT_HALF_W-1:0] out_drain_index;
  input wire [ENTRY_W-1:0] out_drain_data;
  output wire out_release_valid;
  output wire out_release_half;

  // bitmap buffer
  input wire bmp_burst_valid;
  output wire bmp_burst_ready;
  input wire [HW_ALIGN_ADDR_W-1:0] bmp_burst_addr;
  input wire [BMP_HALF_W:0] bmp_burst_beats;
  input wire [HW_SLOT_W-1:0] bmp_burst_slot;
  input wire bmp_burst_half;
  output wire bmp_drain_en;
  output wire bmp_drain_half;
  output wire [BMP_HALF_W-1:0] bmp_drain_index;
  input wire [ENTRY_W-1:0] bmp_drain_data;
  output wire bmp_release_valid;
  output wire bmp_release_half;

  // records
  input wire rec_valid;
  output wire rec_ready;
  input wire [HW_ALIGN_ADDR_W-1:0] rec_addr;
  input wire [HW_DATA_W-1:0] rec_data;
  input wire [HW_SLOT_W-1:0] rec_slot;
  output wire rec_done_valid;
  output wire [HW_SLOT_W-1:0] rec_done_slot;
  output wire rec_done_err;

  // write response errors and busy
  output wire berr_valid;
  output wire [HW_SLOT_W-1:0] berr_slot;
  output wire [HW_SLOTS-1:0] mux_busy;

  output wire [3:0] m_axi_awid;
  output wire [39:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [511:0] m_axi_wdata;
  output wire [63:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  integer i;

  // response ready, high once out of reset
  reg wm_bready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_bready_q <= 1'b0;
    end else begin
      wm_bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = wm_bready_q;

  // address arbitration
  reg wm_aw_valid_q;
  reg [SRC_W-1:0] wm_aw_src_q;
  reg [HW_ALIGN_ADDR_W-1:0] wm_aw_addr_q;
  reg [BEATS_W-1:0] wm_aw_len_q;
  reg [HW_SLOT_W-1:0] wm_aw_slot_q;
  reg [OUTSTANDING_W-1:0] wm_outstanding_q;
  reg wm_rec_full_q;
  reg [HW_DATA_W-1:0] wm_rec_data_q;
  wire wm_wq_ready;
  wire [SOURCES-1:0] wm_aw_request;
  wire [SOURCES-1:0] wm_aw_grant;
  wire wm_b_fire;

  wire wm_aw_fire = wm_aw_valid_q && m_axi_awready;
  wire wm_aw_open = (!wm_aw_valid_q || m_axi_awready) && wm_wq_ready
      && (wm_outstanding_q < MAX_BURSTS);

  assign wm_aw_request = {rec_valid && !wm_rec_full_q, bmp_burst_valid, out_burst_valid}
      & {SOURCES{wm_aw_open}};

  hw_job_rr #(
      .WIDTH(SOURCES)
  ) u_aw_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(wm_aw_request),
      .rr_advance(1'b1),
      .rr_grant  (wm_aw_grant)
  );

  wire wm_aw_load = |wm_aw_grant;
  wire [SRC_W-1:0] wm_load_src = wm_aw_grant[SRC_RECORD] ? SRC_RECORD :
      wm_aw_grant[SRC_BITMAP] ? SRC_BITMAP : SRC_OUTPUT;

  assign out_burst_ready = wm_aw_grant[SRC_OUTPUT];
  assign bmp_burst_ready = wm_aw_grant[SRC_BITMAP];
  assign rec_ready = wm_aw_grant[SRC_RECORD];

  reg [HW_ALIGN_ADDR_W-1:0] wm_load_addr;
  reg [BEATS_W-1:0] wm_load_beats;
  reg [HW_SLOT_W-1:0] wm_load_slot;
  reg wm_load_half;

  always @(*) begin
    case (wm_load_src)
      SRC_OUTPUT: begin
        wm_load_addr  = out_burst_addr;
        wm_load_beats = out_burst_beats;
        wm_load_slot  = out_burst_slot;
        wm_load_half  = out_burst_half;
      end
      SRC_BITMAP: begin
        wm_load_addr  = bmp_burst_addr;
        wm_load_beats = {{(BEATS_W - BMP_HALF_W - 1) {1'b0}}, bmp_burst_beats};
        wm_load_slot  = bmp_burst_slot;
        wm_load_half  = bmp_burst_half;
      end
      default: begin
        wm_load_addr  = rec_addr;
        wm_load_beats = {{(BEATS_W - 1) {1'b0}}, 1'b1};
        wm_load_slot  = rec_slot;
        wm_load_half  = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_aw_valid_q <= 1'b0;
      wm_aw_src_q   <= SRC_OUTPUT;
      wm_aw_addr_q  <= {HW_ALIGN_ADDR_W{1'b0}};
      wm_aw_len_q   <= {BEATS_W{1'b0}};
      wm_aw_slot_q  <= {HW_SLOT_W{1'b0}};
    end else if (wm_aw_load) begin
      wm_aw_valid_q <= 1'b1;
      wm_aw_src_q   <= wm_load_src;
      wm_aw_addr_q  <= wm_load_addr;
      wm_aw_len_q   <= wm_load_beats - 1'b1;
      wm_aw_slot_q  <= wm_load_slot;
    end else if (wm_aw_fire) begin
      wm_aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awid = {{(HW_ID_W - SRC_W) {1'b0}}, wm_aw_src_q};
  assign m_axi_awaddr = {wm_aw_addr_q, {HW_BEAT_W{1'b0}}};
  assign m_axi_awlen = {{(8 - BEATS_W) {1'b0}}, wm_aw_len_q};
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = wm_aw_valid_q;

  // bursts between address load and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else begin
      wm_outstanding_q <= wm_outstanding_q + {{(OUTSTANDING_W - 1) {1'b0}}, wm_aw_load}
          - {{(OUTSTANDING_W - 1) {1'b0}}, wm_b_fire};
    end
  end

  // write data order follows address order
  wire wm_wq_valid;
  wire [WQ_W-1:0] wm_wq_data;
  wire wm_wq_pop;

  // level watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WQ_DEPTH_W:0] wm_wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hw_fifo #(
      .WIDTH  (WQ_W),
      .DEPTH  (WQ_DEPTH),
      .DEPTH_W(WQ_DEPTH_W)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (wm_aw_load),
      .in_ready  (wm_wq_ready),
      .in_data   ({wm_load_src, wm_load_half, wm_load_beats}),
      .out_valid (wm_wq_valid),
      .out_ready (wm_wq_pop),
      .out_data  (wm_wq_data),
      .fifo_count(wm_wq_count)
  );

  wire [SRC_W-1:0] wm_wq_src = wm_wq_data[WQ_W-1-:SRC_W];
  wire wm_wq_half = wm_wq_data[BEATS_W];
  wire [BEATS_W-1:0] wm_wq_beats = wm_wq_data[BEATS_W-1:0];

  // buffer reads, one beat per cycle against the data fifo credit
  reg [BEATS_W-1:0] wm_rd_index_q;
  reg wm_rd1_valid_q;
  reg [SRC_W-1:0] wm_rd1_src_q;
  reg wm_rd1_last_q;
  wire [WFIFO_DEPTH_W:0] wm_wf_count;

  // fifo ready is watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire wm_wf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg wm_w_valid_q;
  wire wm_rd_credit = (wm_wf_count + {{WFIFO_DEPTH_W{1'b0}}, wm_rd1_valid_q} +
      {{WFIFO_DEPTH_W{1'b0}}, wm_w_valid_q}) < WDATA_SLOTS;
  wire wm_rd = wm_wq_valid && wm_rd_credit;
  wire wm_rd_last = (wm_rd_index_q == wm_wq_beats - 1'b1);

  assign wm_wq_pop = wm_rd && wm_rd_last;
  assign out_drain_en = wm_rd && (wm_wq_src == SRC_OUTPUT);
  assign out_drain_half = wm_wq_half;
  assign out_drain_index = wm_rd_index_q[OUT_HALF_W-1:0];
  assign bmp_drain_en = wm_rd && (wm_wq_src == SRC_BITMAP);
  assign bmp_drain_half = wm_wq_half;
  assign bmp_drain_index = wm_rd_index_q[BMP_HALF_W-1:0];

  // a half is handed back once its last beat has been read out of the ram
  assign out_release_valid = wm_wq_pop && (wm_wq_src == SRC_OUTPUT);
  assign out_release_half = wm_wq_half;
  assign bmp_release_valid = wm_wq_pop && (wm_wq_src == SRC_BITMAP);
  assign bmp_release_half = wm_wq_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_rd_index_q  <= {BEATS_W{1'b0}};
      wm_rd1_valid_q <= 1'b0;
      wm_rd1_src_q   <= SRC_OUTPUT;
      wm_rd1_last_q  <= 1'b0;
    end else begin
      wm_rd1_valid_q <= wm_rd;
      if (wm_rd) begin
        wm_rd_index_q <= wm_rd_last ? {BEATS_W{1'b0}} : wm_rd_index_q + 1'b1;
        wm_rd1_src_q  <= wm_wq_src;
        wm_rd1_last_q <= wm_rd_last;
      end
    end
  end

  // record buffer, freed when its beat reaches the data fifo
  wire wm_rec_pushed = wm_rd1_valid_q && (wm_rd1_src_q == SRC_RECORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_rec_full_q <= 1'b0;
    end else if (wm_aw_grant[SRC_RECORD]) begin
      wm_rec_full_q <= 1'b1;
    end else if (wm_rec_pushed) begin
      wm_rec_full_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wm_aw_grant[SRC_RECORD]) begin
      wm_rec_data_q <= rec_data;
    end
  end

  // write data fifo
  reg [ENTRY_W-1:0] wm_rd1_entry;
  wire wm_wf_valid;
  wire wm_w_free;
  wire [WFIFO_W-1:0] wm_wf_data;

  always @(*) begin
    case (wm_rd1_src_q)
      SRC_OUTPUT: wm_rd1_entry = out_drain_data;
      SRC_BITMAP: wm_rd1_entry = bmp_drain_data;
      default: wm_rd1_entry = {{HW_STRB_W{1'b1}}, wm_rec_data_q};
    endcase
  end

  hw_fifo #(
      .WIDTH  (WFIFO_W),
      .DEPTH  (WFIFO_DEPTH),
      .DEPTH_W(WFIFO_DEPTH_W)
  ) u_wfifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (wm_rd1_valid_q),
      .in_ready  (wm_wf_in_ready),
      .in_data   ({wm_rd1_last_q, wm_rd1_entry}),
      .out_valid (wm_wf_valid),
      .out_ready (wm_w_free),
      .out_data  (wm_wf_data),
      .fifo_count(wm_wf_count)
  );

  // write data register
  reg [WFIFO_W-1:0] wm_w_data_q;

  assign wm_w_free = !wm_w_valid_q || m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_w_valid_q <= 1'b0;
    end else if (wm_w_free) begin
      wm_w_valid_q <= wm_wf_valid;
    end
  end

  always @(posedge clk) begin
    if (wm_w_free && wm_wf_valid) begin
      wm_w_data_q <= wm_wf_data;
    end
  end

  assign m_axi_wvalid = wm_w_valid_q;
  assign m_axi_wlast  = wm_w_data_q[ENTRY_W];
  assign m_axi_wstrb  = wm_w_data_q[HW_DATA_W+:HW_STRB_W];
  assign m_axi_wdata  = wm_w_data_q[HW_DATA_W-1:0];

  // responses, matched per id in address order
  wire [SOURCES-1:0] wm_bq_push;
  wire [SOURCES-1:0] wm_bq_pop;
  wire [SOURCES-1:0] wm_bq_valid;
  wire [SOURCES*HW_SLOT_W-1:0] wm_bq_slot;

  // fifo readies are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SOURCES-1:0] wm_bq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wm_b_fire = m_axi_bvalid && wm_bready_q && (m_axi_bid < SOURCES)
      && wm_bq_valid[m_axi_bid[SRC_W-1:0]];

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_bq
      // level watched by the bound checker
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BQ_DEPTH_W:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign wm_bq_push[g] = wm_aw_fire && (wm_aw_src_q == g);
      assign wm_bq_pop[g]  = wm_b_fire && (m_axi_bid == g);

      hw_fifo #(
          .WIDTH  (HW_SLOT_W),
          .DEPTH  (BQ_DEPTH),
          .DEPTH_W(BQ_DEPTH_W)
      ) u_bq (
          .clk       (clk),
          .rst_n     (rst_n),
          .fifo_flush(1'b0),
          .in_valid  (wm_bq_push[g]),
          .in_ready  (wm_bq_in_ready[g]),
          .in_data   (wm_aw_slot_q),
          .out_valid (wm_bq_valid[g]),
          .out_ready (wm_bq_pop[g]),
          .out_data  (wm_bq_slot[g*HW_SLOT_W+:HW_SLOT_W]),
          .fifo_count(count)
      );
    end
  endgenerate

  wire [HW_SLOT_W-1:0] wm_b_slot = wm_bq_slot[m_axi_bid[SRC_W-1:0]*HW_SLOT_W+:HW_SLOT_W];
  wire wm_b_err = (m_axi_bresp != AXI_RESP_OKAY);
  wire wm_b_data = wm_b_fire && (m_axi_bid != HW_WID_RECORD);

  reg wm_berr_valid_q;
  reg [HW_SLOT_W-1:0] wm_berr_slot_q;
  reg wm_rec_done_valid_q;
  reg [HW_SLOT_W-1:0] wm_rec_done_slot_q;
  reg wm_rec_done_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_berr_valid_q     <= 1'b0;
      wm_berr_slot_q      <= {HW_SLOT_W{1'b0}};
      wm_rec_done_valid_q <= 1'b0;
      wm_rec_done_slot_q  <= {HW_SLOT_W{1'b0}};
      wm_rec_done_err_q   <= 1'b0;
    end else begin
      wm_berr_valid_q     <= wm_b_data && wm_b_err;
      wm_rec_done_valid_q <= wm_b_fire && (m_axi_bid == HW_WID_RECORD);
      if (wm_b_fire) begin
        wm_berr_slot_q     <= wm_b_slot;
        wm_rec_done_slot_q <= wm_b_slot;
        wm_rec_done_err_q  <= wm_b_err;
      end
    end
  end

  assign berr_valid = wm_berr_valid_q;
  assign berr_slot = wm_berr_slot_q;
  assign rec_done_valid = wm_rec_done_valid_q;
  assign rec_done_slot = wm_rec_done_slot_q;
  assign rec_done_err = wm_rec_done_err_q;

  // output and bitmap bursts per job slot, from address load to response
  reg [SLOT_CNT_W-1:0] wm_slot_count_q[0:HW_SLOTS-1];
  wire wm_load_data = wm_aw_load && (wm_load_src != SRC_RECORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        wm_slot_count_q[i] <= {SLOT_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        wm_slot_count_q[i] <= wm_slot_count_q[i]
            + {{(SLOT_CNT_W - 1) {1'b0}}, (wm_load_data && (wm_load_slot == i[HW_SLOT_W-1:0]))}
            - {{(SLOT_CNT_W - 1) {1'b0}}, (wm_b_data && (wm_b_slot == i[HW_SLOT_W-1:0]))};
      end
    end
  end

  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign mux_busy[g] = (wm_slot_count_q[g] != {SLOT_CNT_W{1'b0}});
    end
  endgenerate

endmodule
