// rlev2 run types, as encoded in the two top header bits
localparam RUN_SHORT_REPEAT = 2'd0;
localparam RUN_DIRECT = 2'd1;
localparam RUN_PATCHED = 2'd2;
localparam RUN_DELTA = 2'd3;

// run buffer geometry
localparam RB_BANKS = 16;
localparam RB_DEPTH = 64;
localparam RB_ADDR_W = 6;
localparam RB_GROUPS = 32;
localparam RB_GROUP_W = 5;
