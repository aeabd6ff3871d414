module hw_dec (
    clk,
    rst_n,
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
    job_width,
    job_signed,
    job_count,
    job_kill,
    dec_busy,
    dv_valid,
    dv_ready,
    dv_data,
    dv_count,
    dv_row,
    dv_slot,
    dv_eoj,
    dec_err_valid,
    dec_err_slot,
    dec_err_code,
    dec_err_soff,
    dec_err_doff
);

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rc_valid;
  output wire rc_ready;
  input wire [HW_SLOT_W-1:0] rc_slot;
  input wire [1:0] rc_type;
  input wire [HW_RUN_LEN_W-1:0] rc_len;
  input wire rc_half;
  input wire [HW_VALUE_W-1:0] rc_first;
  input wire [HW_VALUE_W-1:0] rc_delta;
  input wire rc_fixed;
  input wire rc_eoj;
  input wire [HW_SOFF_W-1:0] rc_soff;
  input wire [HW_DOFF_W-1:0] rc_doff;
  output wire rb_rd_en;
  output wire rb_rd_half;
  output wire [4:0] rb_rd_group;
  input wire [HW_LANES*HW_VALUE_W-1:0] rb_rd_data;
  output wire rb_release;
  output wire rb_release_half;
  input wire [HW_SLOTS*2-1:0] job_width;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] dec_busy;
  output wire dv_valid;
  input wire dv_ready;
  output wire [HW_LANES*HW_VALUE_W-1:0] dv_data;
  output wire [HW_LANE_CNT_W-1:0] dv_count;
  output wire [HW_COUNT_W-1:0] dv_row;
  output wire [HW_SLOT_W-1:0] dv_slot;
  output wire dv_eoj;
  output wire dec_err_valid;
  output wire [HW_SLOT_W-1:0] dec_err_slot;
  output wire [7:0] dec_err_code;
  output wire [HW_SOFF_W-1:0] dec_err_soff;
  output wire [HW_DOFF_W-1:0] dec_err_doff;

endmodule
