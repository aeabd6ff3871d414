module hw_inf (
    clk,
    rst_n,
    tk_valid,
    tk_ready,
    tk_engine,
    tk_slot,
    tk_addr,
    tk_len,
    tk_limit,
    tk_hdr_off,
    inf_idle,
    job_kill,
    inf_busy,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    rd_data_last,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    inf_err_valid,
    inf_err_slot,
    inf_err_code,
    inf_err_soff
);

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;

  // tickets from hw_chk
  input wire tk_valid;
  output wire tk_ready;
  input wire [2:0] tk_engine;
  input wire [HW_SLOT_W-1:0] tk_slot;
  input wire [HW_ADDR_W-1:0] tk_addr;
  input wire [HW_CHUNK_LEN_W-1:0] tk_len;
  input wire [HW_CHUNK_LEN_W-1:0] tk_limit;
  input wire [HW_SOFF_W-1:0] tk_hdr_off;
  output wire [HW_ENGINES-1:0] inf_idle;

  // teardown
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] inf_busy;

  // read clients 1 to 8, engine e on index e
  output wire [HW_ENGINES-1:0] rd_req_valid;
  input wire [HW_ENGINES-1:0] rd_req_ready;
  output wire [HW_ENGINES*HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_ENGINES*HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_ENGINES*HW_SLOT_W-1:0] rd_req_slot;
  input wire [HW_ENGINES-1:0] rd_data_valid;
  output wire [HW_ENGINES-1:0] rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  input wire rd_data_last;

  // staging producers 1 to 8, engine e on index e
  output wire [HW_ENGINES-1:0] pl_valid;
  input wire [HW_ENGINES-1:0] pl_ready;
  output wire [HW_ENGINES*HW_LINE_W-1:0] pl_data;
  output wire [HW_ENGINES*HW_LINE_BYTES_W-1:0] pl_bytes;
  output wire [HW_ENGINES-1:0] pl_last;

  // errors
  output wire inf_err_valid;
  output wire [HW_SLOT_W-1:0] inf_err_slot;
  output wire [7:0] inf_err_code;
  output wire [HW_SOFF_W-1:0] inf_err_soff;

endmodule
