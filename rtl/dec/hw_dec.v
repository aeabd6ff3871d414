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
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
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

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam PT_LANE_W = 4;
  localparam PT_ENTRY_W = PT_LANE_W + HW_VALUE_W;
  localparam PT_WRITE_W = PT_INDEX_W + HW_VALUE_W;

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
  input wire pt_wr_valid;
  input wire pt_wr_half;
  input wire pt_wr_clear;
  input wire [HW_LANES-1:0] pt_wr_lanes;
  input wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  input wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  input wire [HW_LANES*HW_VALUE_W-1:0] pt_wr_value;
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


  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam ROW_END_W = HW_COUNT_W + 1;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_ADDR_W = 4;
  localparam CREDIT_W = QUEUE_ADDR_W + 1;

  // queue token fields
  localparam TOKEN_DATA_LSB = 0;
  localparam TOKEN_COUNT_LSB = TOKEN_DATA_LSB + LANES_W;
  localparam TOKEN_ROW_LSB = TOKEN_COUNT_LSB + HW_LANE_CNT_W;
  localparam TOKEN_SLOT_LSB = TOKEN_ROW_LSB + HW_COUNT_W;
  localparam TOKEN_EOJ_BIT = TOKEN_SLOT_LSB + HW_SLOT_W;
  localparam TOKEN_W = TOKEN_EOJ_BIT + 1;

  // fields carried beside the partial-sum tree
  localparam META_DOFF_LSB = 0;
  localparam META_SOFF_LSB = META_DOFF_LSB + HW_DOFF_W;
  localparam META_ALLOW_LSB = META_SOFF_LSB + HW_SOFF_W;
  localparam META_MASK_LSB = META_ALLOW_LSB + HW_LANES;
  localparam META_SHORT_BIT = META_MASK_LSB + HW_LANES;
  localparam META_OVER_BIT = META_SHORT_BIT + 1;
  localparam META_ROW_LSB = META_OVER_BIT + 1;
  localparam META_COUNT_LSB = META_ROW_LSB + HW_COUNT_W;
  localparam META_EOJ_BIT = META_COUNT_LSB + HW_LANE_CNT_W;
  localparam META_SLOT_LSB = META_EOJ_BIT + 1;
  localparam META_W = META_SLOT_LSB + HW_SLOT_W;

  // sequencer
  wire credit_ok;
  wire issue;
  wire [HW_SLOT_W-1:0] issue_slot;
  wire op_valid_s2;
  wire [HW_SLOT_W-1:0] op_slot_s2;
  wire op_eoj_s2;
  wire op_repeat_s2;
  wire op_delta_s2;
  wire op_patched_s2;
  wire op_fixed_s2;
  wire op_first_group_s2;
  wire [HW_LANE_CNT_W-1:0] op_count_s2;
  wire [HW_COUNT_W-1:0] op_row_s2;
  wire [ROW_END_W-1:0] op_row_end_s2;
  wire [HW_VALUE_W-1:0] op_value_s2;
  wire [HW_VALUE_W-1:0] op_step_s2;
  wire [HW_SOFF_W-1:0] op_soff_s2;
  wire [HW_DOFF_W-1:0] op_doff_s2;
  wire [HW_SLOTS-1:0] seq_busy;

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
      .op_valid_s2      (op_valid_s2),
      .op_slot_s2       (op_slot_s2),
      .op_eoj_s2        (op_eoj_s2),
      .op_repeat_s2     (op_repeat_s2),
      .op_delta_s2      (op_delta_s2),
      .op_patched_s2    (op_patched_s2),
      .op_fixed_s2      (op_fixed_s2),
      .op_first_group_s2(op_first_group_s2),
      .op_count_s2      (op_count_s2),
      .op_row_s2        (op_row_s2),
      .op_row_end_s2    (op_row_end_s2),
      .op_value_s2      (op_value_s2),
      .op_step_s2       (op_step_s2),
      .op_soff_s2       (op_soff_s2),
      .op_doff_s2       (op_doff_s2),
      .seq_busy         (seq_busy)
  );

  // count checks
  wire [HW_COUNT_W-1:0] count_limit;
  wire [HW_LANE_CNT_W-1:0] count_room;
  wire count_over;
  wire count_short;
  wire [HW_LANES-1:0] count_mask;
  wire [HW_LANES-1:0] allow_mask;
  wire [META_W-1:0] op_meta_s2;

  assign count_limit = job_count[op_slot_s2*HW_COUNT_W+:HW_COUNT_W];
  assign count_over  = !op_eoj_s2 && (op_row_end_s2 > {1'b0, count_limit});
  assign count_short = op_eoj_s2 && (op_row_s2 < count_limit);

  // lanes below the count that remains, exact whenever count_over is set
  assign count_room  = count_limit[HW_LANE_CNT_W-1:0] - op_row_s2[HW_LANE_CNT_W-1:0];

  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_mask
      assign count_mask[i] = (op_count_s2 > i);
      assign allow_mask[i] = count_over ? (count_room > i) : count_mask[i];
    end
  endgenerate

  assign op_meta_s2 = {
    op_slot_s2,
    op_eoj_s2,
    op_count_s2,
    op_row_s2,
    count_over,
    count_short,
    count_mask,
    allow_mask,
    op_soff_s2,
    op_doff_s2
  };

  // patch list, written from the header unit and read beside the buffer
  wire step_valid;
  wire step_half;
  wire step_clear;
  wire [PT_ORDINAL_W-1:0] step_first;
  wire [HW_LANES-1:0] step_lanes;
  wire [HW_LANES*PT_WRITE_W-1:0] step_entries;
  wire [HW_LANES-1:0] patch_valid_s2;
  wire [PT_LANE_W-1:0] patch_shift_s2;
  wire [HW_LANES*PT_ENTRY_W-1:0] patch_entries_s2;

  hw_dec_patch_pack u_patch_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .pt_wr_valid  (pt_wr_valid),
      .pt_wr_half   (pt_wr_half),
      .pt_wr_clear  (pt_wr_clear),
      .pt_wr_lanes  (pt_wr_lanes),
      .pt_wr_ordinal(pt_wr_ordinal),
      .pt_wr_index  (pt_wr_index),
      .pt_wr_value  (pt_wr_value),
      .step_valid   (step_valid),
      .step_half    (step_half),
      .step_clear   (step_clear),
      .step_first   (step_first),
      .step_lanes   (step_lanes),
      .step_entries (step_entries)
  );

  hw_dec_patch u_patch (
      .clk             (clk),
      .rst_n           (rst_n),
      .step_valid      (step_valid),
      .step_half       (step_half),
      .step_clear      (step_clear),
      .step_first      (step_first),
      .step_lanes      (step_lanes),
      .step_entries    (step_entries),
      .look_en_s1      (rb_rd_en),
      .look_half_s1    (rb_rd_half),
      .look_group_s1   (rb_rd_group),
      .patch_valid_s2  (patch_valid_s2),
      .patch_shift_s2  (patch_shift_s2),
      .patch_entries_s2(patch_entries_s2)
  );

  // lane inputs with their patches merged
  wire lane_valid_s3;
  wire lane_delta_s3;
  wire lane_first_group_s3;
  wire lane_patched_s3;
  wire [HW_VALUE_W-1:0] lane_base_s3;
  wire [LANES_W-1:0] lane_data_s3;
  wire [META_W-1:0] lane_meta_s3;

  hw_dec_merge #(
      .META_W(META_W)
  ) u_merge (
      .clk                (clk),
      .rst_n              (rst_n),
      .patch_valid_s2     (patch_valid_s2),
      .patch_shift_s2     (patch_shift_s2),
      .patch_entries_s2   (patch_entries_s2),
      .op_valid_s2        (op_valid_s2),
      .op_repeat_s2       (op_repeat_s2),
      .op_delta_s2        (op_delta_s2),
      .op_patched_s2      (op_patched_s2),
      .op_fixed_s2        (op_fixed_s2),
      .op_first_group_s2  (op_first_group_s2),
      .op_count_s2        (op_count_s2),
      .op_value_s2        (op_value_s2),
      .op_step_s2         (op_step_s2),
      .op_meta_s2         (op_meta_s2),
      .rb_rd_data         (rb_rd_data),
      .lane_valid_s3      (lane_valid_s3),
      .lane_delta_s3      (lane_delta_s3),
      .lane_first_group_s3(lane_first_group_s3),
      .lane_patched_s3    (lane_patched_s3),
      .lane_base_s3       (lane_base_s3),
      .lane_data_s3       (lane_data_s3),
      .lane_meta_s3       (lane_meta_s3)
  );

  // partial-sum tree and running sum
  wire sum_valid_s8;
  wire [LANES_W-1:0] sum_data_s8;
  wire [META_W-1:0] sum_meta_s8;

  hw_dec_delta #(
      .META_W(META_W)
  ) u_delta (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_valid_s3      (lane_valid_s3),
      .lane_delta_s3      (lane_delta_s3),
      .lane_first_group_s3(lane_first_group_s3),
      .lane_patched_s3    (lane_patched_s3),
      .lane_base_s3       (lane_base_s3),
      .lane_data_s3       (lane_data_s3),
      .lane_meta_s3       (lane_meta_s3),
      .sum_valid_s8       (sum_valid_s8),
      .sum_data_s8        (sum_data_s8),
      .sum_meta_s8        (sum_meta_s8)
  );

  // width and count faults
  wire push_valid;
  wire [LANES_W-1:0] push_data;
  wire [HW_LANE_CNT_W-1:0] push_count;
  wire [HW_COUNT_W-1:0] push_row;
  wire [HW_SLOT_W-1:0] push_slot;
  wire push_eoj;
  wire drop;
  wire [HW_SLOT_W-1:0] drop_slot;
  wire [HW_SLOTS-1:0] err_held;

  hw_dec_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .chk_valid_s8     (sum_valid_s8),
      .chk_data_s8      (sum_data_s8),
      .chk_slot_s8      (sum_meta_s8[META_SLOT_LSB+:HW_SLOT_W]),
      .chk_eoj_s8       (sum_meta_s8[META_EOJ_BIT]),
      .chk_count_s8     (sum_meta_s8[META_COUNT_LSB+:HW_LANE_CNT_W]),
      .chk_row_s8       (sum_meta_s8[META_ROW_LSB+:HW_COUNT_W]),
      .chk_over_s8      (sum_meta_s8[META_OVER_BIT]),
      .chk_short_s8     (sum_meta_s8[META_SHORT_BIT]),
      .chk_count_mask_s8(sum_meta_s8[META_MASK_LSB+:HW_LANES]),
      .chk_allow_mask_s8(sum_meta_s8[META_ALLOW_LSB+:HW_LANES]),
      .chk_soff_s8      (sum_meta_s8[META_SOFF_LSB+:HW_SOFF_W]),
      .chk_doff_s8      (sum_meta_s8[META_DOFF_LSB+:HW_DOFF_W]),
      .job_width        (job_width),
      .job_signed       (job_signed),
      .job_kill         (job_kill),
      .push_valid       (push_valid),
      .push_data        (push_data),
      .push_count       (push_count),
      .push_row         (push_row),
      .push_slot        (push_slot),
      .push_eoj         (push_eoj),
      .drop             (drop),
      .drop_slot        (drop_slot),
      .err_held         (err_held),
      .dec_err_valid    (dec_err_valid),
      .dec_err_slot     (dec_err_slot),
      .dec_err_code     (dec_err_code),
      .dec_err_soff     (dec_err_soff),
      .dec_err_doff     (dec_err_doff)
  );

  // output queue
  wire [TOKEN_W-1:0] push_token;
  wire queue_valid;
  wire queue_ready;
  wire [TOKEN_W-1:0] queue_token;
  wire [HW_SLOT_W-1:0] queue_slot;
  wire queue_pop;

  assign push_token = {push_eoj, push_slot, push_row, push_count, push_data};

  hw_dec_queue #(
      .WIDTH (TOKEN_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_data  (push_token),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_token)
  );

  // a killed job's tokens are discarded at the head
  wire dv_token_valid;
  wire dv_token_ready;
  wire [TOKEN_W-1:0] dv_token;
  wire queue_keep;
  wire queue_discard;
  wire dv_take;

  assign queue_slot = queue_token[TOKEN_SLOT_LSB+:HW_SLOT_W];
  assign queue_ready = dv_token_ready || job_kill[queue_slot];
  assign queue_pop = queue_valid && queue_ready;
  assign queue_keep = queue_valid && !job_kill[queue_slot];
  assign queue_discard = queue_valid && job_kill[queue_slot];

  hw_skid #(
      .WIDTH(TOKEN_W)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_keep),
      .in_ready (dv_token_ready),
      .in_data  (queue_token),
      .out_valid(dv_token_valid),
      .out_ready(dv_ready),
      .out_data (dv_token)
  );

  assign dv_valid = dv_token_valid;
  assign dv_data  = dv_token[TOKEN_DATA_LSB+:LANES_W];
  assign dv_count = dv_token[TOKEN_COUNT_LSB+:HW_LANE_CNT_W];
  assign dv_row   = dv_token[TOKEN_ROW_LSB+:HW_COUNT_W];
  assign dv_slot  = dv_token[TOKEN_SLOT_LSB+:HW_SLOT_W];
  assign dv_eoj   = dv_token[TOKEN_EOJ_BIT];
  assign dv_take  = dv_valid && dv_ready;

  // queue credits, one per group from issue until it leaves the queue or is dropped
  reg [CREDIT_W-1:0] credit_used_q;

  assign credit_ok = (credit_used_q < QUEUE_DEPTH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= {CREDIT_W{1'b0}};
    end else begin
      credit_used_q <= credit_used_q + {{(CREDIT_W - 1) {1'b0}}, issue} -
          {{(CREDIT_W - 1) {1'b0}}, drop} - {{(CREDIT_W - 1) {1'b0}}, queue_pop};
    end
  end

  // groups held per slot, from issue until they leave on dv or are dropped or discarded
  reg [CREDIT_W-1:0] credit_held_q[0:HW_SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_slot
      wire slot_issue;
      wire slot_drop;
      wire slot_discard;
      wire slot_sent;

      assign slot_issue = issue && (issue_slot == s);
      assign slot_drop = drop && (drop_slot == s);
      assign slot_discard = queue_discard && (queue_slot == s);
      assign slot_sent = dv_take && (dv_slot == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_held_q[s] <= {CREDIT_W{1'b0}};
        end else begin
          credit_held_q[s] <= credit_held_q[s] + {{(CREDIT_W - 1) {1'b0}}, slot_issue} -
              {{(CREDIT_W - 1) {1'b0}}, slot_drop} - {{(CREDIT_W - 1) {1'b0}}, slot_discard} -
              {{(CREDIT_W - 1) {1'b0}}, slot_sent};
        end
      end

      assign dec_busy[s] = seq_busy[s] || err_held[s] || (credit_held_q[s] != {CREDIT_W{1'b0}});
    end
  endgenerate

endmodule
