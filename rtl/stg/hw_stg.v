module hw_stg (
    clk,
    rst_n,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    job_kill,
    stg_busy,
    stg_err_valid,
    stg_err_slot,
    stg_err_code,
    stg_err_soff,
    stg_err_doff,
    stg_ecc_fixed,
    stg_ecc_fixed_slot
);

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire oq_valid;
  output wire oq_ready;
  input wire [HW_SLOT_W-1:0] oq_slot;
  input wire [HW_PROD_W-1:0] oq_producer;
  input wire oq_eoj;
  input wire [HW_SOFF_W-1:0] oq_hdr_off;
  input wire [HW_PRODUCERS-1:0] pl_valid;
  output wire [HW_PRODUCERS-1:0] pl_ready;
  input wire [HW_PRODUCERS*HW_LINE_W-1:0] pl_data;
  input wire [HW_PRODUCERS*HW_LINE_BYTES_W-1:0] pl_bytes;
  input wire [HW_PRODUCERS-1:0] pl_last;
  output wire sb_valid;
  input wire sb_ready;
  output wire [HW_DATA_W-1:0] sb_data;
  output wire [6:0] sb_bytes;
  output wire [HW_SLOT_W-1:0] sb_slot;
  output wire sb_eoj;
  output wire [HW_SOFF_W-1:0] sb_chunk_off;
  output wire [HW_DOFF_W-1:0] sb_dec_off;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] stg_busy;
  output wire stg_err_valid;
  output wire [HW_SLOT_W-1:0] stg_err_slot;
  output wire [7:0] stg_err_code;
  output wire [HW_SOFF_W-1:0] stg_err_soff;
  output wire [HW_DOFF_W-1:0] stg_err_doff;
  output wire stg_ecc_fixed;
  output wire [HW_SLOT_W-1:0] stg_ecc_fixed_slot;

endmodule
