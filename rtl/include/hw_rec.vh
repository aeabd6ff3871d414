// completion record: sixteen 32-bit words, one write beat
localparam REC_WORDS = 16;

localparam REC_W_STATUS = 0;
localparam REC_W_ERR_OFF = 1;
localparam REC_W_DEC_OFF_LO = 2;
localparam REC_W_DEC_OFF_HI = 3;
localparam REC_W_VALUES = 4;
localparam REC_W_ROWS = 5;
localparam REC_W_OUT_BYTES = 6;
localparam REC_W_BMO_BYTES = 7;
localparam REC_W_ECC_FIXED = 8;

// status word fields
localparam REC_ST_INDEX_LSB = 0;
localparam REC_ST_INDEX_W = 4;
localparam REC_ST_STATUS_LSB = 8;
localparam REC_ST_STATUS_W = 2;
localparam REC_ST_CODE_LSB = 16;
localparam REC_ST_CODE_W = 8;
localparam REC_ST_VALID_BIT = 31;

// job status
localparam STATUS_DONE = 2'd0;
localparam STATUS_ERROR = 2'd1;
localparam STATUS_ABORTED = 2'd2;
