module hw_job_wr (
    clk,
    rst_n,
    job_out_addr,
    job_out_cap,
    job_bmo_addr,
    job_bmo_en,
    job_count,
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
    bb_eoj,
    wr_eoj_valid,
    wr_eoj_slot,
    wr_eoj_values,
    wr_eoj_rows,
    wr_eoj_out_bytes,
    wr_eoj_bmo_bytes,
    rec_valid,
    rec_ready,
    rec_addr,
    rec_data,
    rec_slot,
    rec_done_valid,
    rec_done_slot,
    rec_done_err,
    job_kill,
    wr_busy,
    wr_err_valid,
    wr_err_slot,
    wr_err_code,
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

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;

  // job configuration
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_out_addr;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_out_cap;
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmo_addr;
  input wire [HW_SLOTS-1:0] job_bmo_en;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;

  // output and bitmap beats from hw_flt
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

  // end of job seen by the writers, one pulse per job
  output wire wr_eoj_valid;
  output wire [HW_SLOT_W-1:0] wr_eoj_slot;
  output wire [HW_COUNT_W-1:0] wr_eoj_values;
  output wire [HW_COUNT_W-1:0] wr_eoj_rows;
  output wire [HW_COUNT_W-1:0] wr_eoj_out_bytes;
  output wire [HW_COUNT_W-1:0] wr_eoj_bmo_bytes;

  // records from the job table
  input wire rec_valid;
  output wire rec_ready;
  input wire [HW_ALIGN_ADDR_W-1:0] rec_addr;
  input wire [HW_DATA_W-1:0] rec_data;
  input wire [HW_SLOT_W-1:0] rec_slot;
  output wire rec_done_valid;
  output wire [HW_SLOT_W-1:0] rec_done_slot;
  output wire rec_done_err;

  // teardown and errors
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] wr_busy;
  output wire wr_err_valid;
  output wire [HW_SLOT_W-1:0] wr_err_slot;
  output wire [7:0] wr_err_code;

  // memory write channels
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

endmodule
