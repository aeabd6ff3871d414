module hw_dec_delta #(
    parameter META_W = 8
) (
    clk,
    rst_n,
    lane_valid_s3,
    lane_delta_s3,
    lane_first_group_s3,
    lane_patched_s3,
    lane_base_s3,
    lane_data_s3,
    lane_meta_s3,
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

  input wire clk;
  input wire rst_n;
  input wire lane_valid_s3;
  input wire lane_delta_s3;
  input wire lane_first_group_s3;
  input wire lane_patched_s3;
  input wire [HW_VALUE_W-1:0] lane_base_s3;
  input wire [LANES_W-1:0] lane_data_s3;
  input wire [META_W-1:0] lane_meta_s3;
  output wire sum_valid_s8;
  output wire [LANES_W-1:0] sum_data_s8;
  output wire [META_W-1:0] sum_meta_s8;

  // Sklansky partial-sum tree, eight adders a level, one partition a level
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

  genvar k;
  generate
    for (k = 0; k < TREE_LEVELS; k = k + 1) begin : g_level
      hw_dec_delta_level #(
          .META_W(META_W),
          .LEVEL (k)
      ) u_level (
          .clk                 (clk),
          .rst_n               (rst_n),
          .tree_valid_in       (tree_valid[k]),
          .tree_delta_in       (tree_delta[k]),
          .tree_first_group_in (tree_first_group[k]),
          .tree_patched_in     (tree_patched[k]),
          .tree_base_in        (tree_base[k]),
          .tree_data_in        (tree_data[k]),
          .tree_meta_in        (tree_meta[k]),
          .tree_valid_out      (tree_valid[k+1]),
          .tree_delta_out      (tree_delta[k+1]),
          .tree_first_group_out(tree_first_group[k+1]),
          .tree_patched_out    (tree_patched[k+1]),
          .tree_base_out       (tree_base[k+1]),
          .tree_data_out       (tree_data[k+1]),
          .tree_meta_out       (tree_meta[k+1])
      );
    end
  endgenerate

  // running sum
  hw_dec_delta_run #(
      .META_W(META_W)
  ) u_run (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_valid_s7      (tree_valid[TREE_LEVELS]),
      .run_delta_s7      (tree_delta[TREE_LEVELS]),
      .run_first_group_s7(tree_first_group[TREE_LEVELS]),
      .run_patched_s7    (tree_patched[TREE_LEVELS]),
      .run_base_s7       (tree_base[TREE_LEVELS]),
      .run_data_s7       (tree_data[TREE_LEVELS]),
      .run_meta_s7       (tree_meta[TREE_LEVELS]),
      .sum_valid_s8      (sum_valid_s8),
      .sum_data_s8       (sum_data_s8),
      .sum_meta_s8       (sum_meta_s8)
  );

endmodule
