module hw_inf_symbol (
    clk,
    rst_n,
    sy_flush,
    sy_take,
    sy_entry,
    sy_bits,
    sy_end,
    sy_dist,
    sy_len,
    sy_limit,
    sy_produced,
    sy_push,
    sy_cmd,
    sy_produced_next,
    sy_err,
    sy_code,
    sy_byte,
    sy_empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = HW_CHUNK_LEN_W;
  localparam BIT_W = HW_CHUNK_LEN_W + 3;
  localparam OUT_W = HW_CHUNK_LEN_W + 1;
  localparam ENTRY_W = 20;
  localparam CMD_W = 59;

  localparam [2:0] KIND_LIT = 3'd0;
  localparam [2:0] KIND_LEN = 3'd1;
  localparam [2:0] KIND_BAD = 3'd4;
  localparam [2:0] KIND_DIST = 3'd5;

  localparam [1:0] CMD_LIT = 2'd0;
  localparam [1:0] CMD_MATCH = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire sy_flush;
  input wire sy_take;
  // the entry's length sum is used by the bit window only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ENTRY_W-1:0] sy_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [27:0] sy_bits;
  input wire [BIT_W-1:0] sy_end;
  input wire sy_dist;
  input wire [LEN_W-1:0] sy_len;
  input wire [LEN_W-1:0] sy_limit;
  input wire [OUT_W-1:0] sy_produced;
  output wire sy_push;
  output wire [CMD_W-1:0] sy_cmd;
  output wire [OUT_W-1:0] sy_produced_next;
  output wire sy_err;
  output wire [ERR_CODE_W-1:0] sy_code;
  output wire [LEN_W-1:0] sy_byte;
  output wire sy_empty;

  function [8:0] len_base;
    input [4:0] code;
    begin
      case (code)
        5'd0: len_base = 9'd3;
        5'd1: len_base = 9'd4;
        5'd2: len_base = 9'd5;
        5'd3: len_base = 9'd6;
        5'd4: len_base = 9'd7;
        5'd5: len_base = 9'd8;
        5'd6: len_base = 9'd9;
        5'd7: len_base = 9'd10;
        5'd8: len_base = 9'd11;
        5'd9: len_base = 9'd13;
        5'd10: len_base = 9'd15;
        5'd11: len_base = 9'd17;
        5'd12: len_base = 9'd19;
        5'd13: len_base = 9'd23;
        5'd14: len_base = 9'd27;
        5'd15: len_base = 9'd31;
        5'd16: len_base = 9'd35;
        5'd17: len_base = 9'd43;
        5'd18: len_base = 9'd51;
        5'd19: len_base = 9'd59;
        5'd20: len_base = 9'd67;
        5'd21: len_base = 9'd83;
        5'd22: len_base = 9'd99;
        5'd23: len_base = 9'd115;
        5'd24: len_base = 9'd131;
        5'd25: len_base = 9'd163;
        5'd26: len_base = 9'd195;
        5'd27: len_base = 9'd227;
        default: len_base = 9'd258;
      endcase
    end
  endfunction

  function [14:0] dist_base;
    input [4:0] code;
    begin
      case (code)
        5'd0: dist_base = 15'd1;
        5'd1: dist_base = 15'd2;
        5'd2: dist_base = 15'd3;
        5'd3: dist_base = 15'd4;
        5'd4: dist_base = 15'd5;
        5'd5: dist_base = 15'd7;
        5'd6: dist_base = 15'd9;
        5'd7: dist_base = 15'd13;
        5'd8: dist_base = 15'd17;
        5'd9: dist_base = 15'd25;
        5'd10: dist_base = 15'd33;
        5'd11: dist_base = 15'd49;
        5'd12: dist_base = 15'd65;
        5'd13: dist_base = 15'd97;
        5'd14: dist_base = 15'd129;
        5'd15: dist_base = 15'd193;
        5'd16: dist_base = 15'd257;
        5'd17: dist_base = 15'd385;
        5'd18: dist_base = 15'd513;
        5'd19: dist_base = 15'd769;
        5'd20: dist_base = 15'd1025;
        5'd21: dist_base = 15'd1537;
        5'd22: dist_base = 15'd2049;
        5'd23: dist_base = 15'd3073;
        5'd24: dist_base = 15'd4097;
        5'd25: dist_base = 15'd6145;
        5'd26: dist_base = 15'd8193;
        5'd27: dist_base = 15'd12289;
        5'd28: dist_base = 15'd16385;
        default: dist_base = 15'd24577;
      endcase
    end
  endfunction

  // stage 1: extra bits and values
  reg s1_valid_q;
  reg [2:0] s1_kind_q;
  reg [7:0] s1_sym_q;
  reg [3:0] s1_code_len_q;
  reg [27:0] s1_bits_q;
  reg [BIT_W-1:0] s1_end_q;
  reg s1_dist_q;
  wire [2:0] s1_len_extra = s1_sym_q[4:2] - 3'd1;
  wire [3:0] s1_extra_n = (s1_kind_q == KIND_LEN) ?
      ((s1_sym_q[4:0] < 5'd8 || s1_sym_q[4:0] == 5'd28) ? 4'd0 : {1'b0, s1_len_extra}) :
      ((s1_sym_q[4:0] < 5'd4) ? 4'd0 : s1_sym_q[4:1] - 4'd1);
  // extra bits are at most 13 wide
  /* verilator lint_off UNUSEDSIGNAL */
  wire [27:0] s1_after = s1_bits_q >> s1_code_len_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] s1_after_low = s1_after[12:0];
  wire [12:0] s1_extra = s1_after_low & (13'h1fff >> (4'd13 - s1_extra_n));
  wire [15:0] s1_value = (s1_kind_q == KIND_LEN) ? {7'd0, len_base(
      s1_sym_q[4:0]
  )} + {3'd0, s1_extra} : ((s1_kind_q == KIND_DIST) ? {1'b0, dist_base(
      s1_sym_q[4:0]
  )} + {3'd0, s1_extra} : {8'd0, s1_sym_q});

  // stage 2: checks against output so far, commands
  reg s2_valid_q;
  reg [2:0] s2_kind_q;
  reg [15:0] s2_value_q;
  reg s2_trunc_q;
  reg [BIT_W-1:0] s2_end_q;
  reg s2_dist_q;
  reg [8:0] s2_match_len_q;
  wire [BIT_W-1:0] s2_end_bits = {sy_len, 3'd0};
  wire [OUT_W-1:0] s2_match_end = sy_produced + {{(OUT_W - 9) {1'b0}}, s2_match_len_q};
  wire s2_lit = s2_valid_q && (s2_kind_q == KIND_LIT);
  wire s2_dist = s2_valid_q && (s2_kind_q == KIND_DIST);
  wire s2_far = s2_dist && ({{(OUT_W - 16) {1'b0}}, s2_value_q} > sy_produced);
  wire s2_over = (s2_lit && (sy_produced >= {1'b0, sy_limit})) ||
      (s2_dist && (s2_match_end > {1'b0, sy_limit}));
  wire s2_bad = s2_valid_q && (s2_kind_q == KIND_BAD);
  wire s2_err = s2_valid_q && (s2_trunc_q || s2_bad || s2_far || s2_over);
  // bit positions below are reported by byte
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BIT_W-1:0] s2_last_bit = s2_end_q - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_match_len_q <= 9'd0;
    end else if (sy_flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= sy_take;
      s2_valid_q <= s1_valid_q;
      if (s2_valid_q && (s2_kind_q == KIND_LEN)) begin
        s2_match_len_q <= s2_value_q[8:0];
      end
    end
  end

  always @(posedge clk) begin
    if (sy_take) begin
      s1_kind_q <= sy_entry[19:17];
      s1_sym_q <= sy_entry[7:0];
      s1_code_len_q <= sy_entry[11:8];
      s1_bits_q <= sy_bits;
      s1_end_q <= sy_end;
      s1_dist_q <= sy_dist;
    end
    if (s1_valid_q) begin
      s2_kind_q  <= s1_kind_q;
      s2_value_q <= s1_value;
      s2_trunc_q <= (s1_end_q > s2_end_bits);
      s2_end_q   <= s1_end_q;
      s2_dist_q  <= s1_dist_q;
    end
  end

  assign sy_push = (s2_lit || s2_dist) && !s2_err;
  assign sy_cmd = s2_lit ? {CMD_LIT, 9'd1, 16'd0, 24'd0, s2_value_q[7:0]} :
      {CMD_MATCH, s2_match_len_q, s2_value_q, 32'd0};
  assign sy_produced_next = s2_lit ? sy_produced + 1'b1 : s2_match_end;
  assign sy_err = s2_err;
  assign sy_code = s2_trunc_q ? ERR_INF_TRUNCATED :
      (s2_bad ? (s2_dist_q ? ERR_INF_DIST_SYMBOL : ERR_INF_LITLEN_SYMBOL) :
      (s2_far ? ERR_INF_DIST_FAR : ERR_INF_OVER_LIMIT));
  assign sy_byte = s2_trunc_q ? sy_len : s2_last_bit[BIT_W-1:3];
  assign sy_empty = !s1_valid_q && !s2_valid_q;

endmodule
