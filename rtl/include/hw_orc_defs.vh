// sizes shared by every unit
localparam HW_SLOTS = 4;
localparam HW_SLOT_W = 2;
localparam HW_RING_SLOTS = 16;
localparam HW_RING_W = 4;

// memory port
localparam HW_ADDR_W = 40;
localparam HW_DATA_W = 512;
localparam HW_STRB_W = 64;
localparam HW_ID_W = 4;
localparam HW_BEAT_BYTES = 64;
localparam HW_BEAT_W = 6;
localparam HW_ALIGN_ADDR_W = 34;

// register bus
localparam HW_LITE_ADDR_W = 12;
localparam HW_LITE_DATA_W = 32;

// offsets and counts
localparam HW_SOFF_W = 32;
localparam HW_DOFF_W = 40;
localparam HW_COUNT_W = 32;
localparam HW_CHUNK_LEN_W = 23;
localparam HW_CHUNK_MAX = 23'h7f_ffff;

// read streamer clients
localparam HW_CLIENTS = 10;
localparam HW_CLIENT_W = 4;
localparam HW_CLIENT_STREAM = 0;
localparam HW_CLIENT_ENGINE0 = 1;
localparam HW_CLIENT_BITMAP = 9;
localparam HW_RD_BEATS_W = 5;
localparam HW_RD_MAX_BEATS = 16;
// beats the read streamer may have selected for a client and not yet delivered
localparam HW_RD_SKID = 6;

// write ids
localparam HW_WID_OUTPUT = 4'd0;
localparam HW_WID_BITMAP = 4'd1;
localparam HW_WID_RECORD = 4'd2;

// staging producers and lines
localparam HW_ENGINES = 8;
localparam HW_PRODUCERS = 9;
localparam HW_PROD_W = 4;
localparam HW_PROD_BYPASS = 0;
localparam HW_PROD_ENGINE0 = 1;
localparam HW_LINE_W = 1024;
localparam HW_LINE_BYTES = 128;
localparam HW_LINE_BYTES_W = 8;

// decode lanes
localparam HW_LANES = 16;
localparam HW_VALUE_W = 64;
localparam HW_LANE_CNT_W = 5;
localparam HW_RUN_LEN_W = 10;
localparam HW_RUN_MAX = 512;
