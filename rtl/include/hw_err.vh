// error codes, as written to the completion record
localparam ERR_CODE_W = 8;
localparam ERR_NONE = 8'h00;

// descriptor check (hw_job)
localparam ERR_DESC_CODEC = 8'h01;
localparam ERR_DESC_CHUNK_LIMIT = 8'h02;
localparam ERR_DESC_MODE = 8'h03;
localparam ERR_DESC_OPERATOR = 8'h04;
localparam ERR_DESC_WINDOW = 8'h05;

// chunk framing (hw_chk)
localparam ERR_CHUNK_OVER_LIMIT = 8'h10;
localparam ERR_CHUNK_PAST_END = 8'h11;
localparam ERR_CHUNK_NO_INFLATE = 8'h12;

// inflate (hw_inf)
localparam ERR_INF_BLOCK_TYPE = 8'h20;
localparam ERR_INF_STORED_LEN = 8'h21;
localparam ERR_INF_SYMBOL_COUNT = 8'h22;
localparam ERR_INF_CLEN_CODE = 8'h23;
localparam ERR_INF_LITLEN_CODE = 8'h24;
localparam ERR_INF_DIST_CODE = 8'h25;
localparam ERR_INF_REPEAT_FIRST = 8'h26;
localparam ERR_INF_REPEAT_PAST = 8'h27;
localparam ERR_INF_NO_EOB = 8'h28;
localparam ERR_INF_LITLEN_SYMBOL = 8'h29;
localparam ERR_INF_DIST_SYMBOL = 8'h2a;
localparam ERR_INF_DIST_FAR = 8'h2b;
localparam ERR_INF_OVER_LIMIT = 8'h2c;
localparam ERR_INF_TRUNCATED = 8'h2d;
localparam ERR_INF_TRAILING = 8'h2e;

// staging (hw_stg)
localparam ERR_STG_ECC = 8'h30;

// run headers (hw_hdr)
localparam ERR_HDR_TRUNCATED = 8'h40;
localparam ERR_HDR_VARINT = 8'h41;
localparam ERR_HDR_PB_WIDTH = 8'h42;
localparam ERR_HDR_PB_INDEX = 8'h43;
localparam ERR_HDR_PB_FILLER = 8'h44;
localparam ERR_HDR_PB_UNBUILT = 8'h45;

// decode lanes (hw_dec)
localparam ERR_DEC_WIDTH = 8'h50;
localparam ERR_DEC_COUNT_OVER = 8'h51;
localparam ERR_DEC_COUNT_SHORT = 8'h52;

// writers and memory port (hw_job)
localparam ERR_OUT_OVERFLOW = 8'h60;
localparam ERR_BUS_READ = 8'h61;
localparam ERR_BUS_WRITE = 8'h62;

// same-cycle priority, lowest index wins
localparam ERR_SRC_JOB = 0;
localparam ERR_SRC_CHK = 1;
localparam ERR_SRC_INF = 2;
localparam ERR_SRC_STG = 3;
localparam ERR_SRC_HDR = 4;
localparam ERR_SRC_DEC = 5;
localparam ERR_SRC_FLT = 6;
localparam ERR_SOURCES = 7;
