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

  // selection slice fields
  localparam PICK_DATA_LSB = 0;
  localparam PICK_SELECT_LSB = PICK_DATA_LSB + LANES_W;
  localparam PICK_COUNT_LSB = PICK_SELECT_LSB + HW_LANES;
  localparam PICK_ROW_LSB = PICK_COUNT_LSB + HW_LANE_CNT_W;
  localparam PICK_EOJ_BIT = PICK_ROW_LSB + HW_COUNT_W;
  localparam PICK_BMO_BIT = PICK_EOJ_BIT + 1;
  localparam PICK_W = PICK_BMO_BIT + 1;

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

  // stage 1 is the input slice, the job fields are looked up by its slot
  wire in_valid_s1;
  wire [HW_SLOT_W-1:0] in_slot_s1;
  wire in_eoj_s1;
  wire [LANES_W-1:0] in_data_s1;
  wire [HW_LANE_CNT_W-1:0] in_count_s1;
  wire [HW_COUNT_W-1:0] in_row_s1;
  wire [2:0] in_mode_s1;
  wire [2:0] in_op_a_s1;
  wire [2:0] in_op_b_s1;
  wire in_signed_s1;
  wire [HW_VALUE_W-1:0] in_bound_a_s1;
  wire [HW_VALUE_W-1:0] in_bound_b_s1;
  wire in_bmo_s1;
  wire [BEAT_ROW_W:0] in_row_end;
  wire in_kill;
  wire in_bitmap;
  wire in_fire;
  wire in_pass;
  wire cmp_ready;

  assign in_valid_s1 = dv_valid;
  assign in_slot_s1 = dv_slot;
  assign in_eoj_s1 = dv_eoj;
  assign in_data_s1 = dv_data;
  assign in_count_s1 = dv_count;
  assign in_row_s1 = dv_row;
  assign in_mode_s1 = job_mode[dv_slot*3+:3];
  assign in_op_a_s1 = job_op_a[dv_slot*3+:3];
  assign in_op_b_s1 = job_op_b[dv_slot*3+:3];
  assign in_signed_s1 = job_signed[dv_slot];
  assign in_bound_a_s1 = job_bound_a[dv_slot*HW_VALUE_W+:HW_VALUE_W];
  assign in_bound_b_s1 = job_bound_b[dv_slot*HW_VALUE_W+:HW_VALUE_W];
  assign in_bmo_s1 = job_bmo_en[dv_slot];

  // row position past the token within its bitmap beat
  assign in_row_end = {1'b0, in_row_s1[BEAT_ROW_W-1:0]} +
      {{(BEAT_ROW_W + 1 - HW_LANE_CNT_W) {1'b0}}, in_count_s1};

  assign in_kill = job_kill[in_slot_s1];
  assign in_bitmap = (in_mode_s1 == MODE_BITMAP) || (in_mode_s1 == MODE_PRED_BITMAP);
  assign bmi_ask = in_valid_s1 && !in_kill && !in_eoj_s1 && in_bitmap &&
      (in_count_s1 != {HW_LANE_CNT_W{1'b0}});
  assign bmi_slot = in_slot_s1;
  assign bmi_word = in_row_s1[WORD_ROW_W+:BEAT_WORD_W];
  assign bmi_straddle = in_row_end[BEAT_ROW_W] && (|in_row_end[BEAT_ROW_W-1:0]);
  assign bmi_ends = in_row_end[BEAT_ROW_W];

  assign in_fire = in_valid_s1 && (in_kill || (cmp_ready && (!bmi_ask || bmi_hit)));
  assign in_pass = in_fire && !in_kill;
  assign bmi_take = in_pass && bmi_ask;
  assign bmi_done = in_pass && in_eoj_s1;
  assign dv_ready = in_fire;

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

  // stage 3, operators, bitmap-in bits and the mode, held in a slice
  reg [HW_LANES-1:0] hit_a;
  reg [HW_LANES-1:0] hit_b;
  reg [HW_LANES-1:0] select;
  wire [HW_LANES-1:0] active;
  wire [HW_LANES-1:0] marked;
  wire sel_offer;
  wire sel_valid;
  wire [PICK_W-1:0] sel_out;
  wire [HW_SLOTS-1:0] slice_busy;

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

  // the token's bits start at its row within the first word of the span
  assign marked = cmp_span_s2[{1'b0, cmp_row_s2[WORD_ROW_W-1:0]}+:HW_LANES];

  always @(*) begin
    case (cmp_mode_s2)
      MODE_PRED:        select = active & hit_a & hit_b;
      MODE_BITMAP:      select = active & marked;
      MODE_PRED_BITMAP: select = active & marked & hit_a & hit_b;
      default:          select = active;
    endcase
  end

  assign sel_offer = cmp_valid_s2 && !cmp_kill;

  hw_flt_slice #(
      .WIDTH(PICK_W)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_kill  (job_kill),
      .in_valid  (sel_offer),
      .in_ready  (sel_ready),
      .in_data   ({cmp_bmo_s2, cmp_eoj_s2, cmp_row_s2, cmp_count_s2, select, cmp_data_s2}),
      .in_slot   (cmp_slot_s2),
      .out_valid (sel_valid),
      .out_ready (sl_ready),
      .out_data  (sel_out),
      .out_slot  (sl_slot),
      .slice_busy(slice_busy)
  );

  assign sl_valid  = sel_valid && !job_kill[sl_slot];
  assign sl_data   = sel_out[PICK_DATA_LSB+:LANES_W];
  assign sl_select = sel_out[PICK_SELECT_LSB+:HW_LANES];
  assign sl_count  = sel_out[PICK_COUNT_LSB+:HW_LANE_CNT_W];
  assign sl_row    = sel_out[PICK_ROW_LSB+:HW_COUNT_W];
  assign sl_eoj    = sel_out[PICK_EOJ_BIT];
  assign sl_bmo    = sel_out[PICK_BMO_BIT];

  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign sel_busy[s] = (in_valid_s1 && (in_slot_s1 == s)) ||
          (cmp_valid_s2 && (cmp_slot_s2 == s)) || slice_busy[s];
    end
  endgenerate

endmodule
