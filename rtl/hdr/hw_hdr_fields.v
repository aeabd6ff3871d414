module hw_hdr_fields #(
    parameter BLOCK_BYTES = 64
) (
    fields_block,
    fields_code,
    fields_value
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CODES = 32;
  localparam CODE_W = 5;
  localparam BLOCK_W = BLOCK_BYTES * 8;

  input wire [BLOCK_W-1:0] fields_block;
  input wire [CODE_W-1:0] fields_code;
  output wire [HW_LANES*HW_VALUE_W-1:0] fields_value;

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
  wire [BLOCK_W+HW_VALUE_W-2:0] block_pad = {{(HW_VALUE_W - 1) {1'b0}}, block};

  genvar gi;
  genvar gc;
  generate
    for (gi = 0; gi < BLOCK_BYTES; gi = gi + 1) begin : g_swap
      assign block[BLOCK_W-1-8*gi-:8] = fields_block[8*gi+:8];
    end

    // one candidate field per code, zero where the field runs past the block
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
      assign fields_value[gi*HW_VALUE_W+:HW_VALUE_W] =
          candidates[fields_code*HW_VALUE_W+:HW_VALUE_W];
    end
  endgenerate

endmodule
