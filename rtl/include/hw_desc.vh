// descriptor: sixteen 32-bit words, one 64-byte ring slot
localparam DESC_WORDS = 16;

localparam DESC_W_STREAM_LO = 0;
localparam DESC_W_CONTROL = 1;
localparam DESC_W_STREAM_LEN = 2;
localparam DESC_W_CHUNK_LIMIT = 3;
localparam DESC_W_COUNT = 4;
localparam DESC_W_OUT_CAP = 5;
localparam DESC_W_OUT_LO = 6;
localparam DESC_W_BMI_LO = 7;
localparam DESC_W_BMO_LO = 8;
localparam DESC_W_REC_LO = 9;
localparam DESC_W_ADDR_HI = 10;
localparam DESC_W_RESERVED = 11;
localparam DESC_W_BOUND_A_LO = 12;
localparam DESC_W_BOUND_A_HI = 13;
localparam DESC_W_BOUND_B_LO = 14;
localparam DESC_W_BOUND_B_HI = 15;

// control word fields
localparam DESC_CTL_STREAM_HI_LSB = 0;
localparam DESC_CTL_STREAM_HI_W = 8;
localparam DESC_CTL_CODEC_LSB = 8;
localparam DESC_CTL_CODEC_W = 2;
localparam DESC_CTL_WIDTH_LSB = 10;
localparam DESC_CTL_WIDTH_W = 2;
localparam DESC_CTL_SIGNED_BIT = 12;
localparam DESC_CTL_BMO_EN_BIT = 13;
localparam DESC_CTL_MODE_LSB = 16;
localparam DESC_CTL_MODE_W = 3;
localparam DESC_CTL_OP_A_LSB = 20;
localparam DESC_CTL_OP_B_LSB = 24;
localparam DESC_CTL_OP_W = 3;

// address high byte lanes of DESC_W_ADDR_HI
localparam DESC_HI_OUT_LSB = 0;
localparam DESC_HI_BMI_LSB = 8;
localparam DESC_HI_BMO_LSB = 16;
localparam DESC_HI_REC_LSB = 24;

// codec
localparam CODEC_NONE = 2'd0;
localparam CODEC_ZLIB = 2'd1;

// output width
localparam WIDTH_8 = 2'd0;
localparam WIDTH_16 = 2'd1;
localparam WIDTH_32 = 2'd2;
localparam WIDTH_64 = 2'd3;

// filter mode
localparam MODE_NONE = 3'd0;
localparam MODE_PRED = 3'd1;
localparam MODE_BITMAP = 3'd2;
localparam MODE_PRED_BITMAP = 3'd3;

// comparison operators
localparam OP_LT = 3'd0;
localparam OP_LE = 3'd1;
localparam OP_GT = 3'd2;
localparam OP_GE = 3'd3;
localparam OP_EQ = 3'd4;
localparam OP_NE = 3'd5;
