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
    job_bmo_en,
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

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  input wire [HW_SLOTS-1:0] job_bmo_en;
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


  localparam LANES_W = HW_LANES * HW_VALUE_W;

  // input slice fields
  localparam TOKEN_DATA_LSB = 0;
  localparam TOKEN_COUNT_LSB = TOKEN_DATA_LSB + LANES_W;
  localparam TOKEN_ROW_LSB = TOKEN_COUNT_LSB + HW_LANE_CNT_W;
  localparam TOKEN_EOJ_BIT = TOKEN_ROW_LSB + HW_COUNT_W;
  localparam TOKEN_W = TOKEN_EOJ_BIT + 1;

  // output slice fields
  localparam BEAT_DATA_LSB = 0;
  localparam BEAT_BYTES_LSB = BEAT_DATA_LSB + HW_DATA_W;
  localparam BEAT_VALUES_LSB = BEAT_BYTES_LSB + 7;
  localparam BEAT_ROWS_LSB = BEAT_VALUES_LSB + HW_COUNT_W;
  localparam BEAT_EOJ_BIT = BEAT_ROWS_LSB + HW_COUNT_W;
  localparam BEAT_W = BEAT_EOJ_BIT + 1;

  // input slice, a killed job's tokens are not taken in
  wire token_offer;
  wire token_valid;
  wire token_ready;
  wire [TOKEN_W-1:0] token_out;
  wire [LANES_W-1:0] token_data;
  wire [HW_LANE_CNT_W-1:0] token_count;
  wire [HW_COUNT_W-1:0] token_row;
  wire [HW_SLOT_W-1:0] token_slot;
  wire token_eoj;
  wire [HW_SLOTS-1:0] token_busy;

  assign token_offer = dv_valid && !job_kill[dv_slot];

  hw_flt_slice #(
      .WIDTH(TOKEN_W)
  ) u_token (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_kill  (job_kill),
      .in_valid  (token_offer),
      .in_ready  (dv_ready),
      .in_data   ({dv_eoj, dv_row, dv_count, dv_data}),
      .in_slot   (dv_slot),
      .out_valid (token_valid),
      .out_ready (token_ready),
      .out_data  (token_out),
      .out_slot  (token_slot),
      .slice_busy(token_busy)
  );

  assign token_data  = token_out[TOKEN_DATA_LSB+:LANES_W];
  assign token_count = token_out[TOKEN_COUNT_LSB+:HW_LANE_CNT_W];
  assign token_row   = token_out[TOKEN_ROW_LSB+:HW_COUNT_W];
  assign token_eoj   = token_out[TOKEN_EOJ_BIT];

  // packer input
  wire pk_valid;
  wire pk_ready;
  wire [LANES_W-1:0] pk_data;
  wire [HW_LANE_CNT_W-1:0] pk_count;
  wire [HW_COUNT_W-1:0] pk_values;
  wire [HW_SLOT_W-1:0] pk_slot;
  wire pk_eoj;
  wire [HW_SLOTS-1:0] filter_busy;

  generate
    if (FLT_ENABLE != 0) begin : g_filter
      // predicate and bitmap-in
      wire bmi_ask;
      wire [HW_SLOT_W-1:0] bmi_slot;
      wire [2:0] bmi_word;
      wire bmi_straddle;
      wire bmi_ends;
      wire bmi_hit;
      wire [2*HW_VALUE_W-1:0] bmi_span;
      wire bmi_take;
      wire bmi_done;
      wire sl_valid;
      wire sl_ready;
      wire [HW_LANES*HW_VALUE_W-1:0] sl_data;
      wire [HW_LANES-1:0] sl_select;
      wire [HW_LANE_CNT_W-1:0] sl_count;
      wire [HW_COUNT_W-1:0] sl_row;
      wire [HW_SLOT_W-1:0] sl_slot;
      wire sl_eoj;
      wire sl_bmo;
      wire [HW_SLOTS-1:0] sel_busy;
      wire [HW_SLOTS-1:0] bmi_busy;

      hw_flt_sel u_sel (
          .clk         (clk),
          .rst_n       (rst_n),
          .dv_valid    (token_valid),
          .dv_ready    (token_ready),
          .dv_data     (token_data),
          .dv_count    (token_count),
          .dv_row      (token_row),
          .dv_slot     (token_slot),
          .dv_eoj      (token_eoj),
          .job_signed  (job_signed),
          .job_mode    (job_mode),
          .job_op_a    (job_op_a),
          .job_op_b    (job_op_b),
          .job_bound_a (job_bound_a),
          .job_bound_b (job_bound_b),
          .job_bmo_en  (job_bmo_en),
          .job_kill    (job_kill),
          .bmi_ask     (bmi_ask),
          .bmi_slot    (bmi_slot),
          .bmi_word    (bmi_word),
          .bmi_straddle(bmi_straddle),
          .bmi_ends    (bmi_ends),
          .bmi_hit     (bmi_hit),
          .bmi_span    (bmi_span),
          .bmi_take    (bmi_take),
          .bmi_done    (bmi_done),
          .sl_valid    (sl_valid),
          .sl_ready    (sl_ready),
          .sl_data     (sl_data),
          .sl_select   (sl_select),
          .sl_count    (sl_count),
          .sl_row      (sl_row),
          .sl_slot     (sl_slot),
          .sl_eoj      (sl_eoj),
          .sl_bmo      (sl_bmo),
          .sel_busy    (sel_busy)
      );

      hw_flt_bmi u_bmi (
          .clk          (clk),
          .rst_n        (rst_n),
          .job_count    (job_count),
          .job_bmi_addr (job_bmi_addr),
          .job_kill     (job_kill),
          .bmi_ask      (bmi_ask),
          .bmi_slot     (bmi_slot),
          .bmi_word     (bmi_word),
          .bmi_straddle (bmi_straddle),
          .bmi_ends     (bmi_ends),
          .bmi_hit      (bmi_hit),
          .bmi_span     (bmi_span),
          .bmi_take     (bmi_take),
          .bmi_done     (bmi_done),
          .rd_req_valid (rd_req_valid),
          .rd_req_ready (rd_req_ready),
          .rd_req_addr  (rd_req_addr),
          .rd_req_beats (rd_req_beats),
          .rd_req_slot  (rd_req_slot),
          .rd_data_valid(rd_data_valid),
          .rd_data_ready(rd_data_ready),
          .rd_data      (rd_data),
          .bmi_busy     (bmi_busy)
      );

      // bursts are counted in beats, so the last-beat flag is not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire last_unused = rd_data_last;
      /* verilator lint_on UNUSEDSIGNAL */

      // fork to the compactor and, for jobs that write a bitmap, the bitmap-out path
      wire cp_valid;
      wire cp_ready;
      wire bm_valid;
      wire bm_ready;
      wire [HW_SLOTS-1:0] compact_busy;
      wire [HW_SLOTS-1:0] bmo_busy;

      assign cp_valid = sl_valid && (!sl_bmo || bm_ready);
      assign bm_valid = sl_valid && sl_bmo && cp_ready;
      assign sl_ready = cp_ready && (!sl_bmo || bm_ready);

      hw_flt_compact u_compact (
          .clk         (clk),
          .rst_n       (rst_n),
          .sl_valid    (cp_valid),
          .sl_ready    (cp_ready),
          .sl_data     (sl_data),
          .sl_select   (sl_select),
          .sl_row      (sl_row),
          .sl_slot     (sl_slot),
          .sl_eoj      (sl_eoj),
          .job_kill    (job_kill),
          .pk_valid    (pk_valid),
          .pk_ready    (pk_ready),
          .pk_data     (pk_data),
          .pk_count    (pk_count),
          .pk_values   (pk_values),
          .pk_slot     (pk_slot),
          .pk_eoj      (pk_eoj),
          .compact_busy(compact_busy)
      );

      hw_flt_bmo u_bmo (
          .clk      (clk),
          .rst_n    (rst_n),
          .bm_valid (bm_valid),
          .bm_ready (bm_ready),
          .bm_select(sl_select),
          .bm_count (sl_count),
          .bm_row   (sl_row[8:0]),
          .bm_slot  (sl_slot),
          .bm_eoj   (sl_eoj),
          .job_kill (job_kill),
          .bb_valid (bb_valid),
          .bb_ready (bb_ready),
          .bb_data  (bb_data),
          .bb_bytes (bb_bytes),
          .bb_slot  (bb_slot),
          .bb_eoj   (bb_eoj),
          .bmo_busy (bmo_busy)
      );

      assign filter_busy = sel_busy | bmi_busy | compact_busy | bmo_busy;
    end else begin : g_pack_only
      // without the filter every value is selected and the bitmap clients stay idle
      /* verilator lint_off UNUSEDSIGNAL */
      wire filter_unused;
      assign filter_unused = ^{
        job_signed,
        job_count,
        job_mode,
        job_op_a,
        job_op_b,
        job_bound_a,
        job_bound_b,
        job_bmi_addr,
        job_bmo_en,
        rd_req_ready,
        rd_data_valid,
        rd_data,
        rd_data_last,
        bb_ready
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign rd_req_valid = 1'b0;
      assign rd_req_addr = {HW_ADDR_W{1'b0}};
      assign rd_req_beats = {HW_RD_BEATS_W{1'b0}};
      assign rd_req_slot = {HW_SLOT_W{1'b0}};
      assign rd_data_ready = 1'b1;
      assign bb_valid = 1'b0;
      assign bb_data = {HW_DATA_W{1'b0}};
      assign bb_bytes = 7'd0;
      assign bb_slot = {HW_SLOT_W{1'b0}};
      assign bb_eoj = 1'b0;

      assign pk_valid = token_valid && !job_kill[token_slot];
      assign token_ready = pk_ready;
      assign pk_data = token_data;
      assign pk_count = token_count;
      assign pk_values = token_row;
      assign pk_slot = token_slot;
      assign pk_eoj = token_eoj;
      assign filter_busy = {HW_SLOTS{1'b0}};
    end
  endgenerate

  // packer
  wire bt_valid;
  wire bt_ready;
  wire [HW_DATA_W-1:0] bt_data;
  wire [6:0] bt_bytes;
  wire [HW_SLOT_W-1:0] bt_slot;
  wire bt_eoj;
  wire [HW_COUNT_W-1:0] bt_values;
  wire [HW_COUNT_W-1:0] bt_rows;
  wire [HW_SLOTS-1:0] pack_busy;

  hw_flt_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .pk_valid (pk_valid),
      .pk_ready (pk_ready),
      .pk_data  (pk_data),
      .pk_count (pk_count),
      .pk_slot  (pk_slot),
      .pk_eoj   (pk_eoj),
      .pk_values(pk_values),
      .job_width(job_width),
      .job_kill (job_kill),
      .bt_valid (bt_valid),
      .bt_ready (bt_ready),
      .bt_data  (bt_data),
      .bt_bytes (bt_bytes),
      .bt_slot  (bt_slot),
      .bt_eoj   (bt_eoj),
      .bt_values(bt_values),
      .bt_rows  (bt_rows),
      .pack_busy(pack_busy)
  );

  // output slice
  wire [  BEAT_W-1:0] beat_out;
  wire [HW_SLOTS-1:0] beat_busy;

  hw_flt_slice #(
      .WIDTH(BEAT_W)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_kill  (job_kill),
      .in_valid  (bt_valid),
      .in_ready  (bt_ready),
      .in_data   ({bt_eoj, bt_rows, bt_values, bt_bytes, bt_data}),
      .in_slot   (bt_slot),
      .out_valid (ob_valid),
      .out_ready (ob_ready),
      .out_data  (beat_out),
      .out_slot  (ob_slot),
      .slice_busy(beat_busy)
  );

  assign ob_data = beat_out[BEAT_DATA_LSB+:HW_DATA_W];
  assign ob_bytes = beat_out[BEAT_BYTES_LSB+:7];
  assign ob_eoj = beat_out[BEAT_EOJ_BIT];
  assign ob_values = beat_out[BEAT_VALUES_LSB+:HW_COUNT_W];
  assign ob_rows = beat_out[BEAT_ROWS_LSB+:HW_COUNT_W];

  assign flt_busy = token_busy | filter_busy | pack_busy | beat_busy;

endmodule
