module hw_dec_route #(
    parameter WIDTH = 64,
    parameter UP = 0,
    parameter WRAP = 0
) (
    route_valid_in,
    route_shift_in,
    route_data_in,
    route_valid_out,
    route_data_out
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 4;
  localparam ELEMENT_W = LANE_W + WIDTH;
  localparam LEVEL_W = HW_LANES * ELEMENT_W;

  // Moving down takes the low shift bit first and moving up the high one first, which
  // keeps every level free of collisions for shifts that never fall along the lanes.
  localparam BIT_1 = (UP != 0) ? 3 : 0;
  localparam BIT_2 = (UP != 0) ? 2 : 1;
  localparam BIT_3 = (UP != 0) ? 1 : 2;
  localparam BIT_4 = (UP != 0) ? 0 : 3;

  input wire [HW_LANES-1:0] route_valid_in;
  input wire [HW_LANES*LANE_W-1:0] route_shift_in;
  input wire [HW_LANES*WIDTH-1:0] route_data_in;
  output wire [HW_LANES-1:0] route_valid_out;
  output wire [HW_LANES*WIDTH-1:0] route_data_out;

  // elements carry their shift in the low bits, which nothing reads after the last level
  wire [ LEVEL_W-1:0] element_l0;
  wire [HW_LANES-1:0] valid_l1;
  wire [ LEVEL_W-1:0] element_l1;
  wire [HW_LANES-1:0] valid_l2;
  wire [ LEVEL_W-1:0] element_l2;
  wire [HW_LANES-1:0] valid_l3;
  wire [ LEVEL_W-1:0] element_l3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ LEVEL_W-1:0] element_l4;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < HW_LANES; p = p + 1) begin : g_port
      assign element_l0[p*ELEMENT_W+:ELEMENT_W] = {
        route_data_in[p*WIDTH+:WIDTH], route_shift_in[p*LANE_W+:LANE_W]
      };
      assign route_data_out[p*WIDTH+:WIDTH] = element_l4[p*ELEMENT_W+LANE_W+:WIDTH];
    end
  endgenerate

  hw_dec_route_level #(
      .WIDTH(ELEMENT_W),
      .BIT  (BIT_1),
      .UP   (UP),
      .WRAP (WRAP)
  ) u_level_1 (
      .level_valid_in   (route_valid_in),
      .level_element_in (element_l0),
      .level_valid_out  (valid_l1),
      .level_element_out(element_l1)
  );

  hw_dec_route_level #(
      .WIDTH(ELEMENT_W),
      .BIT  (BIT_2),
      .UP   (UP),
      .WRAP (WRAP)
  ) u_level_2 (
      .level_valid_in   (valid_l1),
      .level_element_in (element_l1),
      .level_valid_out  (valid_l2),
      .level_element_out(element_l2)
  );

  hw_dec_route_level #(
      .WIDTH(ELEMENT_W),
      .BIT  (BIT_3),
      .UP   (UP),
      .WRAP (WRAP)
  ) u_level_3 (
      .level_valid_in   (valid_l2),
      .level_element_in (element_l2),
      .level_valid_out  (valid_l3),
      .level_element_out(element_l3)
  );

  hw_dec_route_level #(
      .WIDTH(ELEMENT_W),
      .BIT  (BIT_4),
      .UP   (UP),
      .WRAP (WRAP)
  ) u_level_4 (
      .level_valid_in   (valid_l3),
      .level_element_in (element_l3),
      .level_valid_out  (route_valid_out),
      .level_element_out(element_l4)
  );

endmodule
