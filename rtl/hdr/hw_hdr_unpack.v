module hw_hdr_unpack (
    clk,
    rst_n,
    job_kill,
    step_valid,
    step_slot,
    step_half,
    step_code,
    step_index,
    step_unzigzag,
    step_negate,
    step_last,
    step_data,
    wr_en,
    wr_addr,
    wr_data,
    wr_done,
    wr_half,
    unpack_valid,
    unpack_slots
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CODES = 32;
  localparam BLOCK_W = HW_DATA_W;
  localparam PAD_W = BLOCK_W + HW_VALUE_W - 1;
  localparam LANE_W = 4;
  localparam STAGES = 2;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire step_valid;
  input wire [HW_SLOT_W-1:0] step_slot;
  input wire step_half;
  input wire [4:0] step_code;
  input wire [HW_RUN_LEN_W-1:0] step_index;
  input wire step_unzigzag;
  input wire step_negate;
  input wire step_last;
  input wire [BLOCK_W-1:0] step_data;
  output wire [RB_BANKS-1:0] wr_en;
  output wire [RB_BANKS*RB_ADDR_W-1:0] wr_addr;
  output wire [RB_BANKS*HW_VALUE_W-1:0] wr_data;
  output wire wr_done;
  output wire wr_half;
  output wire [STAGES-1:0] unpack_valid;
  output wire [STAGES*HW_SLOT_W-1:0] unpack_slots;

  function integer code_bits;
    input integer code;
    begin
      if (code < 24) begin
        code_bits = code + 1;
      end else if (code < 28) begin
        code_bits = 26 + 2 * (code - 24);
      end else begin
        code_bits = 40 + 8 * (code - 28);
      end
    end
  endfunction

  // big-endian bit order, first byte on top
  wire [BLOCK_W-1:0] block;
  wire [PAD_W-1:0] block_pad = {{(HW_VALUE_W - 1) {1'b0}}, block};
  wire [HW_LANES*HW_VALUE_W-1:0] fields;

  genvar gi;
  genvar gc;
  generate
    for (gi = 0; gi < HW_BEAT_BYTES; gi = gi + 1) begin : g_swap
      assign block[BLOCK_W-1-8*gi-:8] = step_data[8*gi+:8];
    end

    // one candidate field per width code
    for (gi = 0; gi < HW_LANES; gi = gi + 1) begin : g_lane
      wire [CODES*HW_VALUE_W-1:0] candidates;
      for (gc = 0; gc < CODES; gc = gc + 1) begin : g_code
        localparam integer BITS = code_bits(gc);
        localparam integer LOW = BLOCK_W - (gi + 1) * BITS;
        localparam [HW_VALUE_W-1:0] MASK = {HW_VALUE_W{1'b1}} >> (HW_VALUE_W - BITS);
        if (LOW >= 0) begin : g_fit
          assign candidates[gc*HW_VALUE_W+:HW_VALUE_W] = block_pad[LOW+:HW_VALUE_W] & MASK;
        end else begin : g_none
          assign candidates[gc*HW_VALUE_W+:HW_VALUE_W] = {HW_VALUE_W{1'b0}};
        end
      end
      assign fields[gi*HW_VALUE_W+:HW_VALUE_W] = candidates[step_code*HW_VALUE_W+:HW_VALUE_W];
    end
  endgenerate

  // field stage
  reg field_valid_q;
  reg [HW_SLOT_W-1:0] field_slot_q;
  reg field_half_q;
  reg [HW_RUN_LEN_W-1:0] field_index_q;
  reg field_unzigzag_q;
  reg field_negate_q;
  reg field_last_q;
  reg field_wide_q;
  reg [HW_LANES*HW_VALUE_W-1:0] field_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_valid_q <= 1'b0;
    end else begin
      field_valid_q <= step_valid && !job_kill[step_slot];
    end
  end

  always @(posedge clk) begin
    if (step_valid) begin
      field_slot_q <= step_slot;
      field_half_q <= step_half;
      field_index_q <= step_index;
      field_unzigzag_q <= step_unzigzag;
      field_negate_q <= step_negate;
      field_last_q <= step_last;
      field_wide_q <= step_code >= 5'd28;
      field_q <= fields;
    end
  end

  // unzigzag or negate
  reg [HW_LANES*HW_VALUE_W-1:0] value_d;
  reg [HW_VALUE_W-1:0] lane_value;
  integer k;

  always @(*) begin
    for (k = 0; k < HW_LANES; k = k + 1) begin
      lane_value = field_q[k*HW_VALUE_W+:HW_VALUE_W];
      if (field_unzigzag_q) begin
        value_d[k*HW_VALUE_W+:HW_VALUE_W] = {1'b0, lane_value[HW_VALUE_W-1:1]} ^
            {HW_VALUE_W{lane_value[0]}};
      end else if (field_negate_q) begin
        value_d[k*HW_VALUE_W+:HW_VALUE_W] = {HW_VALUE_W{1'b0}} - lane_value;
      end else begin
        value_d[k*HW_VALUE_W+:HW_VALUE_W] = lane_value;
      end
    end
  end

  // value stage
  reg value_valid_q;
  reg [HW_SLOT_W-1:0] value_slot_q;
  reg value_half_q;
  reg [HW_RUN_LEN_W-1:0] value_index_q;
  reg value_last_q;
  reg value_wide_q;
  reg [HW_LANES*HW_VALUE_W-1:0] value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_valid_q <= 1'b0;
    end else begin
      value_valid_q <= field_valid_q && !job_kill[field_slot_q];
    end
  end

  always @(posedge clk) begin
    if (field_valid_q) begin
      value_slot_q <= field_slot_q;
      value_half_q <= field_half_q;
      value_index_q <= field_index_q;
      value_last_q <= field_last_q;
      value_wide_q <= field_wide_q;
      value_q <= value_d;
    end
  end

  // lanes to banks
  // a delta step starts at index 2 mod 16, so its last lanes land in the next group. An
  // index past 511 only comes from the padding lanes of a run's last step and is not written.
  wire value_write = value_valid_q && !job_kill[value_slot_q];

  generate
    for (gi = 0; gi < RB_BANKS; gi = gi + 1) begin : g_bank
      wire [LANE_W:0] offset = {1'b0, gi[LANE_W-1:0]} - {1'b0, value_index_q[LANE_W-1:0]};
      wire [LANE_W-1:0] lane = offset[LANE_W-1:0];
      wire [RB_GROUP_W:0] group = value_index_q[HW_RUN_LEN_W-1:LANE_W] +
          {{RB_GROUP_W{1'b0}}, offset[LANE_W]};
      wire lane_used = !value_wide_q || !lane[LANE_W-1];
      assign wr_en[gi] = value_write && lane_used && !group[RB_GROUP_W];
      assign wr_addr[gi*RB_ADDR_W+:RB_ADDR_W] = {value_half_q, group[RB_GROUP_W-1:0]};
      assign wr_data[gi*HW_VALUE_W+:HW_VALUE_W] = value_q[lane*HW_VALUE_W+:HW_VALUE_W];
    end
  endgenerate

  assign wr_done = value_write && value_last_q;
  assign wr_half = value_half_q;
  assign unpack_valid = {value_valid_q, field_valid_q};
  assign unpack_slots = {value_slot_q, field_slot_q};

endmodule
