module hw_hdr_varint (
    var_bytes,
    var_avail,
    var_found,
    var_long,
    var_len,
    var_value
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VAR_MAX = 10;
  localparam VAR_BITS = VAR_MAX * 7;

  input wire [VAR_MAX*8-1:0] var_bytes;
  input wire [7:0] var_avail;
  output wire var_found;
  output wire var_long;
  output reg [3:0] var_len;
  output wire [HW_VALUE_W-1:0] var_value;

  reg [VAR_MAX-1:0] present;
  reg [VAR_MAX-1:0] last;
  reg [VAR_MAX-1:0] keep;
  // bits above bit 63 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VAR_BITS-1:0] groups;
  /* verilator lint_on UNUSEDSIGNAL */
  reg seen;
  integer k;

  // first byte without continuation
  always @(*) begin
    seen = 1'b0;
    var_len = 4'd0;
    for (k = 0; k < VAR_MAX; k = k + 1) begin
      present[k] = var_avail > k[7:0];
      last[k] = present[k] && !var_bytes[8*k+7];
      keep[k] = !seen;
      if (last[k] && !seen) begin
        var_len = k[3:0] + 4'd1;
      end
      seen = seen || last[k];
    end
  end

  // little-endian seven-bit groups
  always @(*) begin
    for (k = 0; k < VAR_MAX; k = k + 1) begin
      groups[7*k+:7] = keep[k] ? var_bytes[8*k+:7] : 7'd0;
    end
  end

  assign var_found = |last;
  assign var_long  = &present && !var_found;
  assign var_value = groups[HW_VALUE_W-1:0];

endmodule
