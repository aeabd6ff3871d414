// register map, byte offsets on the AXI4-Lite port
localparam REG_ID = 12'h000;
localparam REG_VERSION = 12'h004;
localparam REG_CAP = 12'h008;
localparam REG_CTRL = 12'h00c;
localparam REG_STATUS = 12'h010;
localparam REG_RING_TAIL = 12'h014;
localparam REG_RING_HEAD = 12'h018;
localparam REG_RING_DONE = 12'h01c;
localparam REG_ABORT = 12'h020;
localparam REG_IRQ_STATUS = 12'h024;
localparam REG_IRQ_ENABLE = 12'h028;
localparam REG_GLOBAL_ERR = 12'h02c;
localparam REG_ECC_COUNT = 12'h030;
localparam REG_ABORT_INFO = 12'h034;

// ring window, slot i word j at REG_RING_BASE + 64 * i + 4 * j
localparam REG_RING_BASE = 12'h400;
localparam REG_RING_LIMIT = 12'h7ff;

localparam REG_ID_VALUE = 32'h4857_4f52;
localparam REG_VERSION_VALUE = 32'h0001_0000;

// CAP fields
localparam CAP_INF_BIT = 0;
localparam CAP_FLT_BIT = 1;
localparam CAP_SLOTS_LSB = 8;
localparam CAP_ENGINES_LSB = 12;
localparam CAP_RING_LSB = 16;

// CTRL and STATUS fields
localparam CTRL_ENABLE_BIT = 0;
localparam STATUS_IDLE_BIT = 0;
localparam STATUS_ABORTING_BIT = 1;
localparam STATUS_BUSY_LSB = 4;

// ABORT fields
localparam ABORT_INDEX_LSB = 0;
localparam ABORT_ALL_BIT = 31;

// IRQ_STATUS and IRQ_ENABLE bits
localparam IRQ_RECORD_BIT = 0;
localparam IRQ_JOB_ERROR_BIT = 1;
localparam IRQ_ABORT_IGNORED_BIT = 2;
localparam IRQ_GLOBAL_ERR_BIT = 3;
localparam IRQ_IDLE_BIT = 4;
localparam IRQ_ECC_BIT = 5;
localparam IRQ_BITS = 6;

// GLOBAL_ERR fields
localparam GERR_VALID_BIT = 0;
localparam GERR_INDEX_LSB = 4;

// ABORT_INFO fields
localparam AINFO_VALID_BIT = 0;
localparam AINFO_INDEX_LSB = 4;
