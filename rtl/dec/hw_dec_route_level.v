module hw_dec_route_level #(
    parameter WIDTH = 68,
    parameter BIT = 0,
    parameter UP = 0,
    parameter WRAP = 0
) (
    level_valid_in,
    level_element_in,
    level_valid_out,
    level_element_out
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DISTANCE = 1 << BIT;
  localparam LEVEL_W = HW_LANES * WIDTH;

  input wire [HW_LANES-1:0] level_valid_in;
  input wire [LEVEL_W-1:0] level_element_in;
  output wire [HW_LANES-1:0] level_valid_out;
  output wire [LEVEL_W-1:0] level_element_out;

  // the shift of an element is in its low bits
  wire [HW_LANES-1:0] move;

  genvar p;
  generate
    for (p = 0; p < HW_LANES; p = p + 1) begin : g_move
      assign move[p] = level_valid_in[p] && level_element_in[p*WIDTH+BIT];
    end

    for (p = 0; p < HW_LANES; p = p + 1) begin : g_lane
      localparam integer SOURCE = (UP != 0) ? (p - DISTANCE) : (p + DISTANCE);
      localparam integer WRAPPED = (SOURCE + HW_LANES) % HW_LANES;

      wire stay = level_valid_in[p] && !move[p];

      if ((WRAP != 0) || ((SOURCE >= 0) && (SOURCE < HW_LANES))) begin : g_pair
        assign level_valid_out[p] = move[WRAPPED] || stay;
        assign level_element_out[p*WIDTH+:WIDTH] = move[WRAPPED] ?
            level_element_in[WRAPPED*WIDTH+:WIDTH] : level_element_in[p*WIDTH+:WIDTH];
      end else begin : g_edge
        assign level_valid_out[p] = stay;
        assign level_element_out[p*WIDTH+:WIDTH] = level_element_in[p*WIDTH+:WIDTH];
      end
    end
  endgenerate

endmodule
