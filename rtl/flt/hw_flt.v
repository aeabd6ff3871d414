module hw_flt #(
    parameter FLT_ENABLE = 1
) (
    clk,
    rst_n,
    dv_valid,
    dv_ready,
    dv_data,
    dv_count,
    dv_row,
    dv_slot,
    dv_eoj,
    job_width,
    job_signed,
    job_count,
    job_mode,
    job_op_a,
    job_op_b,
    job_bound_a,
    job_bound_b,
    job_bmi_addr,
    job_kill,
    flt_busy,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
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

  `include "hw_orc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dv_valid;
  output wire dv_ready;
  input wire [HW_LANES*HW_VALUE_W-1:0] dv_data;
  input wire [HW_LANE_CNT_W-1:0] dv_count;
  input wire [HW_COUNT_W-1:0] dv_row;
  input wire [HW_SLOT_W-1:0] dv_slot;
  input wire dv_eoj;
  input wire [HW_SLOTS*2-1:0] job_width;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  input wire [HW_SLOTS*3-1:0] job_mode;
  input wire [HW_SLOTS*3-1:0] job_op_a;
  input wire [HW_SLOTS*3-1:0] job_op_b;
  input wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_a;
  input wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_b;
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmi_addr;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] flt_busy;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_SLOT_W-1:0] rd_req_slot;
  input wire rd_data_valid;
  output wire rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  input wire rd_data_last;
  output wire ob_valid;
  input wire ob_ready;
  output wire [HW_DATA_W-1:0] ob_data;
  output wire [6:0] ob_bytes;
  output wire [HW_SLOT_W-1:0] ob_slot;
  output wire ob_eoj;
  output wire [HW_COUNT_W-1:0] ob_values;
  output wire [HW_COUNT_W-1:0] ob_rows;
  output wire bb_valid;
  input wire bb_ready;
  output wire [HW_DATA_W-1:0] bb_data;
  output wire [6:0] bb_bytes;
  output wire [HW_SLOT_W-1:0] bb_slot;
  output wire bb_eoj;

endmodule
