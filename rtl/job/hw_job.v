module hw_job #(
    parameter INF_ENABLE = 1,
    parameter FLT_ENABLE = 1
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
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
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    irq,
    job_stream_addr,
    job_stream_len,
    job_zlib,
    job_chunk_limit,
    job_width,
    job_signed,
    job_count,
    job_mode,
    job_op_a,
    job_op_b,
    job_bound_a,
    job_bound_b,
    job_bmi_addr,
    job_bmo_en,
    job_kill,
    js_valid,
    js_ready,
    js_slot,
    chk_busy,
    inf_busy,
    stg_busy,
    hdr_busy,
    dec_busy,
    flt_busy,
    chk_err_valid,
    chk_err_slot,
    chk_err_code,
    chk_err_soff,
    inf_err_valid,
    inf_err_slot,
    inf_err_code,
    inf_err_soff,
    stg_err_valid,
    stg_err_slot,
    stg_err_code,
    stg_err_soff,
    stg_err_doff,
    hdr_err_valid,
    hdr_err_slot,
    hdr_err_code,
    hdr_err_soff,
    hdr_err_doff,
    dec_err_valid,
    dec_err_slot,
    dec_err_code,
    dec_err_soff,
    dec_err_doff,
    stg_ecc_fixed,
    stg_ecc_fixed_slot,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_stream_room,
    rd_data,
    rd_data_last,
    ob_valid,
    ob_ready,
    ob_data,
    ob_bytes,
    ob_slot,
    ob_eoj,
    ob_values,
    ob_rows,
    bb_valid,
    bb_ready,
    bb_data,
    bb_bytes,
    bb_slot,
    bb_eoj
);

  // shared include files define more names than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [11:0] s_axil_awaddr;
  // protection bits on the register bus are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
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
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [3:0] m_axi_rid;
  input wire [511:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output wire irq;
  output wire [HW_SLOTS*HW_ADDR_W-1:0] job_stream_addr;
  output wire [HW_SLOTS*HW_SOFF_W-1:0] job_stream_len;
  output wire [HW_SLOTS-1:0] job_zlib;
  output wire [HW_SLOTS*HW_CHUNK_LEN_W-1:0] job_chunk_limit;
  output wire [HW_SLOTS*2-1:0] job_width;
  output wire [HW_SLOTS-1:0] job_signed;
  output wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  output wire [HW_SLOTS*3-1:0] job_mode;
  output wire [HW_SLOTS*3-1:0] job_op_a;
  output wire [HW_SLOTS*3-1:0] job_op_b;
  output wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_a;
  output wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_b;
  output wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmi_addr;
  output wire [HW_SLOTS-1:0] job_bmo_en;
  output wire [HW_SLOTS-1:0] job_kill;
  output wire js_valid;
  input wire js_ready;
  output wire [HW_SLOT_W-1:0] js_slot;
  input wire [HW_SLOTS-1:0] chk_busy;
  input wire [HW_SLOTS-1:0] inf_busy;
  input wire [HW_SLOTS-1:0] stg_busy;
  input wire [HW_SLOTS-1:0] hdr_busy;
  input wire [HW_SLOTS-1:0] dec_busy;
  input wire [HW_SLOTS-1:0] flt_busy;
  input wire chk_err_valid;
  input wire [HW_SLOT_W-1:0] chk_err_slot;
  input wire [7:0] chk_err_code;
  input wire [HW_SOFF_W-1:0] chk_err_soff;
  input wire inf_err_valid;
  input wire [HW_SLOT_W-1:0] inf_err_slot;
  input wire [7:0] inf_err_code;
  input wire [HW_SOFF_W-1:0] inf_err_soff;
  input wire stg_err_valid;
  input wire [HW_SLOT_W-1:0] stg_err_slot;
  input wire [7:0] stg_err_code;
  input wire [HW_SOFF_W-1:0] stg_err_soff;
  input wire [HW_DOFF_W-1:0] stg_err_doff;
  input wire hdr_err_valid;
  input wire [HW_SLOT_W-1:0] hdr_err_slot;
  input wire [7:0] hdr_err_code;
  input wire [HW_SOFF_W-1:0] hdr_err_soff;
  input wire [HW_DOFF_W-1:0] hdr_err_doff;
  input wire dec_err_valid;
  input wire [HW_SLOT_W-1:0] dec_err_slot;
  input wire [7:0] dec_err_code;
  input wire [HW_SOFF_W-1:0] dec_err_soff;
  input wire [HW_DOFF_W-1:0] dec_err_doff;
  input wire stg_ecc_fixed;
  input wire [HW_SLOT_W-1:0] stg_ecc_fixed_slot;
  input wire [HW_CLIENTS-1:0] rd_req_valid;
  output wire [HW_CLIENTS-1:0] rd_req_ready;
  input wire [HW_CLIENTS*HW_ADDR_W-1:0] rd_req_addr;
  input wire [HW_CLIENTS*HW_RD_BEATS_W-1:0] rd_req_beats;
  input wire [HW_CLIENTS*HW_SLOT_W-1:0] rd_req_slot;
  output wire [HW_CLIENTS-1:0] rd_data_valid;
  input wire [HW_CLIENTS-1:0] rd_data_ready;
  input wire rd_stream_room;
  output wire [HW_DATA_W-1:0] rd_data;
  output wire rd_data_last;
  input wire ob_valid;
  output wire ob_ready;
  input wire [HW_DATA_W-1:0] ob_data;
  input wire [6:0] ob_bytes;
  input wire [HW_SLOT_W-1:0] ob_slot;
  input wire ob_eoj;
  input wire [HW_COUNT_W-1:0] ob_values;
  input wire [HW_COUNT_W-1:0] ob_rows;
  input wire bb_valid;
  output wire bb_ready;
  input wire [HW_DATA_W-1:0] bb_data;
  input wire [6:0] bb_bytes;
  input wire [HW_SLOT_W-1:0] bb_slot;
  input wire bb_eoj;

  localparam DESC_W = DESC_WORDS * 32;
  localparam RING_WORDS_W = 8;

  // register block and ring
  wire regs_enable;
  wire [HW_RING_W-1:0] regs_ring_tail;
  wire regs_abort_valid;
  wire regs_abort_all;
  wire [HW_RING_W-1:0] regs_abort_index;
  wire [HW_LITE_DATA_W-1:0] regs_ram_rdata;

  // descriptor fetch
  wire fetch_ram_req;
  wire [RING_WORDS_W-1:0] fetch_ram_addr;
  wire fetch_ram_grant;
  wire [HW_RING_W-1:0] fetch_ring_head;
  wire fetch_busy;
  wire fetch_marked_any;
  wire fetch_abort_marked;
  wire fetch_alloc_valid;
  wire [HW_RING_W-1:0] fetch_alloc_index;
  wire fetch_alloc_aborted;
  wire [ERR_CODE_W-1:0] fetch_alloc_code;
  wire [DESC_W-1:0] fetch_alloc_desc;

  // job table
  wire [HW_RING_W-1:0] table_ring_done;
  wire [HW_SLOT_W:0] table_slots_used;
  wire table_slot_free;
  wire table_idle;
  wire table_rec_event_valid;
  wire table_rec_event_err;
  wire table_rec_event_fail;
  wire [HW_RING_W-1:0] table_rec_event_index;
  wire table_abort_ignored_valid;
  wire [HW_RING_W-1:0] table_abort_ignored_index;
  wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_out_addr;
  wire [HW_SLOTS*HW_COUNT_W-1:0] job_out_cap;
  wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmo_addr;
  wire [HW_SLOT_W-1:0] table_alloc_slot;

  // read streamer
  wire [HW_SLOTS-1:0] job_kill_next;
  wire [HW_SLOTS-1:0] rd_bmi_open;
  wire [HW_SLOTS-1:0] rd_busy;
  wire rd_err_valid;
  wire [HW_SLOT_W-1:0] rd_err_slot;

  // writers and records
  wire wr_eoj_valid;
  wire [HW_SLOT_W-1:0] wr_eoj_slot;
  wire [HW_COUNT_W-1:0] wr_eoj_values;
  wire [HW_COUNT_W-1:0] wr_eoj_rows;
  wire [HW_COUNT_W-1:0] wr_eoj_out_bytes;
  wire [HW_COUNT_W-1:0] wr_eoj_bmo_bytes;
  wire rec_valid;
  wire rec_ready;
  wire [HW_ALIGN_ADDR_W-1:0] rec_addr;
  wire [HW_DATA_W-1:0] rec_data;
  wire [HW_SLOT_W-1:0] rec_slot;
  wire rec_done_valid;
  wire [HW_SLOT_W-1:0] rec_done_slot;
  wire rec_done_err;
  wire [HW_SLOTS-1:0] wr_busy;
  wire wr_err_valid;
  wire [HW_SLOT_W-1:0] wr_err_slot;
  wire [ERR_CODE_W-1:0] wr_err_code;

  hw_job_regs #(
      .INF_ENABLE(INF_ENABLE),
      .FLT_ENABLE(FLT_ENABLE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .regs_enable(regs_enable),
      .regs_ring_tail(regs_ring_tail),
      .regs_abort_valid(regs_abort_valid),
      .regs_abort_all(regs_abort_all),
      .regs_abort_index(regs_abort_index),
      .fetch_ram_req(fetch_ram_req),
      .fetch_ram_addr(fetch_ram_addr),
      .fetch_ram_grant(fetch_ram_grant),
      .regs_ram_rdata(regs_ram_rdata),
      .fetch_ring_head(fetch_ring_head),
      .table_ring_done(table_ring_done),
      .table_slots_used(table_slots_used),
      .table_idle(table_idle),
      .table_rec_event_valid(table_rec_event_valid),
      .table_rec_event_err(table_rec_event_err),
      .table_rec_event_fail(table_rec_event_fail),
      .table_rec_event_index(table_rec_event_index),
      .table_abort_ignored_valid(table_abort_ignored_valid),
      .table_abort_ignored_index(table_abort_ignored_index),
      .stg_ecc_fixed(stg_ecc_fixed)
  );

  hw_job_fetch #(
      .FLT_ENABLE(FLT_ENABLE)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .regs_enable(regs_enable),
      .regs_ring_tail(regs_ring_tail),
      .regs_abort_valid(regs_abort_valid),
      .regs_abort_all(regs_abort_all),
      .regs_abort_index(regs_abort_index),
      .fetch_ram_req(fetch_ram_req),
      .fetch_ram_addr(fetch_ram_addr),
      .fetch_ram_grant(fetch_ram_grant),
      .regs_ram_rdata(regs_ram_rdata),
      .table_slot_free(table_slot_free),
      .fetch_ring_head(fetch_ring_head),
      .fetch_busy(fetch_busy),
      .fetch_marked_any(fetch_marked_any),
      .fetch_abort_marked(fetch_abort_marked),
      .fetch_alloc_valid(fetch_alloc_valid),
      .fetch_alloc_index(fetch_alloc_index),
      .fetch_alloc_aborted(fetch_alloc_aborted),
      .fetch_alloc_code(fetch_alloc_code),
      .fetch_alloc_desc(fetch_alloc_desc)
  );

  hw_job_config u_config (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_alloc_valid(fetch_alloc_valid),
      .fetch_alloc_aborted(fetch_alloc_aborted),
      .fetch_alloc_code(fetch_alloc_code),
      .fetch_alloc_desc(fetch_alloc_desc),
      .table_alloc_slot(table_alloc_slot),
      .job_stream_addr(job_stream_addr),
      .job_stream_len(job_stream_len),
      .job_zlib(job_zlib),
      .job_chunk_limit(job_chunk_limit),
      .job_width(job_width),
      .job_signed(job_signed),
      .job_count(job_count),
      .job_mode(job_mode),
      .job_op_a(job_op_a),
      .job_op_b(job_op_b),
      .job_bound_a(job_bound_a),
      .job_bound_b(job_bound_b),
      .job_bmi_addr(job_bmi_addr),
      .job_out_addr(job_out_addr),
      .job_out_cap(job_out_cap),
      .job_bmo_addr(job_bmo_addr),
      .job_bmo_en(job_bmo_en)
  );

  hw_job_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_alloc_valid(fetch_alloc_valid),
      .fetch_alloc_index(fetch_alloc_index),
      .fetch_alloc_aborted(fetch_alloc_aborted),
      .fetch_alloc_code(fetch_alloc_code),
      .fetch_alloc_desc(fetch_alloc_desc),
      .fetch_abort_marked(fetch_abort_marked),
      .fetch_busy(fetch_busy),
      .fetch_marked_any(fetch_marked_any),
      .regs_abort_valid(regs_abort_valid),
      .regs_abort_all(regs_abort_all),
      .regs_abort_index(regs_abort_index),
      .table_alloc_slot(table_alloc_slot),
      .job_zlib(job_zlib),
      .job_kill(job_kill),
      .job_kill_next(job_kill_next),
      .js_valid(js_valid),
      .js_ready(js_ready),
      .js_slot(js_slot),
      .chk_busy(chk_busy),
      .inf_busy(inf_busy),
      .stg_busy(stg_busy),
      .hdr_busy(hdr_busy),
      .dec_busy(dec_busy),
      .flt_busy(flt_busy),
      .rd_busy(rd_busy),
      .wr_busy(wr_busy),
      .chk_err_valid(chk_err_valid),
      .chk_err_slot(chk_err_slot),
      .chk_err_code(chk_err_code),
      .chk_err_soff(chk_err_soff),
      .inf_err_valid(inf_err_valid),
      .inf_err_slot(inf_err_slot),
      .inf_err_code(inf_err_code),
      .inf_err_soff(inf_err_soff),
      .stg_err_valid(stg_err_valid),
      .stg_err_slot(stg_err_slot),
      .stg_err_code(stg_err_code),
      .stg_err_soff(stg_err_soff),
      .stg_err_doff(stg_err_doff),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_slot(hdr_err_slot),
      .hdr_err_code(hdr_err_code),
      .hdr_err_soff(hdr_err_soff),
      .hdr_err_doff(hdr_err_doff),
      .dec_err_valid(dec_err_valid),
      .dec_err_slot(dec_err_slot),
      .dec_err_code(dec_err_code),
      .dec_err_soff(dec_err_soff),
      .dec_err_doff(dec_err_doff),
      .rd_err_valid(rd_err_valid),
      .rd_err_slot(rd_err_slot),
      .wr_err_valid(wr_err_valid),
      .wr_err_slot(wr_err_slot),
      .wr_err_code(wr_err_code),
      .stg_ecc_fixed(stg_ecc_fixed),
      .stg_ecc_fixed_slot(stg_ecc_fixed_slot),
      .wr_eoj_valid(wr_eoj_valid),
      .wr_eoj_slot(wr_eoj_slot),
      .wr_eoj_values(wr_eoj_values),
      .wr_eoj_rows(wr_eoj_rows),
      .wr_eoj_out_bytes(wr_eoj_out_bytes),
      .wr_eoj_bmo_bytes(wr_eoj_bmo_bytes),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_addr(rec_addr),
      .rec_data(rec_data),
      .rec_slot(rec_slot),
      .rec_done_valid(rec_done_valid),
      .rec_done_slot(rec_done_slot),
      .rec_done_err(rec_done_err),
      .rd_bmi_open(rd_bmi_open),
      .table_ring_done(table_ring_done),
      .table_slots_used(table_slots_used),
      .table_slot_free(table_slot_free),
      .table_idle(table_idle),
      .table_rec_event_valid(table_rec_event_valid),
      .table_rec_event_err(table_rec_event_err),
      .table_rec_event_fail(table_rec_event_fail),
      .table_rec_event_index(table_rec_event_index),
      .table_abort_ignored_valid(table_abort_ignored_valid),
      .table_abort_ignored_index(table_abort_ignored_index)
  );

  hw_job_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr(rd_req_addr),
      .rd_req_beats(rd_req_beats),
      .rd_req_slot(rd_req_slot),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_stream_room(rd_stream_room),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_bmi_open(rd_bmi_open),
      .job_kill(job_kill),
      .job_kill_next(job_kill_next),
      .rd_busy(rd_busy),
      .rd_err_valid(rd_err_valid),
      .rd_err_slot(rd_err_slot),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  hw_job_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .job_out_addr(job_out_addr),
      .job_out_cap(job_out_cap),
      .job_bmo_addr(job_bmo_addr),
      .job_bmo_en(job_bmo_en),
      .job_count(job_count),
      .ob_valid(ob_valid),
      .ob_ready(ob_ready),
      .ob_data(ob_data),
      .ob_bytes(ob_bytes),
      .ob_slot(ob_slot),
      .ob_eoj(ob_eoj),
      .ob_values(ob_values),
      .ob_rows(ob_rows),
      .bb_valid(bb_valid),
      .bb_ready(bb_ready),
      .bb_data(bb_data),
      .bb_bytes(bb_bytes),
      .bb_slot(bb_slot),
      .bb_eoj(bb_eoj),
      .wr_eoj_valid(wr_eoj_valid),
      .wr_eoj_slot(wr_eoj_slot),
      .wr_eoj_values(wr_eoj_values),
      .wr_eoj_rows(wr_eoj_rows),
      .wr_eoj_out_bytes(wr_eoj_out_bytes),
      .wr_eoj_bmo_bytes(wr_eoj_bmo_bytes),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_addr(rec_addr),
      .rec_data(rec_data),
      .rec_slot(rec_slot),
      .rec_done_valid(rec_done_valid),
      .rec_done_slot(rec_done_slot),
      .rec_done_err(rec_done_err),
      .job_kill(job_kill),
      .wr_busy(wr_busy),
      .wr_err_valid(wr_err_valid),
      .wr_err_slot(wr_err_slot),
      .wr_err_code(wr_err_code),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

endmodule
