module hw_dec_patch_pack (
    clk,
    rst_n,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    step_valid,
    step_half,
    step_clear,
    step_first,
    step_lanes,
    step_entries
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam LANE_W = 4;
  localparam WRITE_W = PT_INDEX_W + HW_VALUE_W;
  localparam LANES_W = HW_LANES * HW_VALUE_W;

  input wire clk;
  input wire rst_n;
  input wire pt_wr_valid;
  input wire pt_wr_half;
  input wire pt_wr_clear;
  input wire [HW_LANES-1:0] pt_wr_lanes;
  input wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  input wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  input wire [LANES_W-1:0] pt_wr_value;
  output reg step_valid;
  output reg step_half;
  output reg step_clear;
  output reg [PT_ORDINAL_W-1:0] step_first;
  output reg [HW_LANES-1:0] step_lanes;
  output reg [HW_LANES*WRITE_W-1:0] step_entries;

  // unpatched lanes below each written lane
  reg [HW_LANES*LANE_W-1:0] write_gap;
  reg [LANE_W-1:0] gap_count;
  reg [PT_ORDINAL_W-1:0] write_first;
  integer g;
  integer f;

  always @(*) begin
    gap_count = {LANE_W{1'b0}};
    for (g = 0; g < HW_LANES; g = g + 1) begin
      write_gap[g*LANE_W+:LANE_W] = gap_count;
      gap_count = gap_count + {{(LANE_W - 1) {1'b0}}, !pt_wr_lanes[g]};
    end
  end

  // ordinal of the lowest written lane
  always @(*) begin
    write_first = {PT_ORDINAL_W{1'b0}};
    for (f = HW_LANES - 1; f >= 0; f = f - 1) begin
      if (pt_wr_lanes[f]) begin
        write_first = pt_wr_ordinal[f*PT_ORDINAL_W+:PT_ORDINAL_W];
      end
    end
  end

  // compact the written lanes
  wire [HW_LANES*WRITE_W-1:0] write_entries;
  wire [HW_LANES-1:0] packed_valid;
  wire [HW_LANES*WRITE_W-1:0] packed_entries;

  genvar b;
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_write_entry
      assign write_entries[b*WRITE_W+:WRITE_W] = {
        pt_wr_index[b*PT_INDEX_W+:PT_INDEX_W], pt_wr_value[b*HW_VALUE_W+:HW_VALUE_W]
      };
    end
  endgenerate

  hw_dec_route #(
      .WIDTH(WRITE_W),
      .UP   (0),
      .WRAP (0)
  ) u_write_pack (
      .route_valid_in (pt_wr_lanes),
      .route_shift_in (write_gap),
      .route_data_in  (write_entries),
      .route_valid_out(packed_valid),
      .route_data_out (packed_entries)
  );

  // compacted step, written to the banks one cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_half  <= 1'b0;
      step_clear <= 1'b0;
      step_first <= {PT_ORDINAL_W{1'b0}};
      step_lanes <= {HW_LANES{1'b0}};
    end else begin
      step_valid <= pt_wr_valid;
      if (pt_wr_valid) begin
        step_half  <= pt_wr_half;
        step_clear <= pt_wr_clear;
        step_first <= write_first;
        step_lanes <= packed_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (pt_wr_valid) begin
      step_entries <= packed_entries;
    end
  end

endmodule
