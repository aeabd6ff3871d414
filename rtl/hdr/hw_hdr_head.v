module hw_hdr_head (
    head_bytes,
    head_avail,
    head_signed,
    head_type,
    head_code,
    head_len,
    head_delta,
    head_width,
    head_lanes,
    head_steps,
    head_step_bytes,
    head_last_bytes,
    head_buffer,
    repeat_need,
    repeat_len,
    repeat_value,
    pb_need,
    pb_width_bad,
    pb_patch_width,
    pb_entry_code,
    pb_entry_width,
    pb_entries,
    pb_sign,
    pb_magnitude,
    base_found,
    base_long,
    base_len,
    base_value,
    slope_found,
    slope_long,
    slope_len,
    slope_negate,
    slope_value
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PARSE_BYTES = 12;
  localparam WIN_COUNT_W = 8;
  localparam STEP_BYTES_W = 7;
  localparam STEPS_W = 7;
  localparam WIDTH_W = 7;
  localparam BASE_BYTES_MAX = 8;
  localparam PB_HEAD_BYTES = 4;

  input wire [PARSE_BYTES*8-1:0] head_bytes;
  input wire [WIN_COUNT_W-1:0] head_avail;
  input wire head_signed;
  output wire [1:0] head_type;
  output wire [4:0] head_code;
  output wire [HW_RUN_LEN_W-1:0] head_len;
  output wire head_delta;
  output wire [WIDTH_W-1:0] head_width;
  output wire [4:0] head_lanes;
  output wire [STEPS_W-1:0] head_steps;
  output wire [STEP_BYTES_W-1:0] head_step_bytes;
  output wire [STEP_BYTES_W-1:0] head_last_bytes;
  output wire head_buffer;
  output wire [WIN_COUNT_W-1:0] repeat_need;
  output wire [HW_RUN_LEN_W-1:0] repeat_len;
  output wire [HW_VALUE_W-1:0] repeat_value;
  output wire [WIN_COUNT_W-1:0] pb_need;
  output wire pb_width_bad;
  output wire [WIDTH_W-1:0] pb_patch_width;
  output wire [4:0] pb_entry_code;
  output wire [WIDTH_W-1:0] pb_entry_width;
  output wire [4:0] pb_entries;
  output wire pb_sign;
  output wire [HW_VALUE_W-1:0] pb_magnitude;
  output wire base_found;
  output wire base_long;
  output wire [3:0] base_len;
  output wire [HW_VALUE_W-1:0] base_value;
  output wire slope_found;
  output wire slope_long;
  output wire [3:0] slope_len;
  output wire slope_negate;
  output wire [HW_VALUE_W-1:0] slope_value;

  function [WIDTH_W-1:0] code_width;
    input [4:0] code;
    begin
      case (code)
        5'd24:   code_width = 7'd26;
        5'd25:   code_width = 7'd28;
        5'd26:   code_width = 7'd30;
        5'd27:   code_width = 7'd32;
        5'd28:   code_width = 7'd40;
        5'd29:   code_width = 7'd48;
        5'd30:   code_width = 7'd56;
        5'd31:   code_width = 7'd64;
        default: code_width = {2'b00, code} + 7'd1;
      endcase
    end
  endfunction

  function [4:0] closest_code;
    input [WIDTH_W-1:0] bits;
    begin
      if (bits <= 7'd24) begin
        closest_code = bits[4:0] - 5'd1;
      end else if (bits <= 7'd26) begin
        closest_code = 5'd24;
      end else if (bits <= 7'd28) begin
        closest_code = 5'd25;
      end else if (bits <= 7'd30) begin
        closest_code = 5'd26;
      end else if (bits <= 7'd32) begin
        closest_code = 5'd27;
      end else if (bits <= 7'd40) begin
        closest_code = 5'd28;
      end else if (bits <= 7'd48) begin
        closest_code = 5'd29;
      end else if (bits <= 7'd56) begin
        closest_code = 5'd30;
      end else begin
        closest_code = 5'd31;
      end
    end
  endfunction

  function [HW_VALUE_W-1:0] unzigzag;
    input [HW_VALUE_W-1:0] value;
    begin
      unzigzag = {1'b0, value[HW_VALUE_W-1:1]} ^ {HW_VALUE_W{value[0]}};
    end
  endfunction

  // header fields
  wire [7:0] byte0 = head_bytes[7:0];
  wire [7:0] byte1 = head_bytes[15:8];
  assign head_type = byte0[7:6];
  assign head_code = byte0[5:1];
  assign head_len  = {byte0[0], byte1} + 10'd1;

  // short repeat
  wire [2:0] repeat_size = byte0[5:3];
  assign repeat_need = {5'd0, repeat_size} + 8'd2;
  assign repeat_len  = {7'd0, byte0[2:0]} + 10'd3;
  wire [HW_VALUE_W-1:0] repeat_be;
  wire [HW_VALUE_W-1:0] repeat_raw = repeat_be >> {~repeat_size, 3'b000};
  assign repeat_value = head_signed ? unzigzag(repeat_raw) : repeat_raw;

  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_repeat
      assign repeat_be[HW_VALUE_W-1-8*gi-:8] = head_bytes[8*(gi+1)+:8];
    end
  endgenerate

  // patched-base header and sign-magnitude base
  wire [7:0] byte2 = head_bytes[23:16];
  wire [7:0] byte3 = head_bytes[31:24];
  wire [2:0] pb_base_size = byte2[7:5];
  assign pb_patch_width = code_width(byte2[4:0]);
  wire [WIDTH_W-1:0] pb_entry_bits = pb_patch_width + {4'd0, byte3[7:5]} + 7'd1;
  assign pb_entry_code = closest_code(pb_entry_bits);
  assign pb_entry_width = code_width(pb_entry_code);
  assign pb_entries = byte3[4:0];
  assign pb_width_bad = pb_entry_bits > 7'd64;
  assign pb_need = {5'd0, pb_base_size} + 8'd5;
  wire [HW_VALUE_W-1:0] pb_be;
  wire [HW_VALUE_W-1:0] pb_raw = pb_be >> {~pb_base_size, 3'b000};
  wire [HW_VALUE_W-1:0] pb_sign_mask = {{(HW_VALUE_W - 8) {1'b0}}, 8'h80} << {pb_base_size, 3'b000};
  assign pb_sign = |(pb_raw & pb_sign_mask);
  assign pb_magnitude = pb_raw & ~pb_sign_mask;

  generate
    for (gi = 0; gi < BASE_BYTES_MAX; gi = gi + 1) begin : g_base
      assign pb_be[HW_VALUE_W-1-8*gi-:8] = head_bytes[8*(PB_HEAD_BYTES+gi)+:8];
    end
  endgenerate

  // base varint after a delta header, delta-base varint at the head
  wire [7:0] base_avail = (head_avail > 8'd2) ? head_avail - 8'd2 : 8'd0;
  wire [HW_VALUE_W-1:0] base_raw;
  wire [HW_VALUE_W-1:0] slope_raw;

  hw_hdr_varint u_base (
      .var_bytes(head_bytes[16+:80]),
      .var_avail(base_avail),
      .var_found(base_found),
      .var_long (base_long),
      .var_len  (base_len),
      .var_value(base_raw)
  );

  hw_hdr_varint u_slope (
      .var_bytes(head_bytes[0+:80]),
      .var_avail(head_avail),
      .var_found(slope_found),
      .var_long (slope_long),
      .var_len  (slope_len),
      .var_value(slope_raw)
  );

  assign base_value   = head_signed ? unzigzag(base_raw) : base_raw;
  assign slope_value  = unzigzag(slope_raw);
  assign slope_negate = slope_raw[0];

  // packed data geometry
  assign head_delta   = head_type == RUN_DELTA;
  wire [HW_RUN_LEN_W-1:0] head_values = head_delta ? head_len - 10'd2 : head_len;
  assign head_width = code_width(head_code);
  wire head_wide = head_code >= 5'd28;
  assign head_lanes = head_wide ? 5'd8 : 5'd16;
  assign head_steps = head_wide ?
      head_values[9:3] + {6'd0, |head_values[2:0]} :
      {1'b0, head_values[9:4]} + {6'd0, |head_values[3:0]};
  wire [3:0] head_rem = head_wide ? {1'b0, head_values[2:0]} : head_values[3:0];
  wire [4:0] head_last_lanes = (head_rem == 4'd0) ? head_lanes : {1'b0, head_rem};
  wire [9:0] head_last_bits = head_last_lanes * head_width;
  assign head_last_bytes = head_last_bits[9:3] + {6'd0, |head_last_bits[2:0]};
  assign head_step_bytes = head_wide ? head_width : {head_width[5:0], 1'b0};
  assign head_buffer = !head_delta || ((head_code != 5'd0) && (head_len > 10'd2));

endmodule
