// hsiao (72,64) secded, written by scripts/ecc_table.py
localparam HW_ECC_DATA_W = 64;
localparam HW_ECC_CHECK_W = 8;
localparam HW_ECC_WORDS = 16;

// data bits of each check bit, check bit r at [r*64 +: 64]
localparam [HW_ECC_CHECK_W*HW_ECC_DATA_W-1:0] HW_ECC_ROWS = {
  64'hf8ed348d221a4420,
  64'h7cdaaa4a91152210,
  64'h3eb65926488c9108,
  64'h1f71c711c4438884,
  64'h8f0fc0f03c207842,
  64'hc7003ff003e007c1,
  64'he300000fffe0003f,
  64'hf1000000001fffff
};
