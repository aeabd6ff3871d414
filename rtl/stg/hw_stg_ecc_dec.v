module hw_stg_ecc_dec (
    clk,
    dec_load_r2,
    dec_data_r2,
    dec_check_r2,
    dec_load_r3,
    dec_data_r4,
    dec_fixed_r4,
    dec_double_r4
);

  // shared definitions, some of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire dec_load_r2;
  input wire [HW_ECC_DATA_W-1:0] dec_data_r2;
  input wire [HW_ECC_CHECK_W-1:0] dec_check_r2;
  input wire dec_load_r3;
  output reg [HW_ECC_DATA_W-1:0] dec_data_r4;
  output reg dec_fixed_r4;
  output reg dec_double_r4;

  localparam HALF_W = HW_ECC_CHECK_W / 2;
  localparam HALF_CODES = 1 << HALF_W;

  wire [HW_ECC_CHECK_W-1:0] dec_recheck_r2;
  reg  [ HW_ECC_DATA_W-1:0] dec_data_r3;
  reg  [HW_ECC_CHECK_W-1:0] dec_syndrome_r3;
  wire [ HW_ECC_DATA_W-1:0] dec_flip_r3;
  wire [HW_ECC_CHECK_W-1:0] dec_check_hit_r3;
  wire [    HALF_CODES-1:0] dec_low_hit_r3;
  wire [    HALF_CODES-1:0] dec_high_hit_r3;
  wire                      dec_error_r3;
  wire                      dec_single_r3;

  genvar i;
  genvar r;
  genvar k;

  // syndrome
  hw_stg_ecc_enc u_recheck (
      .enc_data (dec_data_r2),
      .enc_check(dec_recheck_r2)
  );

  always @(posedge clk) begin
    if (dec_load_r2) begin
      dec_data_r3     <= dec_data_r2;
      dec_syndrome_r3 <= dec_recheck_r2 ^ dec_check_r2;
    end
  end

  // syndrome halves decoded once, so that each column match is a single and
  generate
    for (k = 0; k < HALF_CODES; k = k + 1) begin : g_half
      localparam [HALF_W-1:0] CODE = k;

      assign dec_low_hit_r3[k]  = (dec_syndrome_r3[HALF_W-1:0] == CODE);
      assign dec_high_hit_r3[k] = (dec_syndrome_r3[HW_ECC_CHECK_W-1:HALF_W] == CODE);
    end
  endgenerate

  // column match per data and check bit
  generate
    for (i = 0; i < HW_ECC_DATA_W; i = i + 1) begin : g_data
      wire [HW_ECC_CHECK_W-1:0] column;

      for (r = 0; r < HW_ECC_CHECK_W; r = r + 1) begin : g_row
        assign column[r] = HW_ECC_ROWS[r*HW_ECC_DATA_W+i];
      end

      assign dec_flip_r3[i] = dec_low_hit_r3[column[HALF_W-1:0]] &&
          dec_high_hit_r3[column[HW_ECC_CHECK_W-1:HALF_W]];
    end
    for (r = 0; r < HW_ECC_CHECK_W; r = r + 1) begin : g_check
      localparam [HW_ECC_CHECK_W-1:0] UNIT = 1 << r;

      assign dec_check_hit_r3[r] = dec_low_hit_r3[UNIT[HALF_W-1:0]] &&
          dec_high_hit_r3[UNIT[HW_ECC_CHECK_W-1:HALF_W]];
    end
  endgenerate

  // an odd syndrome that matches no column is a triple or worse and is treated as double
  assign dec_error_r3  = (dec_syndrome_r3 != {HW_ECC_CHECK_W{1'b0}});
  assign dec_single_r3 = (|dec_flip_r3) || (|dec_check_hit_r3);

  always @(posedge clk) begin
    if (dec_load_r3) begin
      dec_data_r4   <= dec_data_r3 ^ dec_flip_r3;
      dec_fixed_r4  <= dec_single_r3;
      dec_double_r4 <= dec_error_r3 && !dec_single_r3;
    end
  end

endmodule
