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
    wr_ending,
    wr_ending_half,
    unpack_valid,
    unpack_slots
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 4;
  localparam LANES_W = HW_LANES * HW_VALUE_W;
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
  input wire [HW_DATA_W-1:0] step_data;
  output wire [RB_BANKS-1:0] wr_en;
  output wire [RB_BANKS*RB_ADDR_W-1:0] wr_addr;
  output wire [RB_BANKS*HW_VALUE_W-1:0] wr_data;
  output wire wr_ending;
  output wire wr_ending_half;
  output wire [STAGES-1:0] unpack_valid;
  output wire [STAGES*HW_SLOT_W-1:0] unpack_slots;

  wire [HW_LANES*HW_VALUE_W-1:0] fields;

  hw_hdr_fields #(
      .BLOCK_BYTES(HW_BEAT_BYTES)
  ) u_fields (
      .fields_block(step_data),
      .fields_code (step_code),
      .fields_value(fields)
  );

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
      value_wide_q <= field_wide_q;
      value_q <= value_d;
    end
  end

  // lanes to banks
  // a step starts at index 0 or 2 mod 8, because a delta run's first step starts at 2 and
  // steps advance by 8 or 16 lanes, so two rotate stages place every lane. A delta step's
  // last lanes land in the next group. An index past 511 only comes from the padding lanes
  // of a run's last step and is not written.
  wire value_write = value_valid_q && !job_kill[value_slot_q];
  wire [LANES_W-1:0] rotate_eight = value_index_q[3] ?
      {value_q[LANES_W-8*HW_VALUE_W-1:0], value_q[LANES_W-1-:8*HW_VALUE_W]} : value_q;
  wire [LANES_W-1:0] rotate_two = value_index_q[1] ?
      {rotate_eight[LANES_W-2*HW_VALUE_W-1:0], rotate_eight[LANES_W-1-:2*HW_VALUE_W]} :
      rotate_eight;

  genvar gi;
  generate
    for (gi = 0; gi < RB_BANKS; gi = gi + 1) begin : g_bank
      wire [LANE_W:0] offset = {1'b0, gi[LANE_W-1:0]} - {1'b0, value_index_q[LANE_W-1:0]};
      wire [LANE_W-1:0] lane = offset[LANE_W-1:0];
      wire [RB_GROUP_W:0] group = value_index_q[HW_RUN_LEN_W-1:LANE_W] +
          {{RB_GROUP_W{1'b0}}, offset[LANE_W]};
      wire lane_used = !value_wide_q || !lane[LANE_W-1];
      assign wr_en[gi] = value_write && lane_used && !group[RB_GROUP_W];
      assign wr_addr[gi*RB_ADDR_W+:RB_ADDR_W] = {value_half_q, group[RB_GROUP_W-1:0]};
      assign wr_data[gi*HW_VALUE_W+:HW_VALUE_W] = rotate_two[gi*HW_VALUE_W+:HW_VALUE_W];
    end
  endgenerate

  // the last group of a half is written in the next cycle
  assign wr_ending = field_valid_q && field_last_q && !job_kill[field_slot_q];
  assign wr_ending_half = field_half_q;
  assign unpack_valid = {value_valid_q, field_valid_q};
  assign unpack_slots = {value_slot_q, field_slot_q};

endmodule
