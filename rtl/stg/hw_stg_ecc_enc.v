module hw_stg_ecc_enc (
    enc_data,
    enc_check
);

  // shared definitions, some of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [HW_ECC_DATA_W-1:0] enc_data;
  output wire [HW_ECC_CHECK_W-1:0] enc_check;

  genvar r;

  generate
    for (r = 0; r < HW_ECC_CHECK_W; r = r + 1) begin : g_check
      assign enc_check[r] = ^(enc_data & HW_ECC_ROWS[r*HW_ECC_DATA_W+:HW_ECC_DATA_W]);
    end
  endgenerate

endmodule
