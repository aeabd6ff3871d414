module hw_chk #(
    parameter INF_ENABLE = 1
) (
    clk,
    rst_n,
    js_valid,
    js_ready,
    js_slot,
    job_stream_addr,
    job_stream_len,
    job_zlib,
    job_chunk_limit,
    job_kill,
    chk_busy,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    rd_data_last,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    bp_valid,
    bp_ready,
    bp_data,
    bp_bytes,
    bp_last,
    tk_valid,
    tk_ready,
    tk_engine,
    tk_slot,
    tk_addr,
    tk_len,
    tk_limit,
    tk_hdr_off,
    inf_idle,
    chk_err_valid,
    chk_err_slot,
    chk_err_code,
    chk_err_soff
);

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire js_valid;
  output wire js_ready;
  input wire [HW_SLOT_W-1:0] js_slot;
  input wire [HW_SLOTS*HW_ADDR_W-1:0] job_stream_addr;
  input wire [HW_SLOTS*HW_SOFF_W-1:0] job_stream_len;
  input wire [HW_SLOTS-1:0] job_zlib;
  input wire [HW_SLOTS*HW_CHUNK_LEN_W-1:0] job_chunk_limit;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] chk_busy;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_SLOT_W-1:0] rd_req_slot;
  input wire rd_data_valid;
  output wire rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  input wire rd_data_last;
  output wire oq_valid;
  input wire oq_ready;
  output wire [HW_SLOT_W-1:0] oq_slot;
  output wire [HW_PROD_W-1:0] oq_producer;
  output wire oq_eoj;
  output wire [HW_SOFF_W-1:0] oq_hdr_off;
  output wire bp_valid;
  input wire bp_ready;
  output wire [HW_LINE_W-1:0] bp_data;
  output wire [HW_LINE_BYTES_W-1:0] bp_bytes;
  output wire bp_last;
  output wire tk_valid;
  input wire tk_ready;
  output wire [2:0] tk_engine;
  output wire [HW_SLOT_W-1:0] tk_slot;
  output wire [HW_ADDR_W-1:0] tk_addr;
  output wire [HW_CHUNK_LEN_W-1:0] tk_len;
  output wire [HW_CHUNK_LEN_W-1:0] tk_limit;
  output wire [HW_SOFF_W-1:0] tk_hdr_off;
  input wire [HW_ENGINES-1:0] inf_idle;
  output wire chk_err_valid;
  output wire [HW_SLOT_W-1:0] chk_err_slot;
  output wire [7:0] chk_err_code;
  output wire [HW_SOFF_W-1:0] chk_err_soff;

endmodule
