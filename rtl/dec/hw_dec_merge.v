module hw_dec_merge #(
    parameter META_W = 8
) (
    clk,
    rst_n,
    patch_valid_s2,
    patch_shift_s2,
    patch_entries_s2,
    op_valid_s2,
    op_repeat_s2,
    op_delta_s2,
    op_patched_s2,
    op_fixed_s2,
    op_first_group_s2,
    op_count_s2,
    op_value_s2,
    op_step_s2,
    op_meta_s2,
    rb_rd_data,
    lane_valid_s3,
    lane_delta_s3,
    lane_first_group_s3,
    lane_patched_s3,
    lane_base_s3,
    lane_data_s3,
    lane_meta_s3
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 4;
  localparam ENTRY_W = LANE_W + HW_VALUE_W;
  localparam LANES_W = HW_LANES * HW_VALUE_W;

  input wire clk;
  input wire rst_n;
  input wire [HW_LANES-1:0] patch_valid_s2;
  input wire [LANE_W-1:0] patch_shift_s2;
  input wire [HW_LANES*ENTRY_W-1:0] patch_entries_s2;
  input wire op_valid_s2;
  input wire op_repeat_s2;
  input wire op_delta_s2;
  input wire op_patched_s2;
  input wire op_fixed_s2;
  input wire op_first_group_s2;
  input wire [HW_LANE_CNT_W-1:0] op_count_s2;
  input wire [HW_VALUE_W-1:0] op_value_s2;
  input wire [HW_VALUE_W-1:0] op_step_s2;
  input wire [META_W-1:0] op_meta_s2;
  input wire [LANES_W-1:0] rb_rd_data;
  output reg lane_valid_s3;
  output reg lane_delta_s3;
  output reg lane_first_group_s3;
  output reg lane_patched_s3;
  output reg [HW_VALUE_W-1:0] lane_base_s3;
  output reg [LANES_W-1:0] lane_data_s3;
  output reg [META_W-1:0] lane_meta_s3;

  // turn the window to start at bank 0, then spread each patch up onto its lane
  wire [HW_LANES-1:0] window_valid;
  wire [HW_LANES*ENTRY_W-1:0] window_entries;
  wire [LANES_W-1:0] window_data;
  wire [HW_LANES*LANE_W-1:0] window_rise;
  wire [HW_LANES-1:0] spread_valid;
  wire [LANES_W-1:0] spread_data;

  hw_dec_route #(
      .WIDTH(ENTRY_W),
      .UP   (0),
      .WRAP (1)
  ) u_window (
      .route_valid_in (patch_valid_s2),
      .route_shift_in ({HW_LANES{patch_shift_s2}}),
      .route_data_in  (patch_entries_s2),
      .route_valid_out(window_valid),
      .route_data_out (window_entries)
  );

  genvar b;
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_rise
      assign window_data[b*HW_VALUE_W+:HW_VALUE_W] = window_entries[b*ENTRY_W+LANE_W+:HW_VALUE_W];
      assign window_rise[b*LANE_W+:LANE_W] = window_entries[b*ENTRY_W+:LANE_W] - b[LANE_W-1:0];
    end
  endgenerate

  hw_dec_route #(
      .WIDTH(HW_VALUE_W),
      .UP   (1),
      .WRAP (0)
  ) u_spread (
      .route_valid_in (window_valid),
      .route_shift_in (window_rise),
      .route_data_in  (window_data),
      .route_valid_out(spread_valid),
      .route_data_out (spread_data)
  );

  // merge, one patch per lane, then pick each lane's input
  wire [LANES_W-1:0] patch_data;
  wire [LANES_W-1:0] lane_data_d;

  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_lane
      wire lane_active;
      wire lane_takes_value;
      wire lane_takes_step;

      assign patch_data[i*HW_VALUE_W+:HW_VALUE_W] = spread_data[i*HW_VALUE_W+:HW_VALUE_W] &
          {HW_VALUE_W{op_patched_s2 && spread_valid[i]}};

      assign lane_active = (op_count_s2 > i);
      assign lane_takes_value = op_repeat_s2 || (op_delta_s2 && op_first_group_s2 && (i == 0));
      assign lane_takes_step = op_delta_s2 && ((op_first_group_s2 && (i == 1)) || op_fixed_s2);

      assign lane_data_d[i*HW_VALUE_W+:HW_VALUE_W] = !lane_active ? {HW_VALUE_W{1'b0}} :
          lane_takes_value ? op_value_s2 : lane_takes_step ? op_step_s2 :
          rb_rd_data[i*HW_VALUE_W+:HW_VALUE_W] | patch_data[i*HW_VALUE_W+:HW_VALUE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s3 <= 1'b0;
    end else begin
      lane_valid_s3 <= op_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s2) begin
      lane_delta_s3 <= op_delta_s2;
      lane_first_group_s3 <= op_first_group_s2;
      lane_patched_s3 <= op_patched_s2;
      lane_base_s3 <= op_value_s2;
      lane_data_s3 <= lane_data_d;
      lane_meta_s3 <= op_meta_s2;
    end
  end

endmodule
