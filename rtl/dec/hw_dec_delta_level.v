module hw_dec_delta_level #(
    parameter META_W = 8,
    parameter LEVEL  = 0
) (
    clk,
    rst_n,
    tree_valid_in,
    tree_delta_in,
    tree_first_group_in,
    tree_patched_in,
    tree_base_in,
    tree_data_in,
    tree_meta_in,
    tree_valid_out,
    tree_delta_out,
    tree_first_group_out,
    tree_patched_out,
    tree_base_out,
    tree_data_out,
    tree_meta_out
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam DISTANCE = 1 << LEVEL;

  input wire clk;
  input wire rst_n;
  input wire tree_valid_in;
  input wire tree_delta_in;
  input wire tree_first_group_in;
  input wire tree_patched_in;
  input wire [HW_VALUE_W-1:0] tree_base_in;
  input wire [LANES_W-1:0] tree_data_in;
  input wire [META_W-1:0] tree_meta_in;
  output reg tree_valid_out;
  output reg tree_delta_out;
  output reg tree_first_group_out;
  output reg tree_patched_out;
  output reg [HW_VALUE_W-1:0] tree_base_out;
  output reg [LANES_W-1:0] tree_data_out;
  output reg [META_W-1:0] tree_meta_out;

  wire [LANES_W-1:0] level_sum;

  // a lane in the upper half of its block adds the last lane of the lower half
  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_add
      localparam integer SOURCE = ((i >> (LEVEL + 1)) << (LEVEL + 1)) + DISTANCE - 1;

      if (((i >> LEVEL) & 1) != 0) begin : g_sum
        wire [HW_VALUE_W-1:0] addend;

        assign addend = tree_delta_in ? tree_data_in[SOURCE*HW_VALUE_W+:HW_VALUE_W] :
            {HW_VALUE_W{1'b0}};
        assign level_sum[i*HW_VALUE_W+:HW_VALUE_W] =
            tree_data_in[i*HW_VALUE_W+:HW_VALUE_W] + addend;
      end else begin : g_pass
        assign level_sum[i*HW_VALUE_W+:HW_VALUE_W] = tree_data_in[i*HW_VALUE_W+:HW_VALUE_W];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_out <= 1'b0;
    end else begin
      tree_valid_out <= tree_valid_in;
    end
  end

  always @(posedge clk) begin
    if (tree_valid_in) begin
      tree_delta_out <= tree_delta_in;
      tree_first_group_out <= tree_first_group_in;
      tree_patched_out <= tree_patched_in;
      tree_base_out <= tree_base_in;
      tree_data_out <= level_sum;
      tree_meta_out <= tree_meta_in;
    end
  end

endmodule
