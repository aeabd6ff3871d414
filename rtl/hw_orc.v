module hw_orc #(
    parameter INF_ENABLE = 1,
    parameter FLT_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // memory port
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq
);

  `include "hw_orc_defs.vh"

  wire                                    rst_sync_n;

  // per-slot job configuration
  wire [          HW_SLOTS*HW_ADDR_W-1:0] job_stream_addr;
  wire [          HW_SLOTS*HW_SOFF_W-1:0] job_stream_len;
  wire [                    HW_SLOTS-1:0] job_zlib;
  wire [     HW_SLOTS*HW_CHUNK_LEN_W-1:0] job_chunk_limit;
  wire [                  HW_SLOTS*2-1:0] job_width;
  wire [                    HW_SLOTS-1:0] job_signed;
  wire [         HW_SLOTS*HW_COUNT_W-1:0] job_count;
  wire [                  HW_SLOTS*3-1:0] job_mode;
  wire [                  HW_SLOTS*3-1:0] job_op_a;
  wire [                  HW_SLOTS*3-1:0] job_op_b;
  wire [         HW_SLOTS*HW_VALUE_W-1:0] job_bound_a;
  wire [         HW_SLOTS*HW_VALUE_W-1:0] job_bound_b;
  wire [    HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmi_addr;
  wire [                    HW_SLOTS-1:0] job_bmo_en;
  wire [                    HW_SLOTS-1:0] job_kill;

  // job start
  wire                                    js_valid;
  wire                                    js_ready;
  wire [                   HW_SLOT_W-1:0] js_slot;

  // teardown
  wire [                    HW_SLOTS-1:0] chk_busy;
  wire [                    HW_SLOTS-1:0] inf_busy;
  wire [                    HW_SLOTS-1:0] stg_busy;
  wire [                    HW_SLOTS-1:0] hdr_busy;
  wire [                    HW_SLOTS-1:0] dec_busy;
  wire [                    HW_SLOTS-1:0] flt_busy;

  // error reports
  wire                                    chk_err_valid;
  wire [                   HW_SLOT_W-1:0] chk_err_slot;
  wire [                             7:0] chk_err_code;
  wire [                   HW_SOFF_W-1:0] chk_err_soff;
  wire                                    inf_err_valid;
  wire [                   HW_SLOT_W-1:0] inf_err_slot;
  wire [                             7:0] inf_err_code;
  wire [                   HW_SOFF_W-1:0] inf_err_soff;
  wire                                    stg_err_valid;
  wire [                   HW_SLOT_W-1:0] stg_err_slot;
  wire [                             7:0] stg_err_code;
  wire [                   HW_SOFF_W-1:0] stg_err_soff;
  wire [                   HW_DOFF_W-1:0] stg_err_doff;
  wire                                    hdr_err_valid;
  wire [                   HW_SLOT_W-1:0] hdr_err_slot;
  wire [                             7:0] hdr_err_code;
  wire [                   HW_SOFF_W-1:0] hdr_err_soff;
  wire [                   HW_DOFF_W-1:0] hdr_err_doff;
  wire                                    dec_err_valid;
  wire [                   HW_SLOT_W-1:0] dec_err_slot;
  wire [                             7:0] dec_err_code;
  wire [                   HW_SOFF_W-1:0] dec_err_soff;
  wire [                   HW_DOFF_W-1:0] dec_err_doff;
  wire                                    stg_ecc_fixed;
  wire [                   HW_SLOT_W-1:0] stg_ecc_fixed_slot;

  // read streamer clients
  wire [                  HW_CLIENTS-1:0] rd_req_valid;
  wire [                  HW_CLIENTS-1:0] rd_req_ready;
  wire [        HW_CLIENTS*HW_ADDR_W-1:0] rd_req_addr;
  wire [    HW_CLIENTS*HW_RD_BEATS_W-1:0] rd_req_beats;
  wire [        HW_CLIENTS*HW_SLOT_W-1:0] rd_req_slot;
  wire [                  HW_CLIENTS-1:0] rd_data_valid;
  wire [                  HW_CLIENTS-1:0] rd_data_ready;
  wire                                    rd_stream_room;
  wire [                   HW_DATA_W-1:0] rd_data;
  wire                                    rd_data_last;

  // order queue
  wire                                    oq_valid;
  wire                                    oq_ready;
  wire [                   HW_SLOT_W-1:0] oq_slot;
  wire [                   HW_PROD_W-1:0] oq_producer;
  wire                                    oq_eoj;
  wire [                   HW_SOFF_W-1:0] oq_hdr_off;

  // staging producers, index 0 is the bypass
  wire [                HW_PRODUCERS-1:0] pl_valid;
  wire [                HW_PRODUCERS-1:0] pl_ready;
  wire [      HW_PRODUCERS*HW_LINE_W-1:0] pl_data;
  wire [HW_PRODUCERS*HW_LINE_BYTES_W-1:0] pl_bytes;
  wire [                HW_PRODUCERS-1:0] pl_last;

  // inflate tickets
  // the build without inflate has no ticket sink
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                    tk_valid;
  wire                                    tk_ready;
  wire [                             2:0] tk_engine;
  wire [                   HW_SLOT_W-1:0] tk_slot;
  wire [                   HW_ADDR_W-1:0] tk_addr;
  wire [              HW_CHUNK_LEN_W-1:0] tk_len;
  wire [              HW_CHUNK_LEN_W-1:0] tk_limit;
  wire [                   HW_SOFF_W-1:0] tk_hdr_off;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  HW_ENGINES-1:0] inf_idle;

  // staged byte stream
  wire                                    sb_valid;
  wire                                    sb_ready;
  wire [                   HW_DATA_W-1:0] sb_data;
  wire [                             6:0] sb_bytes;
  wire [                   HW_SLOT_W-1:0] sb_slot;
  wire                                    sb_eoj;
  wire [                   HW_SOFF_W-1:0] sb_chunk_off;
  wire [                   HW_DOFF_W-1:0] sb_dec_off;

  // run commands and run buffer
  wire                                    rc_valid;
  wire                                    rc_ready;
  wire [                   HW_SLOT_W-1:0] rc_slot;
  wire [                             1:0] rc_type;
  wire [                HW_RUN_LEN_W-1:0] rc_len;
  wire                                    rc_half;
  wire [                  HW_VALUE_W-1:0] rc_first;
  wire [                  HW_VALUE_W-1:0] rc_delta;
  wire                                    rc_fixed;
  wire                                    rc_eoj;
  wire [                   HW_SOFF_W-1:0] rc_soff;
  wire [                   HW_DOFF_W-1:0] rc_doff;
  wire                                    rb_rd_en;
  wire                                    rb_rd_half;
  wire [                             4:0] rb_rd_group;
  wire [         HW_LANES*HW_VALUE_W-1:0] rb_rd_data;
  wire                                    rb_release;
  wire                                    rb_release_half;
  wire                                    pt_wr_valid;
  wire                                    pt_wr_half;
  wire                                    pt_wr_clear;
  wire [                    HW_LANES-1:0] pt_wr_lanes;
  wire [                  HW_LANES*5-1:0] pt_wr_ordinal;
  wire [                  HW_LANES*9-1:0] pt_wr_index;
  wire [         HW_LANES*HW_VALUE_W-1:0] pt_wr_value;

  // decoded values
  wire                                    dv_valid;
  wire                                    dv_ready;
  wire [         HW_LANES*HW_VALUE_W-1:0] dv_data;
  wire [               HW_LANE_CNT_W-1:0] dv_count;
  wire [                  HW_COUNT_W-1:0] dv_row;
  wire [                   HW_SLOT_W-1:0] dv_slot;
  wire                                    dv_eoj;

  // output and bitmap beats
  wire                                    ob_valid;
  wire                                    ob_ready;
  wire [                   HW_DATA_W-1:0] ob_data;
  wire [                             6:0] ob_bytes;
  wire [                   HW_SLOT_W-1:0] ob_slot;
  wire                                    ob_eoj;
  wire [                  HW_COUNT_W-1:0] ob_values;
  wire [                  HW_COUNT_W-1:0] ob_rows;
  wire                                    bb_valid;
  wire                                    bb_ready;
  wire [                   HW_DATA_W-1:0] bb_data;
  wire [                             6:0] bb_bytes;
  wire [                   HW_SLOT_W-1:0] bb_slot;
  wire                                    bb_eoj;

  hw_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  hw_job #(
      .INF_ENABLE(INF_ENABLE),
      .FLT_ENABLE(FLT_ENABLE)
  ) u_job (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .irq               (irq),
      .job_stream_addr   (job_stream_addr),
      .job_stream_len    (job_stream_len),
      .job_zlib          (job_zlib),
      .job_chunk_limit   (job_chunk_limit),
      .job_width         (job_width),
      .job_signed        (job_signed),
      .job_count         (job_count),
      .job_mode          (job_mode),
      .job_op_a          (job_op_a),
      .job_op_b          (job_op_b),
      .job_bound_a       (job_bound_a),
      .job_bound_b       (job_bound_b),
      .job_bmi_addr      (job_bmi_addr),
      .job_bmo_en        (job_bmo_en),
      .job_kill          (job_kill),
      .js_valid          (js_valid),
      .js_ready          (js_ready),
      .js_slot           (js_slot),
      .chk_busy          (chk_busy),
      .inf_busy          (inf_busy),
      .stg_busy          (stg_busy),
      .hdr_busy          (hdr_busy),
      .dec_busy          (dec_busy),
      .flt_busy          (flt_busy),
      .chk_err_valid     (chk_err_valid),
      .chk_err_slot      (chk_err_slot),
      .chk_err_code      (chk_err_code),
      .chk_err_soff      (chk_err_soff),
      .inf_err_valid     (inf_err_valid),
      .inf_err_slot      (inf_err_slot),
      .inf_err_code      (inf_err_code),
      .inf_err_soff      (inf_err_soff),
      .stg_err_valid     (stg_err_valid),
      .stg_err_slot      (stg_err_slot),
      .stg_err_code      (stg_err_code),
      .stg_err_soff      (stg_err_soff),
      .stg_err_doff      (stg_err_doff),
      .hdr_err_valid     (hdr_err_valid),
      .hdr_err_slot      (hdr_err_slot),
      .hdr_err_code      (hdr_err_code),
      .hdr_err_soff      (hdr_err_soff),
      .hdr_err_doff      (hdr_err_doff),
      .dec_err_valid     (dec_err_valid),
      .dec_err_slot      (dec_err_slot),
      .dec_err_code      (dec_err_code),
      .dec_err_soff      (dec_err_soff),
      .dec_err_doff      (dec_err_doff),
      .stg_ecc_fixed     (stg_ecc_fixed),
      .stg_ecc_fixed_slot(stg_ecc_fixed_slot),
      .rd_req_valid      (rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req_addr       (rd_req_addr),
      .rd_req_beats      (rd_req_beats),
      .rd_req_slot       (rd_req_slot),
      .rd_data_valid     (rd_data_valid),
      .rd_data_ready     (rd_data_ready),
      .rd_stream_room    (rd_stream_room),
      .rd_data           (rd_data),
      .rd_data_last      (rd_data_last),
      .ob_valid          (ob_valid),
      .ob_ready          (ob_ready),
      .ob_data           (ob_data),
      .ob_bytes          (ob_bytes),
      .ob_slot           (ob_slot),
      .ob_eoj            (ob_eoj),
      .ob_values         (ob_values),
      .ob_rows           (ob_rows),
      .bb_valid          (bb_valid),
      .bb_ready          (bb_ready),
      .bb_data           (bb_data),
      .bb_bytes          (bb_bytes),
      .bb_slot           (bb_slot),
      .bb_eoj            (bb_eoj)
  );

  hw_chk #(
      .INF_ENABLE(INF_ENABLE)
  ) u_chk (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .js_valid       (js_valid),
      .js_ready       (js_ready),
      .js_slot        (js_slot),
      .job_stream_addr(job_stream_addr),
      .job_stream_len (job_stream_len),
      .job_zlib       (job_zlib),
      .job_chunk_limit(job_chunk_limit),
      .job_kill       (job_kill),
      .chk_busy       (chk_busy),
      .rd_req_valid   (rd_req_valid[HW_CLIENT_STREAM]),
      .rd_req_ready   (rd_req_ready[HW_CLIENT_STREAM]),
      .rd_req_addr    (rd_req_addr[HW_CLIENT_STREAM*HW_ADDR_W+:HW_ADDR_W]),
      .rd_req_beats   (rd_req_beats[HW_CLIENT_STREAM*HW_RD_BEATS_W+:HW_RD_BEATS_W]),
      .rd_req_slot    (rd_req_slot[HW_CLIENT_STREAM*HW_SLOT_W+:HW_SLOT_W]),
      .rd_data_valid  (rd_data_valid[HW_CLIENT_STREAM]),
      .rd_data_ready  (rd_data_ready[HW_CLIENT_STREAM]),
      .rd_data_room   (rd_stream_room),
      .rd_data        (rd_data),
      .rd_data_last   (rd_data_last),
      .oq_valid       (oq_valid),
      .oq_ready       (oq_ready),
      .oq_slot        (oq_slot),
      .oq_producer    (oq_producer),
      .oq_eoj         (oq_eoj),
      .oq_hdr_off     (oq_hdr_off),
      .bp_valid       (pl_valid[HW_PROD_BYPASS]),
      .bp_ready       (pl_ready[HW_PROD_BYPASS]),
      .bp_data        (pl_data[HW_PROD_BYPASS*HW_LINE_W+:HW_LINE_W]),
      .bp_bytes       (pl_bytes[HW_PROD_BYPASS*HW_LINE_BYTES_W+:HW_LINE_BYTES_W]),
      .bp_last        (pl_last[HW_PROD_BYPASS]),
      .tk_valid       (tk_valid),
      .tk_ready       (tk_ready),
      .tk_engine      (tk_engine),
      .tk_slot        (tk_slot),
      .tk_addr        (tk_addr),
      .tk_len         (tk_len),
      .tk_limit       (tk_limit),
      .tk_hdr_off     (tk_hdr_off),
      .inf_idle       (inf_idle),
      .chk_err_valid  (chk_err_valid),
      .chk_err_slot   (chk_err_slot),
      .chk_err_code   (chk_err_code),
      .chk_err_soff   (chk_err_soff)
  );

  // inflate engines, or in the build without them no engine ever takes a ticket
  generate
    if (INF_ENABLE != 0) begin : g_inf
      hw_inf u_inf (
          .clk(clk),
          .rst_n(rst_sync_n),
          .tk_valid(tk_valid),
          .tk_ready(tk_ready),
          .tk_engine(tk_engine),
          .tk_slot(tk_slot),
          .tk_addr(tk_addr),
          .tk_len(tk_len),
          .tk_limit(tk_limit),
          .tk_hdr_off(tk_hdr_off),
          .inf_idle(inf_idle),
          .job_kill(job_kill),
          .inf_busy(inf_busy),
          .rd_req_valid(rd_req_valid[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0]),
          .rd_req_ready(rd_req_ready[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0]),
          .rd_req_addr(rd_req_addr[HW_CLIENT_BITMAP*HW_ADDR_W-1:HW_CLIENT_ENGINE0*HW_ADDR_W]),
          .rd_req_beats (rd_req_beats[HW_CLIENT_BITMAP*HW_RD_BEATS_W-1:HW_CLIENT_ENGINE0*HW_RD_BEATS_W]),
          .rd_req_slot(rd_req_slot[HW_CLIENT_BITMAP*HW_SLOT_W-1:HW_CLIENT_ENGINE0*HW_SLOT_W]),
          .rd_data_valid(rd_data_valid[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0]),
          .rd_data_ready(rd_data_ready[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0]),
          .rd_data(rd_data),
          .rd_data_last(rd_data_last),
          .pl_valid(pl_valid[HW_PRODUCERS-1:HW_PROD_ENGINE0]),
          .pl_ready(pl_ready[HW_PRODUCERS-1:HW_PROD_ENGINE0]),
          .pl_data(pl_data[HW_PRODUCERS*HW_LINE_W-1:HW_PROD_ENGINE0*HW_LINE_W]),
          .pl_bytes(pl_bytes[HW_PRODUCERS*HW_LINE_BYTES_W-1:HW_PROD_ENGINE0*HW_LINE_BYTES_W]),
          .pl_last(pl_last[HW_PRODUCERS-1:HW_PROD_ENGINE0]),
          .inf_err_valid(inf_err_valid),
          .inf_err_slot(inf_err_slot),
          .inf_err_code(inf_err_code),
          .inf_err_soff(inf_err_soff)
      );
    end else begin : g_no_inf
      assign tk_ready = 1'b0;
      assign inf_idle = {HW_ENGINES{1'b0}};
      assign inf_busy = {HW_SLOTS{1'b0}};
      assign inf_err_valid = 1'b0;
      assign inf_err_slot = {HW_SLOT_W{1'b0}};
      assign inf_err_code = 8'h00;
      assign inf_err_soff = {HW_SOFF_W{1'b0}};
      assign rd_req_valid[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0] = {HW_ENGINES{1'b0}};
      assign rd_req_addr[HW_CLIENT_BITMAP*HW_ADDR_W-1:HW_CLIENT_ENGINE0*HW_ADDR_W] =
          {(HW_ENGINES * HW_ADDR_W) {1'b0}};
      assign rd_req_beats[HW_CLIENT_BITMAP*HW_RD_BEATS_W-1:HW_CLIENT_ENGINE0*HW_RD_BEATS_W] =
          {(HW_ENGINES * HW_RD_BEATS_W) {1'b0}};
      assign rd_req_slot[HW_CLIENT_BITMAP*HW_SLOT_W-1:HW_CLIENT_ENGINE0*HW_SLOT_W] =
          {(HW_ENGINES * HW_SLOT_W) {1'b0}};
      assign rd_data_ready[HW_CLIENT_BITMAP-1:HW_CLIENT_ENGINE0] = {HW_ENGINES{1'b0}};
      assign pl_valid[HW_PRODUCERS-1:HW_PROD_ENGINE0] = {HW_ENGINES{1'b0}};
      assign pl_data[HW_PRODUCERS*HW_LINE_W-1:HW_PROD_ENGINE0*HW_LINE_W] =
          {(HW_ENGINES * HW_LINE_W) {1'b0}};
      assign pl_bytes[HW_PRODUCERS*HW_LINE_BYTES_W-1:HW_PROD_ENGINE0*HW_LINE_BYTES_W] =
          {(HW_ENGINES * HW_LINE_BYTES_W) {1'b0}};
      assign pl_last[HW_PRODUCERS-1:HW_PROD_ENGINE0] = {HW_ENGINES{1'b0}};
    end
  endgenerate

  hw_stg u_stg (
      .clk               (clk),
      .rst_n             (rst_sync_n),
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

  hw_hdr u_hdr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sb_valid       (sb_valid),
      .sb_ready       (sb_ready),
      .sb_data        (sb_data),
      .sb_bytes       (sb_bytes),
      .sb_slot        (sb_slot),
      .sb_eoj         (sb_eoj),
      .sb_chunk_off   (sb_chunk_off),
      .sb_dec_off     (sb_dec_off),
      .job_signed     (job_signed),
      .job_kill       (job_kill),
      .hdr_busy       (hdr_busy),
      .rc_valid       (rc_valid),
      .rc_ready       (rc_ready),
      .rc_slot        (rc_slot),
      .rc_type        (rc_type),
      .rc_len         (rc_len),
      .rc_half        (rc_half),
      .rc_first       (rc_first),
      .rc_delta       (rc_delta),
      .rc_fixed       (rc_fixed),
      .rc_eoj         (rc_eoj),
      .rc_soff        (rc_soff),
      .rc_doff        (rc_doff),
      .rb_rd_en       (rb_rd_en),
      .rb_rd_half     (rb_rd_half),
      .rb_rd_group    (rb_rd_group),
      .rb_rd_data     (rb_rd_data),
      .rb_release     (rb_release),
      .rb_release_half(rb_release_half),
      .pt_wr_valid    (pt_wr_valid),
      .pt_wr_half     (pt_wr_half),
      .pt_wr_clear    (pt_wr_clear),
      .pt_wr_lanes    (pt_wr_lanes),
      .pt_wr_ordinal  (pt_wr_ordinal),
      .pt_wr_index    (pt_wr_index),
      .pt_wr_value    (pt_wr_value),
      .hdr_err_valid  (hdr_err_valid),
      .hdr_err_slot   (hdr_err_slot),
      .hdr_err_code   (hdr_err_code),
      .hdr_err_soff   (hdr_err_soff),
      .hdr_err_doff   (hdr_err_doff)
  );

  hw_dec u_dec (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rc_valid       (rc_valid),
      .rc_ready       (rc_ready),
      .rc_slot        (rc_slot),
      .rc_type        (rc_type),
      .rc_len         (rc_len),
      .rc_half        (rc_half),
      .rc_first       (rc_first),
      .rc_delta       (rc_delta),
      .rc_fixed       (rc_fixed),
      .rc_eoj         (rc_eoj),
      .rc_soff        (rc_soff),
      .rc_doff        (rc_doff),
      .rb_rd_en       (rb_rd_en),
      .rb_rd_half     (rb_rd_half),
      .rb_rd_group    (rb_rd_group),
      .rb_rd_data     (rb_rd_data),
      .rb_release     (rb_release),
      .rb_release_half(rb_release_half),
      .pt_wr_valid    (pt_wr_valid),
      .pt_wr_half     (pt_wr_half),
      .pt_wr_clear    (pt_wr_clear),
      .pt_wr_lanes    (pt_wr_lanes),
      .pt_wr_ordinal  (pt_wr_ordinal),
      .pt_wr_index    (pt_wr_index),
      .pt_wr_value    (pt_wr_value),
      .job_width      (job_width),
      .job_signed     (job_signed),
      .job_count      (job_count),
      .job_kill       (job_kill),
      .dec_busy       (dec_busy),
      .dv_valid       (dv_valid),
      .dv_ready       (dv_ready),
      .dv_data        (dv_data),
      .dv_count       (dv_count),
      .dv_row         (dv_row),
      .dv_slot        (dv_slot),
      .dv_eoj         (dv_eoj),
      .dec_err_valid  (dec_err_valid),
      .dec_err_slot   (dec_err_slot),
      .dec_err_code   (dec_err_code),
      .dec_err_soff   (dec_err_soff),
      .dec_err_doff   (dec_err_doff)
  );

  hw_flt #(
      .FLT_ENABLE(FLT_ENABLE)
  ) u_flt (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .dv_valid     (dv_valid),
      .dv_ready     (dv_ready),
      .dv_data      (dv_data),
      .dv_count     (dv_count),
      .dv_row       (dv_row),
      .dv_slot      (dv_slot),
      .dv_eoj       (dv_eoj),
      .job_width    (job_width),
      .job_signed   (job_signed),
      .job_count    (job_count),
      .job_mode     (job_mode),
      .job_op_a     (job_op_a),
      .job_op_b     (job_op_b),
      .job_bound_a  (job_bound_a),
      .job_bound_b  (job_bound_b),
      .job_bmi_addr (job_bmi_addr),
      .job_bmo_en   (job_bmo_en),
      .job_kill     (job_kill),
      .flt_busy     (flt_busy),
      .rd_req_valid (rd_req_valid[HW_CLIENT_BITMAP]),
      .rd_req_ready (rd_req_ready[HW_CLIENT_BITMAP]),
      .rd_req_addr  (rd_req_addr[HW_CLIENT_BITMAP*HW_ADDR_W+:HW_ADDR_W]),
      .rd_req_beats (rd_req_beats[HW_CLIENT_BITMAP*HW_RD_BEATS_W+:HW_RD_BEATS_W]),
      .rd_req_slot  (rd_req_slot[HW_CLIENT_BITMAP*HW_SLOT_W+:HW_SLOT_W]),
      .rd_data_valid(rd_data_valid[HW_CLIENT_BITMAP]),
      .rd_data_ready(rd_data_ready[HW_CLIENT_BITMAP]),
      .rd_data      (rd_data),
      .rd_data_last (rd_data_last),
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
      .bb_eoj       (bb_eoj)
  );

endmodule
