module hw_flt_compact_level #(
    parameter DISTANCE = 1,
    parameter BIT = 0
) (
    level_data_in,
    level_live_in,
    level_gap_in,
    level_data_out,
    level_live_out,
    level_gap_out
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam LANE_W = 4;
  localparam SHIFTS_W = HW_LANES * LANE_W;

  input wire [LANES_W-1:0] level_data_in;
  input wire [HW_LANES-1:0] level_live_in;
  input wire [SHIFTS_W-1:0] level_gap_in;
  output wire [LANES_W-1:0] level_data_out;
  output wire [HW_LANES-1:0] level_live_out;
  output wire [SHIFTS_W-1:0] level_gap_out;

  genvar p;
  generate
    for (p = 0; p < HW_LANES; p = p + 1) begin : g_lane
      wire stay = level_live_in[p] && !level_gap_in[p*LANE_W+BIT];

      if (p + DISTANCE < HW_LANES) begin : g_mover
        wire arrive = level_live_in[p+DISTANCE] && level_gap_in[(p+DISTANCE)*LANE_W+BIT];

        assign level_live_out[p] = arrive || stay;
        assign level_data_out[p*HW_VALUE_W+:HW_VALUE_W] = arrive ?
            level_data_in[(p+DISTANCE)*HW_VALUE_W+:HW_VALUE_W] :
            level_data_in[p*HW_VALUE_W+:HW_VALUE_W];
        assign level_gap_out[p*LANE_W+:LANE_W] = arrive ?
            level_gap_in[(p+DISTANCE)*LANE_W+:LANE_W] : level_gap_in[p*LANE_W+:LANE_W];
      end else begin : g_edge
        assign level_live_out[p] = stay;
        assign level_data_out[p*HW_VALUE_W+:HW_VALUE_W] = level_data_in[p*HW_VALUE_W+:HW_VALUE_W];
        assign level_gap_out[p*LANE_W+:LANE_W] = level_gap_in[p*LANE_W+:LANE_W];
      end
    end
  endgenerate

endmodule
