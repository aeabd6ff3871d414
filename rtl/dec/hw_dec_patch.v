module hw_dec_patch (
    clk,
    rst_n,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    look_en,
    look_half,
    look_group,
    op_patched_s1,
    patch_data_s1
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam PT_ENTRIES = 32;
  localparam LANE_W = 4;
  localparam HALVES = 2;
  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam MASK_ROWS = HALVES * RB_GROUPS;
  localparam VALUE_ROWS = HALVES * PT_ENTRIES;

  input wire clk;
  input wire rst_n;
  input wire pt_wr_valid;
  input wire pt_wr_half;
  input wire pt_wr_clear;
  input wire [HW_LANES-1:0] pt_wr_lanes;
  input wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  input wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  input wire [LANES_W-1:0] pt_wr_value;
  input wire look_en;
  input wire look_half;
  input wire [RB_GROUP_W-1:0] look_group;
  input wire op_patched_s1;
  output wire [LANES_W-1:0] patch_data_s1;

  // group masks, cleared by the first write of each patch list
  reg [  HW_LANES-1:0] mask_q [ 0:MASK_ROWS-1];
  reg [HW_VALUE_W-1:0] value_q[0:VALUE_ROWS-1];

  genvar gr;
  genvar gl;
  genvar ge;
  generate
    for (gr = 0; gr < RB_GROUPS; gr = gr + 1) begin : g_group
      wire [HW_LANES-1:0] hits;

      for (gl = 0; gl < HW_LANES; gl = gl + 1) begin : g_bit
        wire [HW_LANES-1:0] lane_hits;
        genvar gw;
        for (gw = 0; gw < HW_LANES; gw = gw + 1) begin : g_writer
          assign lane_hits[gw] = pt_wr_lanes[gw] &&
              (pt_wr_index[gw*PT_INDEX_W+:PT_INDEX_W] == {gr[RB_GROUP_W-1:0], gl[LANE_W-1:0]});
        end
        assign hits[gl] = |lane_hits;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q[gr] <= {HW_LANES{1'b0}};
          mask_q[RB_GROUPS+gr] <= {HW_LANES{1'b0}};
        end else if (pt_wr_valid) begin
          if (pt_wr_half) begin
            mask_q[RB_GROUPS+gr] <= hits | (pt_wr_clear ? {HW_LANES{1'b0}} : mask_q[RB_GROUPS+gr]);
          end else begin
            mask_q[gr] <= hits | (pt_wr_clear ? {HW_LANES{1'b0}} : mask_q[gr]);
          end
        end
      end
    end

    // shifted patches by ordinal, at most one writer lane per entry
    for (ge = 0; ge < PT_ENTRIES; ge = ge + 1) begin : g_entry
      wire [HW_LANES-1:0] picks;
      reg [HW_VALUE_W-1:0] picked;
      integer w;

      for (gl = 0; gl < HW_LANES; gl = gl + 1) begin : g_pick
        assign picks[gl] = pt_wr_lanes[gl] &&
            (pt_wr_ordinal[gl*PT_ORDINAL_W+:PT_ORDINAL_W] == ge[PT_ORDINAL_W-1:0]);
      end

      always @(*) begin
        picked = {HW_VALUE_W{1'b0}};
        for (w = 0; w < HW_LANES; w = w + 1) begin
          picked = picked | (pt_wr_value[w*HW_VALUE_W+:HW_VALUE_W] & {HW_VALUE_W{picks[w]}});
        end
      end

      always @(posedge clk) begin
        if (pt_wr_valid && |picks) begin
          value_q[{pt_wr_half, ge[PT_ORDINAL_W-1:0]}] <= picked;
        end
      end
    end
  endgenerate

  // group lookup with the buffer read
  // groups are read in order from 0, so the ordinal of a group's first patch is a running count
  wire [HW_LANES-1:0] look_mask = mask_q[{look_half, look_group}];
  wire look_first = look_group == {RB_GROUP_W{1'b0}};
  reg [PT_ORDINAL_W-1:0] next_ordinal_q;
  wire [PT_ORDINAL_W-1:0] look_base = look_first ? {PT_ORDINAL_W{1'b0}} : next_ordinal_q;
  reg [HW_LANES*PT_ORDINAL_W-1:0] look_ordinal;
  reg [PT_ORDINAL_W-1:0] look_rank;
  integer l;

  always @(*) begin
    look_rank = look_base;
    for (l = 0; l < HW_LANES; l = l + 1) begin
      look_ordinal[l*PT_ORDINAL_W+:PT_ORDINAL_W] = look_rank;
      look_rank = look_rank + {{(PT_ORDINAL_W - 1) {1'b0}}, look_mask[l]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ordinal_q <= {PT_ORDINAL_W{1'b0}};
    end else if (look_en) begin
      next_ordinal_q <= look_rank;
    end
  end

  reg look_half_s1;
  reg [HW_LANES-1:0] look_mask_s1;
  reg [HW_LANES*PT_ORDINAL_W-1:0] look_ordinal_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_mask_s1 <= {HW_LANES{1'b0}};
    end else if (look_en) begin
      look_mask_s1 <= look_mask;
    end
  end

  always @(posedge clk) begin
    if (look_en) begin
      look_half_s1 <= look_half;
      look_ordinal_s1 <= look_ordinal;
    end
  end

  // merge, one patch per lane
  generate
    for (gl = 0; gl < HW_LANES; gl = gl + 1) begin : g_merge
      wire [HW_VALUE_W-1:0] lane_patch;

      assign lane_patch = value_q[{look_half_s1, look_ordinal_s1[gl*PT_ORDINAL_W+:PT_ORDINAL_W]}];
      assign patch_data_s1[gl*HW_VALUE_W+:HW_VALUE_W] = lane_patch &
          {HW_VALUE_W{op_patched_s1 && look_mask_s1[gl]}};
    end
  endgenerate

endmodule
