module hw_flt_sel (
    clk,
    rst_n,
    dv_valid,
    dv_ready,
    dv_data,
    dv_count,
    dv_row,
    dv_slot,
    dv_eoj,
    job_signed,
    job_mode,
    job_op_a,
    job_op_b,
    job_bound_a,
    job_bound_b,
    job_bmo_en,
    job_kill,
    bmi_ask,
    bmi_slot,
    bmi_word,
    bmi_straddle,
    bmi_ends,
    bmi_hit,
    bmi_span,
    bmi_take,
    bmi_done,
    sl_valid,
    sl_ready,
    sl_data,
    sl_select,
    sl_count,
    sl_row,
    sl_slot,
    sl_eoj,
    sl_bmo,
    sel_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam BEAT_ROW_W = 9;
  localparam WORD_ROW_W = 6;
  localparam BEAT_WORD_W = 3;
  localparam SPAN_W = 2 * HW_VALUE_W;
  localparam SIGN_BIT = HW_VALUE_W - 1;

  input wire clk;
  input wire rst_n;
  input wire dv_valid;
  output wire dv_ready;
  input wire [LANES_W-1:0] dv_data;
  input wire [HW_LANE_CNT_W-1:0] dv_count;
  input wire [HW_COUNT_W-1:0] dv_row;
  input wire [HW_SLOT_W-1:0] dv_slot;
  input wire dv_eoj;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS*3-1:0] job_mode;
  input wire [HW_SLOTS*3-1:0] job_op_a;
  input wire [HW_SLOTS*3-1:0] job_op_b;
  input wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_a;
  input wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_b;
  input wire [HW_SLOTS-1:0] job_bmo_en;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire bmi_ask;
  output wire [HW_SLOT_W-1:0] bmi_slot;
  output wire [BEAT_WORD_W-1:0] bmi_word;
  output wire bmi_straddle;
  output wire bmi_ends;
  input wire bmi_hit;
  input wire [SPAN_W-1:0] bmi_span;
  output wire bmi_take;
  output wire bmi_done;
  output wire sl_valid;
  input wire sl_ready;
  output wire [LANES_W-1:0] sl_data;
  output wire [HW_LANES-1:0] sl_select;
  output wire [HW_LANE_CNT_W-1:0] sl_count;
  output wire [HW_COUNT_W-1:0] sl_row;
  output wire [HW_SLOT_W-1:0] sl_slot;
  output wire sl_eoj;
  output wire sl_bmo;
  output wire [HW_SLOTS-1:0] sel_busy;

  genvar i;
  genvar s;

  // stage 1, token and its job fields
  reg in_valid_s1;
  reg [HW_SLOT_W-1:0] in_slot_s1;
  reg in_eoj_s1;
  reg [LANES_W-1:0] in_data_s1;
  reg [HW_LANE_CNT_W-1:0] in_count_s1;
  reg [HW_COUNT_W-1:0] in_row_s1;
  reg [2:0] in_mode_s1;
  reg [2:0] in_op_a_s1;
  reg [2:0] in_op_b_s1;
  reg in_signed_s1;
  reg [HW_VALUE_W-1:0] in_bound_a_s1;
  reg [HW_VALUE_W-1:0] in_bound_b_s1;
  reg in_bmo_s1;
  reg in_straddle_s1;
  reg in_ends_s1;

  wire [BEAT_ROW_W:0] dv_row_end;
  wire in_kill;
  wire in_bitmap;
  wire in_fire;
  wire in_load;
  wire in_pass;
  wire cmp_ready;

  // row position past the token within its bitmap beat
  assign dv_row_end = {1'b0, dv_row[BEAT_ROW_W-1:0]} + {{(BEAT_ROW_W + 1 - HW_LANE_CNT_W) {1'b0}}, dv_count};

  assign in_kill = job_kill[in_slot_s1];
  assign in_bitmap = (in_mode_s1 == MODE_BITMAP) || (in_mode_s1 == MODE_PRED_BITMAP);
  assign bmi_ask = in_valid_s1 && !in_kill && !in_eoj_s1 && in_bitmap &&
      (in_count_s1 != {HW_LANE_CNT_W{1'b0}});
  assign bmi_slot = in_slot_s1;
  assign bmi_word = in_row_s1[WORD_ROW_W+:BEAT_WORD_W];
  assign bmi_straddle = in_straddle_s1;
  assign bmi_ends = in_ends_s1;

  assign in_fire = in_valid_s1 && (in_kill || (cmp_ready && (!bmi_ask || bmi_hit)));
  assign in_pass = in_fire && !in_kill;
  assign bmi_take = in_pass && bmi_ask;
  assign bmi_done = in_pass && in_eoj_s1;
  assign dv_ready = !in_valid_s1 || in_fire;
  assign in_load = dv_valid && dv_ready && !job_kill[dv_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_slot_s1  <= {HW_SLOT_W{1'b0}};
      in_eoj_s1   <= 1'b0;
      in_count_s1 <= {HW_LANE_CNT_W{1'b0}};
      in_mode_s1  <= MODE_NONE;
    end else if (in_load) begin
      in_valid_s1 <= 1'b1;
      in_slot_s1  <= dv_slot;
      in_eoj_s1   <= dv_eoj;
      in_count_s1 <= dv_count;
      in_mode_s1  <= job_mode[dv_slot*3+:3];
    end else if (in_fire) begin
      in_valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_load) begin
      in_data_s1     <= dv_data;
      in_row_s1      <= dv_row;
      in_op_a_s1     <= job_op_a[dv_slot*3+:3];
      in_op_b_s1     <= job_op_b[dv_slot*3+:3];
      in_signed_s1   <= job_signed[dv_slot];
      in_bound_a_s1  <= job_bound_a[dv_slot*HW_VALUE_W+:HW_VALUE_W];
      in_bound_b_s1  <= job_bound_b[dv_slot*HW_VALUE_W+:HW_VALUE_W];
      in_bmo_s1      <= job_bmo_en[dv_slot];
      in_straddle_s1 <= dv_row_end[BEAT_ROW_W] && (|dv_row_end[BEAT_ROW_W-1:0]);
      in_ends_s1     <= dv_row_end[BEAT_ROW_W];
    end
  end

  // stage 2, compares on both sides
  reg cmp_valid_s2;
  reg [HW_SLOT_W-1:0] cmp_slot_s2;
  reg cmp_eoj_s2;
  reg [LANES_W-1:0] cmp_data_s2;
  reg [HW_LANE_CNT_W-1:0] cmp_count_s2;
  reg [HW_COUNT_W-1:0] cmp_row_s2;
  reg [2:0] cmp_mode_s2;
  reg [2:0] cmp_op_a_s2;
  reg [2:0] cmp_op_b_s2;
  reg cmp_bmo_s2;
  reg [SPAN_W-1:0] cmp_span_s2;
  reg [HW_LANES-1:0] cmp_lt_a_s2;
  reg [HW_LANES-1:0] cmp_eq_a_s2;
  reg [HW_LANES-1:0] cmp_lt_b_s2;
  reg [HW_LANES-1:0] cmp_eq_b_s2;

  wire [HW_VALUE_W-1:0] sign_flip;
  wire [HW_VALUE_W-1:0] bound_a_key;
  wire [HW_VALUE_W-1:0] bound_b_key;
  wire [HW_LANES-1:0] lt_a;
  wire [HW_LANES-1:0] eq_a;
  wire [HW_LANES-1:0] lt_b;
  wire [HW_LANES-1:0] eq_b;
  wire cmp_kill;
  wire cmp_fire;
  wire cmp_load;
  wire sel_ready;

  // a signed compare is the unsigned compare with both sign bits inverted
  assign sign_flip   = {in_signed_s1, {(HW_VALUE_W - 1) {1'b0}}};
  assign bound_a_key = in_bound_a_s1 ^ sign_flip;
  assign bound_b_key = in_bound_b_s1 ^ sign_flip;

  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_compare
      wire [HW_VALUE_W-1:0] value_key = in_data_s1[i*HW_VALUE_W+:HW_VALUE_W] ^ sign_flip;

      assign lt_a[i] = (value_key < bound_a_key);
      assign eq_a[i] = (value_key == bound_a_key);
      assign lt_b[i] = (value_key < bound_b_key);
      assign eq_b[i] = (value_key == bound_b_key);
    end
  endgenerate

  assign cmp_kill  = job_kill[cmp_slot_s2];
  assign cmp_fire  = cmp_valid_s2 && (cmp_kill || sel_ready);
  assign cmp_ready = !cmp_valid_s2 || cmp_fire;
  assign cmp_load  = in_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_s2 <= 1'b0;
      cmp_slot_s2  <= {HW_SLOT_W{1'b0}};
      cmp_eoj_s2   <= 1'b0;
      cmp_count_s2 <= {HW_LANE_CNT_W{1'b0}};
      cmp_mode_s2  <= MODE_NONE;
    end else if (cmp_load) begin
      cmp_valid_s2 <= 1'b1;
      cmp_slot_s2  <= in_slot_s1;
      cmp_eoj_s2   <= in_eoj_s1;
      cmp_count_s2 <= in_count_s1;
      cmp_mode_s2  <= in_mode_s1;
    end else if (cmp_fire) begin
      cmp_valid_s2 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmp_load) begin
      cmp_data_s2 <= in_data_s1;
      cmp_row_s2  <= in_row_s1;
      cmp_op_a_s2 <= in_op_a_s1;
      cmp_op_b_s2 <= in_op_b_s1;
      cmp_bmo_s2  <= in_bmo_s1;
      cmp_span_s2 <= bmi_span;
      cmp_lt_a_s2 <= lt_a;
      cmp_eq_a_s2 <= eq_a;
      cmp_lt_b_s2 <= lt_b;
      cmp_eq_b_s2 <= eq_b;
    end
  end

  // stage 3, operators, bitmap-in bits and the mode
  reg sel_valid_s3;
  reg [HW_SLOT_W-1:0] sel_slot_s3;
  reg sel_eoj_s3;
  reg [LANES_W-1:0] sel_data_s3;
  reg [HW_LANES-1:0] sel_select_s3;
  reg [HW_LANE_CNT_W-1:0] sel_count_s3;
  reg [HW_COUNT_W-1:0] sel_row_s3;
  reg sel_bmo_s3;

  reg [HW_LANES-1:0] hit_a;
  reg [HW_LANES-1:0] hit_b;
  reg [HW_LANES-1:0] select;
  wire [HW_LANES-1:0] active;
  wire [HW_LANES-1:0] marked;
  wire sel_kill;
  wire sel_fire;
  wire sel_load;

  always @(*) begin
    case (cmp_op_a_s2)
      OP_LT:   hit_a = cmp_lt_a_s2;
      OP_LE:   hit_a = cmp_lt_a_s2 | cmp_eq_a_s2;
      OP_GT:   hit_a = ~(cmp_lt_a_s2 | cmp_eq_a_s2);
      OP_GE:   hit_a = ~cmp_lt_a_s2;
      OP_EQ:   hit_a = cmp_eq_a_s2;
      default: hit_a = ~cmp_eq_a_s2;
    endcase
    case (cmp_op_b_s2)
      OP_LT:   hit_b = cmp_lt_b_s2;
      OP_LE:   hit_b = cmp_lt_b_s2 | cmp_eq_b_s2;
      OP_GT:   hit_b = ~(cmp_lt_b_s2 | cmp_eq_b_s2);
      OP_GE:   hit_b = ~cmp_lt_b_s2;
      OP_EQ:   hit_b = cmp_eq_b_s2;
      default: hit_b = ~cmp_eq_b_s2;
    endcase
  end

  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_active
      assign active[i] = (cmp_count_s2 > i);
    end
  endgenerate

  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_marked
      wire [WORD_ROW_W:0] bit_index = {1'b0, cmp_row_s2[WORD_ROW_W-1:0]} + i[WORD_ROW_W:0];

      assign marked[i] = cmp_span_s2[bit_index];
    end
  endgenerate

  always @(*) begin
    case (cmp_mode_s2)
      MODE_PRED:        select = active & hit_a & hit_b;
      MODE_BITMAP:      select = active & marked;
      MODE_PRED_BITMAP: select = active & marked & hit_a & hit_b;
      default:          select = active;
    endcase
  end

  assign sel_kill  = job_kill[sel_slot_s3];
  assign sel_fire  = sel_valid_s3 && (sel_kill || sl_ready);
  assign sel_ready = !sel_valid_s3 || sel_fire;
  assign sel_load  = cmp_fire && !cmp_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_s3 <= 1'b0;
      sel_slot_s3  <= {HW_SLOT_W{1'b0}};
      sel_eoj_s3   <= 1'b0;
    end else if (sel_load) begin
      sel_valid_s3 <= 1'b1;
      sel_slot_s3  <= cmp_slot_s2;
      sel_eoj_s3   <= cmp_eoj_s2;
    end else if (sel_fire) begin
      sel_valid_s3 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sel_load) begin
      sel_data_s3   <= cmp_data_s2;
      sel_select_s3 <= select;
      sel_count_s3  <= cmp_count_s2;
      sel_row_s3    <= cmp_row_s2;
      sel_bmo_s3    <= cmp_bmo_s2;
    end
  end

  assign sl_valid  = sel_valid_s3 && !sel_kill;
  assign sl_data   = sel_data_s3;
  assign sl_select = sel_select_s3;
  assign sl_count  = sel_count_s3;
  assign sl_row    = sel_row_s3;
  assign sl_slot   = sel_slot_s3;
  assign sl_eoj    = sel_eoj_s3;
  assign sl_bmo    = sel_bmo_s3;

  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign sel_busy[s] = (in_valid_s1 && (in_slot_s1 == s)) ||
          (cmp_valid_s2 && (cmp_slot_s2 == s)) || (sel_valid_s3 && (sel_slot_s3 == s));
    end
  endgenerate

endmodule
