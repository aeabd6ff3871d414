module hw_hdr (
    clk,
    rst_n,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    job_signed,
    job_kill,
    hdr_busy,
    rc_valid,
    rc_ready,
    rc_slot,
    rc_type,
    rc_len,
    rc_half,
    rc_first,
    rc_delta,
    rc_fixed,
    rc_eoj,
    rc_soff,
    rc_doff,
    rb_rd_en,
    rb_rd_half,
    rb_rd_group,
    rb_rd_data,
    rb_release,
    rb_release_half,
    hdr_err_valid,
    hdr_err_slot,
    hdr_err_code,
    hdr_err_soff,
    hdr_err_doff
);

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sb_valid;
  output wire sb_ready;
  input wire [HW_DATA_W-1:0] sb_data;
  input wire [6:0] sb_bytes;
  input wire [HW_SLOT_W-1:0] sb_slot;
  input wire sb_eoj;
  input wire [HW_SOFF_W-1:0] sb_chunk_off;
  input wire [HW_DOFF_W-1:0] sb_dec_off;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] hdr_busy;
  output wire rc_valid;
  input wire rc_ready;
  output wire [HW_SLOT_W-1:0] rc_slot;
  output wire [1:0] rc_type;
  output wire [HW_RUN_LEN_W-1:0] rc_len;
  output wire rc_half;
  output wire [HW_VALUE_W-1:0] rc_first;
  output wire [HW_VALUE_W-1:0] rc_delta;
  output wire rc_fixed;
  output wire rc_eoj;
  output wire [HW_SOFF_W-1:0] rc_soff;
  output wire [HW_DOFF_W-1:0] rc_doff;
  input wire rb_rd_en;
  input wire rb_rd_half;
  input wire [4:0] rb_rd_group;
  output wire [HW_LANES*HW_VALUE_W-1:0] rb_rd_data;
  input wire rb_release;
  input wire rb_release_half;
  output wire hdr_err_valid;
  output wire [HW_SLOT_W-1:0] hdr_err_slot;
  output wire [7:0] hdr_err_code;
  output wire [HW_SOFF_W-1:0] hdr_err_soff;
  output wire [HW_DOFF_W-1:0] hdr_err_doff;

endmodule
