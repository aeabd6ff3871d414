module hw_dec_delta #(
    parameter META_W = 8
) (
    clk,
    rst_n,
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
    patch_data_s2,
    sum_valid_s8,
    sum_data_s8,
    sum_meta_s8
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam TREE_LEVELS = 4;
  localparam LAST_LANE = HW_LANES - 1;

  input wire clk;
  input wire rst_n;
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
  input wire [LANES_W-1:0] patch_data_s2;
  output reg sum_valid_s8;
  output reg [LANES_W-1:0] sum_data_s8;
  output reg [META_W-1:0] sum_meta_s8;

  // lane inputs
  reg lane_valid_s3;
  reg lane_delta_s3;
  reg lane_first_group_s3;
  reg lane_patched_s3;
  reg [HW_VALUE_W-1:0] lane_base_s3;
  reg [LANES_W-1:0] lane_data_s3;
  reg [META_W-1:0] lane_meta_s3;
  wire [LANES_W-1:0] lane_data_d;

  genvar i;
  genvar k;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_lane
      wire lane_active;
      wire lane_takes_value;
      wire lane_takes_step;

      assign lane_active = (op_count_s2 > i);
      assign lane_takes_value = op_repeat_s2 || (op_delta_s2 && op_first_group_s2 && (i == 0));
      assign lane_takes_step = op_delta_s2 && ((op_first_group_s2 && (i == 1)) || op_fixed_s2);

      assign lane_data_d[i*HW_VALUE_W+:HW_VALUE_W] = !lane_active ? {HW_VALUE_W{1'b0}} :
          lane_takes_value ? op_value_s2 : lane_takes_step ? op_step_s2 :
          rb_rd_data[i*HW_VALUE_W+:HW_VALUE_W] | patch_data_s2[i*HW_VALUE_W+:HW_VALUE_W];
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

  // Sklansky partial-sum tree, eight adders a level
  wire tree_valid[0:TREE_LEVELS];
  wire tree_delta[0:TREE_LEVELS];
  wire tree_first_group[0:TREE_LEVELS];
  wire tree_patched[0:TREE_LEVELS];
  wire [HW_VALUE_W-1:0] tree_base[0:TREE_LEVELS];
  wire [LANES_W-1:0] tree_data[0:TREE_LEVELS];
  wire [META_W-1:0] tree_meta[0:TREE_LEVELS];

  assign tree_valid[0] = lane_valid_s3;
  assign tree_delta[0] = lane_delta_s3;
  assign tree_first_group[0] = lane_first_group_s3;
  assign tree_patched[0] = lane_patched_s3;
  assign tree_base[0] = lane_base_s3;
  assign tree_data[0] = lane_data_s3;
  assign tree_meta[0] = lane_meta_s3;

  generate
    for (k = 0; k < TREE_LEVELS; k = k + 1) begin : g_level
      localparam DISTANCE = 1 << k;

      reg level_valid_q;
      reg level_delta_q;
      reg level_first_group_q;
      reg level_patched_q;
      reg [HW_VALUE_W-1:0] level_base_q;
      reg [LANES_W-1:0] level_data_q;
      reg [META_W-1:0] level_meta_q;
      wire [LANES_W-1:0] level_sum;

      // a lane in the upper half of its block adds the last lane of the lower half
      for (i = 0; i < HW_LANES; i = i + 1) begin : g_add
        localparam integer SOURCE = ((i >> (k + 1)) << (k + 1)) + DISTANCE - 1;

        if (((i >> k) & 1) != 0) begin : g_sum
          wire [HW_VALUE_W-1:0] addend;

          assign addend = tree_delta[k] ? tree_data[k][SOURCE*HW_VALUE_W+:HW_VALUE_W] :
              {HW_VALUE_W{1'b0}};
          assign level_sum[i*HW_VALUE_W+:HW_VALUE_W] =
              tree_data[k][i*HW_VALUE_W+:HW_VALUE_W] + addend;
        end else begin : g_pass
          assign level_sum[i*HW_VALUE_W+:HW_VALUE_W] = tree_data[k][i*HW_VALUE_W+:HW_VALUE_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_valid_q <= 1'b0;
        end else begin
          level_valid_q <= tree_valid[k];
        end
      end

      always @(posedge clk) begin
        if (tree_valid[k]) begin
          level_delta_q <= tree_delta[k];
          level_first_group_q <= tree_first_group[k];
          level_patched_q <= tree_patched[k];
          level_base_q <= tree_base[k];
          level_data_q <= level_sum;
          level_meta_q <= tree_meta[k];
        end
      end

      assign tree_valid[k+1] = level_valid_q;
      assign tree_delta[k+1] = level_delta_q;
      assign tree_first_group[k+1] = level_first_group_q;
      assign tree_patched[k+1] = level_patched_q;
      assign tree_base[k+1] = level_base_q;
      assign tree_data[k+1] = level_data_q;
      assign tree_meta[k+1] = level_meta_q;
    end
  endgenerate

  // running sum, the only one-cycle loop, which also adds a patched run's base
  reg [HW_VALUE_W-1:0] run_sum_q;
  wire [HW_VALUE_W-1:0] run_base;
  wire [LANES_W-1:0] run_data;

  assign run_base = tree_delta[TREE_LEVELS] ?
      (tree_first_group[TREE_LEVELS] ? {HW_VALUE_W{1'b0}} : run_sum_q) :
      tree_patched[TREE_LEVELS] ? tree_base[TREE_LEVELS] : {HW_VALUE_W{1'b0}};

  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_run
      assign run_data[i*HW_VALUE_W+:HW_VALUE_W] =
          tree_data[TREE_LEVELS][i*HW_VALUE_W+:HW_VALUE_W] + run_base;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sum_q <= {HW_VALUE_W{1'b0}};
      sum_valid_s8 <= 1'b0;
    end else begin
      sum_valid_s8 <= tree_valid[TREE_LEVELS];
      if (tree_valid[TREE_LEVELS] && tree_delta[TREE_LEVELS]) begin
        run_sum_q <= run_data[LAST_LANE*HW_VALUE_W+:HW_VALUE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (tree_valid[TREE_LEVELS]) begin
      sum_data_s8 <= run_data;
      sum_meta_s8 <= tree_meta[TREE_LEVELS];
    end
  end

endmodule
