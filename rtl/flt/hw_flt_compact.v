module hw_flt_compact (
    clk,
    rst_n,
    sl_valid,
    sl_ready,
    sl_data,
    sl_select,
    sl_row,
    sl_slot,
    sl_eoj,
    job_kill,
    pk_valid,
    pk_ready,
    pk_data,
    pk_count,
    pk_values,
    pk_slot,
    pk_eoj,
    compact_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam LANE_W = 4;
  localparam SHIFTS_W = HW_LANES * LANE_W;

  // compacted slice fields
  localparam PACKED_DATA_LSB = 0;
  localparam PACKED_COUNT_LSB = PACKED_DATA_LSB + LANES_W;
  localparam PACKED_ROW_LSB = PACKED_COUNT_LSB + HW_LANE_CNT_W;
  localparam PACKED_EOJ_BIT = PACKED_ROW_LSB + HW_COUNT_W;
  localparam PACKED_W = PACKED_EOJ_BIT + 1;

  input wire clk;
  input wire rst_n;
  input wire sl_valid;
  output wire sl_ready;
  input wire [LANES_W-1:0] sl_data;
  input wire [HW_LANES-1:0] sl_select;
  input wire [HW_COUNT_W-1:0] sl_row;
  input wire [HW_SLOT_W-1:0] sl_slot;
  input wire sl_eoj;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire pk_valid;
  input wire pk_ready;
  output wire [LANES_W-1:0] pk_data;
  output wire [HW_LANE_CNT_W-1:0] pk_count;
  output wire [HW_COUNT_W-1:0] pk_values;
  output wire [HW_SLOT_W-1:0] pk_slot;
  output wire pk_eoj;
  output wire [HW_SLOTS-1:0] compact_busy;

  genvar i;
  genvar s;

  // unselected lanes ahead of each lane, as a parallel prefix count
  wire [LANE_W:0] gap_l0[0:HW_LANES-1];
  wire [LANE_W:0] gap_l1[0:HW_LANES-1];
  wire [LANE_W:0] gap_l2[0:HW_LANES-1];
  wire [LANE_W:0] gap_l3[0:HW_LANES-1];
  wire [LANE_W:0] gap_l4[0:HW_LANES-1];
  wire [SHIFTS_W-1:0] gap_before;
  wire [HW_LANE_CNT_W-1:0] selected;

  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_prefix
      assign gap_l0[i] = {{LANE_W{1'b0}}, !sl_select[i]};
      if (i >= 1) begin : g_l1
        assign gap_l1[i] = gap_l0[i] + gap_l0[i-1];
      end else begin : g_l1_pass
        assign gap_l1[i] = gap_l0[i];
      end
      if (i >= 2) begin : g_l2
        assign gap_l2[i] = gap_l1[i] + gap_l1[i-2];
      end else begin : g_l2_pass
        assign gap_l2[i] = gap_l1[i];
      end
      if (i >= 4) begin : g_l3
        assign gap_l3[i] = gap_l2[i] + gap_l2[i-4];
      end else begin : g_l3_pass
        assign gap_l3[i] = gap_l2[i];
      end
      if (i >= 8) begin : g_l4
        assign gap_l4[i] = gap_l3[i] + gap_l3[i-8];
      end else begin : g_l4_pass
        assign gap_l4[i] = gap_l3[i];
      end
      if (i >= 1) begin : g_shift
        assign gap_before[i*LANE_W+:LANE_W] = gap_l4[i-1][LANE_W-1:0];
      end else begin : g_shift_first
        assign gap_before[i*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      end
    end
  endgenerate

  assign selected = HW_LANES[HW_LANE_CNT_W-1:0] - gap_l4[HW_LANES-1];

  // Lanes move down by the bits of their shift amount, lowest bit first. Taken in this
  // order two selected lanes never land on one position, so each level is a 2:1 mux.
  wire [ LANES_W-1:0] lo_data_l1;
  wire [HW_LANES-1:0] lo_live_l1;
  wire [SHIFTS_W-1:0] lo_gap_l1;
  wire [ LANES_W-1:0] lo_data_l2;
  wire [HW_LANES-1:0] lo_live_l2;
  wire [SHIFTS_W-1:0] lo_gap_l2;

  hw_flt_compact_level #(
      .DISTANCE(1),
      .BIT     (0)
  ) u_level_1 (
      .level_data_in (sl_data),
      .level_live_in (sl_select),
      .level_gap_in  (gap_before),
      .level_data_out(lo_data_l1),
      .level_live_out(lo_live_l1),
      .level_gap_out (lo_gap_l1)
  );

  hw_flt_compact_level #(
      .DISTANCE(2),
      .BIT     (1)
  ) u_level_2 (
      .level_data_in (lo_data_l1),
      .level_live_in (lo_live_l1),
      .level_gap_in  (lo_gap_l1),
      .level_data_out(lo_data_l2),
      .level_live_out(lo_live_l2),
      .level_gap_out (lo_gap_l2)
  );

  // stage 1, after the moves by one and two lanes
  reg lo_valid_s1;
  reg [HW_SLOT_W-1:0] lo_slot_s1;
  reg lo_eoj_s1;
  reg [LANES_W-1:0] lo_data_s1;
  reg [HW_LANES-1:0] lo_live_s1;
  reg [SHIFTS_W-1:0] lo_gap_s1;
  reg [HW_LANE_CNT_W-1:0] lo_count_s1;
  reg [HW_COUNT_W-1:0] lo_row_s1;

  wire lo_kill;
  wire lo_fire;
  wire lo_load;
  wire hi_ready;

  assign lo_kill  = job_kill[lo_slot_s1];
  assign lo_fire  = lo_valid_s1 && (lo_kill || hi_ready);
  assign sl_ready = !lo_valid_s1 || lo_fire;
  assign lo_load  = sl_valid && sl_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_valid_s1 <= 1'b0;
      lo_slot_s1  <= {HW_SLOT_W{1'b0}};
      lo_eoj_s1   <= 1'b0;
      lo_count_s1 <= {HW_LANE_CNT_W{1'b0}};
    end else if (lo_load) begin
      lo_valid_s1 <= 1'b1;
      lo_slot_s1  <= sl_slot;
      lo_eoj_s1   <= sl_eoj;
      lo_count_s1 <= selected;
    end else if (lo_fire) begin
      lo_valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lo_load) begin
      lo_data_s1 <= lo_data_l2;
      lo_live_s1 <= lo_live_l2;
      lo_gap_s1  <= lo_gap_l2;
      lo_row_s1  <= sl_row;
    end
  end

  wire [ LANES_W-1:0] hi_data_l3;
  wire [HW_LANES-1:0] hi_live_l3;
  wire [SHIFTS_W-1:0] hi_gap_l3;
  wire [ LANES_W-1:0] hi_data_l4;
  wire [HW_LANES-1:0] hi_live_l4;
  wire [SHIFTS_W-1:0] hi_gap_l4;

  hw_flt_compact_level #(
      .DISTANCE(4),
      .BIT     (2)
  ) u_level_3 (
      .level_data_in (lo_data_s1),
      .level_live_in (lo_live_s1),
      .level_gap_in  (lo_gap_s1),
      .level_data_out(hi_data_l3),
      .level_live_out(hi_live_l3),
      .level_gap_out (hi_gap_l3)
  );

  hw_flt_compact_level #(
      .DISTANCE(8),
      .BIT     (3)
  ) u_level_4 (
      .level_data_in (hi_data_l3),
      .level_live_in (hi_live_l3),
      .level_gap_in  (hi_gap_l3),
      .level_data_out(hi_data_l4),
      .level_live_out(hi_live_l4),
      .level_gap_out (hi_gap_l4)
  );

  // moves are complete, so the lane flags and shift amounts are spent
  /* verilator lint_off UNUSEDSIGNAL */
  wire level_unused = ^{hi_live_l4, hi_gap_l4};
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 2, compacted token held in a slice
  wire hi_offer;
  wire hi_valid;
  wire [PACKED_W-1:0] hi_out;
  wire [HW_SLOTS-1:0] slice_busy;

  assign hi_offer = lo_valid_s1 && !lo_kill;

  hw_flt_slice #(
      .WIDTH(PACKED_W)
  ) u_packed (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_kill  (job_kill),
      .in_valid  (hi_offer),
      .in_ready  (hi_ready),
      .in_data   ({lo_eoj_s1, lo_row_s1, lo_count_s1, hi_data_l4}),
      .in_slot   (lo_slot_s1),
      .out_valid (hi_valid),
      .out_ready (pk_ready),
      .out_data  (hi_out),
      .out_slot  (pk_slot),
      .slice_busy(slice_busy)
  );

  assign pk_valid  = hi_valid && !job_kill[pk_slot];
  assign pk_data   = hi_out[PACKED_DATA_LSB+:LANES_W];
  assign pk_count  = hi_out[PACKED_COUNT_LSB+:HW_LANE_CNT_W];
  assign pk_values = hi_out[PACKED_ROW_LSB+:HW_COUNT_W];
  assign pk_eoj    = hi_out[PACKED_EOJ_BIT];

  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign compact_busy[s] = (lo_valid_s1 && (lo_slot_s1 == s)) || slice_busy[s];
    end
  endgenerate

endmodule
