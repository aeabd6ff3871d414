module hw_dec_front (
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
    credit_ok,
    job_kill,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    rb_rd_en,
    rb_rd_half,
    rb_rd_group,
    rb_release,
    rb_release_half,
    issue,
    issue_slot,
    op_valid_s1,
    op_slot_s1,
    op_eoj_s1,
    op_repeat_s1,
    op_delta_s1,
    op_patched_s1,
    op_fixed_s1,
    op_first_group_s1,
    op_count_s1,
    op_row_s1,
    op_row_end_s1,
    op_value_s1,
    op_step_s1,
    op_soff_s1,
    op_doff_s1,
    seq_busy,
    patch_data_s1
);

  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam ROW_END_W = HW_COUNT_W + 1;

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
  input wire credit_ok;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire pt_wr_valid;
  input wire pt_wr_half;
  input wire pt_wr_clear;
  input wire [HW_LANES-1:0] pt_wr_lanes;
  input wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  input wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  input wire [LANES_W-1:0] pt_wr_value;
  output wire rb_rd_en;
  output wire rb_rd_half;
  output wire [RB_GROUP_W-1:0] rb_rd_group;
  output wire rb_release;
  output wire rb_release_half;
  output wire issue;
  output wire [HW_SLOT_W-1:0] issue_slot;
  output wire op_valid_s1;
  output wire [HW_SLOT_W-1:0] op_slot_s1;
  output wire op_eoj_s1;
  output wire op_repeat_s1;
  output wire op_delta_s1;
  output wire op_patched_s1;
  output wire op_fixed_s1;
  output wire op_first_group_s1;
  output wire [HW_LANE_CNT_W-1:0] op_count_s1;
  output wire [HW_COUNT_W-1:0] op_row_s1;
  output wire [ROW_END_W-1:0] op_row_end_s1;
  output wire [HW_VALUE_W-1:0] op_value_s1;
  output wire [HW_VALUE_W-1:0] op_step_s1;
  output wire [HW_SOFF_W-1:0] op_soff_s1;
  output wire [HW_DOFF_W-1:0] op_doff_s1;
  output wire [HW_SLOTS-1:0] seq_busy;
  output wire [LANES_W-1:0] patch_data_s1;

  hw_dec_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .rc_valid         (rc_valid),
      .rc_ready         (rc_ready),
      .rc_slot          (rc_slot),
      .rc_type          (rc_type),
      .rc_len           (rc_len),
      .rc_half          (rc_half),
      .rc_first         (rc_first),
      .rc_delta         (rc_delta),
      .rc_fixed         (rc_fixed),
      .rc_eoj           (rc_eoj),
      .rc_soff          (rc_soff),
      .rc_doff          (rc_doff),
      .credit_ok        (credit_ok),
      .job_kill         (job_kill),
      .rb_rd_en         (rb_rd_en),
      .rb_rd_half       (rb_rd_half),
      .rb_rd_group      (rb_rd_group),
      .rb_release       (rb_release),
      .rb_release_half  (rb_release_half),
      .issue            (issue),
      .issue_slot       (issue_slot),
      .op_valid_s1      (op_valid_s1),
      .op_slot_s1       (op_slot_s1),
      .op_eoj_s1        (op_eoj_s1),
      .op_repeat_s1     (op_repeat_s1),
      .op_delta_s1      (op_delta_s1),
      .op_patched_s1    (op_patched_s1),
      .op_fixed_s1      (op_fixed_s1),
      .op_first_group_s1(op_first_group_s1),
      .op_count_s1      (op_count_s1),
      .op_row_s1        (op_row_s1),
      .op_row_end_s1    (op_row_end_s1),
      .op_value_s1      (op_value_s1),
      .op_step_s1       (op_step_s1),
      .op_soff_s1       (op_soff_s1),
      .op_doff_s1       (op_doff_s1),
      .seq_busy         (seq_busy)
  );

  hw_dec_patch u_patch (
      .clk          (clk),
      .rst_n        (rst_n),
      .pt_wr_valid  (pt_wr_valid),
      .pt_wr_half   (pt_wr_half),
      .pt_wr_clear  (pt_wr_clear),
      .pt_wr_lanes  (pt_wr_lanes),
      .pt_wr_ordinal(pt_wr_ordinal),
      .pt_wr_index  (pt_wr_index),
      .pt_wr_value  (pt_wr_value),
      .look_en      (rb_rd_en),
      .look_half    (rb_rd_half),
      .look_group   (rb_rd_group),
      .op_patched_s1(op_patched_s1),
      .patch_data_s1(patch_data_s1)
  );

endmodule
