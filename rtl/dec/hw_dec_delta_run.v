module hw_dec_delta_run #(
    parameter META_W = 8
) (
    clk,
    rst_n,
    run_valid_s7,
    run_delta_s7,
    run_first_group_s7,
    run_patched_s7,
    run_base_s7,
    run_data_s7,
    run_meta_s7,
    sum_valid_s8,
    sum_data_s8,
    sum_meta_s8
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam LAST_LANE = HW_LANES - 1;

  input wire clk;
  input wire rst_n;
  input wire run_valid_s7;
  input wire run_delta_s7;
  input wire run_first_group_s7;
  input wire run_patched_s7;
  input wire [HW_VALUE_W-1:0] run_base_s7;
  input wire [LANES_W-1:0] run_data_s7;
  input wire [META_W-1:0] run_meta_s7;
  output reg sum_valid_s8;
  output reg [LANES_W-1:0] sum_data_s8;
  output reg [META_W-1:0] sum_meta_s8;

  // running sum, the only one-cycle loop, which also adds a patched run's base
  reg [HW_VALUE_W-1:0] run_sum_q;
  wire [HW_VALUE_W-1:0] run_base;
  wire [LANES_W-1:0] run_data;

  assign run_base = run_delta_s7 ? (run_first_group_s7 ? {HW_VALUE_W{1'b0}} : run_sum_q) :
      run_patched_s7 ? run_base_s7 : {HW_VALUE_W{1'b0}};

  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_run
      assign run_data[i*HW_VALUE_W+:HW_VALUE_W] = run_data_s7[i*HW_VALUE_W+:HW_VALUE_W] + run_base;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sum_q <= {HW_VALUE_W{1'b0}};
      sum_valid_s8 <= 1'b0;
    end else begin
      sum_valid_s8 <= run_valid_s7;
      if (run_valid_s7 && run_delta_s7) begin
        run_sum_q <= run_data[LAST_LANE*HW_VALUE_W+:HW_VALUE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (run_valid_s7) begin
      sum_data_s8 <= run_data;
      sum_meta_s8 <= run_meta_s7;
    end
  end

endmodule
