module hw_job_rd (
    clk,
    rst_n,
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
    rd_bmi_open,
    job_kill,
    job_kill_next,
    rd_busy,
    rd_err_valid,
    rd_err_slot,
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
    m_axi_rready
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // clients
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

  // bitmap-in reads of slot s wait for rd_bmi_open[s]
  input wire [HW_SLOTS-1:0] rd_bmi_open;

  // teardown and errors
  input wire [HW_SLOTS-1:0] job_kill;
  input wire [HW_SLOTS-1:0] job_kill_next;
  output wire [HW_SLOTS-1:0] rd_busy;
  output wire rd_err_valid;
  output wire [HW_SLOT_W-1:0] rd_err_slot;

  // memory read channels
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

  localparam LAND_SLOTS = 16;
  localparam LAND_W = 4;
  localparam LAND_BEATS_W = 5;

  wire rd_alloc;
  wire [HW_CLIENTS-1:0] rd_alloc_grant;
  wire [LAND_SLOTS-1:0] rd_alloc_set;
  wire [LAND_W-1:0] rd_alloc_land;
  wire [HW_CLIENT_W-1:0] rd_alloc_client;
  wire [HW_SLOT_W-1:0] rd_alloc_job;
  wire [LAND_BEATS_W-1:0] rd_alloc_beats;
  wire [LAND_SLOTS-1:0] rd_lnd_alloc;
  wire rd_release;
  wire [HW_CLIENT_W-1:0] rd_release_client;
  wire [HW_SLOTS-1:0] rd_req_busy;

  hw_job_rd_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr(rd_req_addr),
      .rd_req_beats(rd_req_beats),
      .rd_req_slot(rd_req_slot),
      .rd_bmi_open(rd_bmi_open),
      .job_kill(job_kill),
      .rd_req_busy(rd_req_busy),
      .rd_lnd_alloc(rd_lnd_alloc),
      .rd_release(rd_release),
      .rd_release_client(rd_release_client),
      .rd_alloc(rd_alloc),
      .rd_alloc_grant(rd_alloc_grant),
      .rd_alloc_set(rd_alloc_set),
      .rd_alloc_land(rd_alloc_land),
      .rd_alloc_client(rd_alloc_client),
      .rd_alloc_job(rd_alloc_job),
      .rd_alloc_beats(rd_alloc_beats),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready)
  );

  hw_job_rd_land u_land (
      .clk(clk),
      .rst_n(rst_n),
      .rd_alloc(rd_alloc),
      .rd_alloc_grant(rd_alloc_grant),
      .rd_alloc_set(rd_alloc_set),
      .rd_alloc_land(rd_alloc_land),
      .rd_alloc_client(rd_alloc_client),
      .rd_alloc_job(rd_alloc_job),
      .rd_alloc_beats(rd_alloc_beats),
      .rd_lnd_alloc(rd_lnd_alloc),
      .rd_release(rd_release),
      .rd_release_client(rd_release_client),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_stream_room(rd_stream_room),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .job_kill(job_kill),
      .job_kill_next(job_kill_next),
      .rd_req_busy(rd_req_busy),
      .rd_busy(rd_busy),
      .rd_err_valid(rd_err_valid),
      .rd_err_slot(rd_err_slot),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule
