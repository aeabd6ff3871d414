module hw_inf_decode (
    clk,
    rst_n,
    dc_start,
    dc_len,
    dc_limit,
    dc_abort,
    fe_word_valid,
    fe_word_ready,
    fe_word,
    fe_word_bytes,
    cmd_valid,
    cmd_data,
    cmd_count,
    dc_err_valid,
    dc_err_code,
    dc_err_byte
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = HW_CHUNK_LEN_W;
  localparam BIT_W = HW_CHUNK_LEN_W + 3;
  localparam OUT_W = HW_CHUNK_LEN_W + 1;
  localparam WIN_W = 96;
  localparam VALID_W = 7;
  localparam ENTRY_W = 20;
  localparam CMD_W = 59;
  localparam CMD_COUNT_W = 3;

  localparam [2:0] KIND_LIT = 3'd0;
  localparam [2:0] KIND_LEN = 3'd1;
  localparam [2:0] KIND_EOB = 3'd2;
  localparam [2:0] KIND_LONG = 3'd3;
  localparam [2:0] KIND_BAD = 3'd4;
  localparam [2:0] KIND_DIST = 3'd5;

  localparam [1:0] CMD_LIT = 2'd0;
  localparam [1:0] CMD_MATCH = 2'd1;
  localparam [1:0] CMD_END = 2'd2;

  // block states
  localparam [4:0] D_IDLE = 5'd0;
  localparam [4:0] D_HEAD = 5'd1;
  localparam [4:0] D_ALIGN = 5'd2;
  localparam [4:0] D_STORED_LEN = 5'd3;
  localparam [4:0] D_STORED_COPY = 5'd4;
  localparam [4:0] D_DYN_HEAD = 5'd5;
  localparam [4:0] D_CL_LENS = 5'd6;
  localparam [4:0] D_CL_CHECK = 5'd7;
  localparam [4:0] D_CL_BUILD = 5'd8;
  localparam [4:0] D_CL_DECODE = 5'd9;
  localparam [4:0] D_CL_WAIT = 5'd10;
  localparam [4:0] D_CODE_CHECK = 5'd11;
  localparam [4:0] D_BUILD = 5'd12;
  localparam [4:0] D_DEC_START = 5'd13;
  localparam [4:0] D_DECODE = 5'd14;
  localparam [4:0] D_TRAIL = 5'd15;
  localparam [4:0] D_END = 5'd16;

  localparam [1:0] LONG_IDLE = 2'd0;
  localparam [1:0] LONG_LOOKUP = 2'd1;
  localparam [1:0] LONG_READY = 2'd2;

  localparam [VALID_W-1:0] GO_BITS = 7'd32;
  localparam [VALID_W-1:0] REFILL_BELOW = 7'd65;
  localparam [CMD_COUNT_W:0] ROOM_COUNT = 4'd4;

  input wire clk;
  input wire rst_n;
  input wire dc_start;
  input wire [LEN_W-1:0] dc_len;
  input wire [LEN_W-1:0] dc_limit;
  input wire dc_abort;
  input wire fe_word_valid;
  output wire fe_word_ready;
  input wire [31:0] fe_word;
  input wire [2:0] fe_word_bytes;
  output wire cmd_valid;
  output wire [CMD_W-1:0] cmd_data;
  input wire [CMD_COUNT_W:0] cmd_count;
  output wire dc_err_valid;
  output wire [ERR_CODE_W-1:0] dc_err_code;
  output wire [LEN_W-1:0] dc_err_byte;

  function [4:0] cl_order;
    input [4:0] index;
    begin
      case (index)
        5'd0: cl_order = 5'd16;
        5'd1: cl_order = 5'd17;
        5'd2: cl_order = 5'd18;
        5'd3: cl_order = 5'd0;
        5'd4: cl_order = 5'd8;
        5'd5: cl_order = 5'd7;
        5'd6: cl_order = 5'd9;
        5'd7: cl_order = 5'd6;
        5'd8: cl_order = 5'd10;
        5'd9: cl_order = 5'd5;
        5'd10: cl_order = 5'd11;
        5'd11: cl_order = 5'd4;
        5'd12: cl_order = 5'd12;
        5'd13: cl_order = 5'd3;
        5'd14: cl_order = 5'd13;
        5'd15: cl_order = 5'd2;
        5'd16: cl_order = 5'd14;
        5'd17: cl_order = 5'd1;
        default: cl_order = 5'd15;
      endcase
    end
  endfunction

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

  reg [4:0] dc_state_q;
  reg dc_sub_q;
  reg [LEN_W-1:0] dc_len_q;
  reg [LEN_W-1:0] dc_limit_q;
  reg [LEN_W-1:0] dc_loaded_q;
  reg dc_final_q;
  reg dc_fixed_valid_q;
  reg dc_fixed_block_q;
  reg [8:0] dc_nlen_q;
  reg [5:0] dc_ndist_q;
  reg [4:0] dc_ncode_q;
  reg [4:0] dc_index_q;
  reg [8:0] dc_have_q;
  reg [3:0] dc_prev_q;
  reg [15:0] dc_stored_left_q;
  reg dc_dist_mode_q;
  reg [1:0] dc_long_q;
  reg dc_room_q;
  reg [OUT_W-1:0] dc_produced_q;
  reg [8:0] dc_match_len_q;

  // bit window
  reg [WIN_W-1:0] win_q;
  reg [VALID_W-1:0] win_valid_q;
  reg [BIT_W-1:0] win_pos_q;
  wire dc_running = (dc_state_q != D_IDLE);
  wire win_in_done = (dc_loaded_q == dc_len_q);
  wire win_go = (win_valid_q >= GO_BITS) || win_in_done;
  wire win_take = dc_running && fe_word_valid && (win_valid_q < REFILL_BELOW);
  wire [WIN_W-1:0] win_ext = win_q | (win_take ? ({64'd0, fe_word} << win_valid_q) : {WIN_W{1'b0}});
  wire [VALID_W-1:0] win_valid_ext = win_valid_q +
      (win_take ? {1'b0, fe_word_bytes, 3'd0} : {VALID_W{1'b0}});
  reg [5:0] dc_consume;
  wire [WIN_W-1:0] win_next = win_ext >> dc_consume;
  wire [VALID_W-1:0] win_valid_next = (win_valid_ext > {1'b0, dc_consume}) ?
      win_valid_ext - {1'b0, dc_consume} : {VALID_W{1'b0}};
  wire [BIT_W-1:0] win_pos_end = win_pos_q + {{(BIT_W - 6) {1'b0}}, dc_consume};
  wire [BIT_W-1:0] dc_end_bits = {dc_len_q, 3'd0};

  assign fe_word_ready = dc_running && (win_valid_q < REFILL_BELOW);

  // symbol tables
  wire [ENTRY_W-1:0] lit_entry;
  wire [ENTRY_W-1:0] dist_entry;
  wire [ENTRY_W-1:0] lit_long_entry;
  wire [ENTRY_W-1:0] dist_long_entry;
  wire lit_check_done;
  wire dist_check_done;
  wire lit_bad;
  wire dist_bad;
  wire lit_has_eob;
  wire dist_has_eob_unused;
  wire lit_build_done;
  wire dist_build_done;
  reg cd_clear;
  reg cd_fixed;
  reg [8:0] cd_nlen;
  reg [8:0] cd_ndist;
  reg cd_check_start;
  reg cd_build_start;
  wire cd_re = (dc_state_q == D_DEC_START) || (dc_state_q == D_DECODE);
  reg dc_long_start;

  // code length writes, applied one cycle after the symbol
  reg cw_valid_q;
  reg [8:0] cw_start_q;
  reg [7:0] cw_copy_q;
  reg [3:0] cw_len_q;
  wire [9:0] cw_end = {1'b0, cw_start_q} + {2'b00, cw_copy_q};
  wire [9:0] cw_lit_hi = (cw_end < {1'b0, dc_nlen_q}) ? cw_end : {1'b0, dc_nlen_q};
  wire [9:0] cw_dist_lo = (cw_start_q > dc_nlen_q) ? {1'b0, cw_start_q - dc_nlen_q} : 10'd0;
  wire [9:0] cw_dist_hi = (cw_end > {1'b0, dc_nlen_q}) ? cw_end - {1'b0, dc_nlen_q} : 10'd0;

  hw_inf_code #(
      .DIST  (0),
      .SYMS  (288),
      .ROOT  (9),
      .LONG_W(9)
  ) u_lit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_clear      (cd_clear),
      .cd_fixed      (cd_fixed),
      .cd_syms       (cd_nlen),
      .cd_wr_valid   (cw_valid_q),
      .cd_wr_lo      ({1'b0, cw_start_q}),
      .cd_wr_hi      (cw_lit_hi),
      .cd_wr_len     (cw_len_q),
      .cd_check_start(cd_check_start),
      .cd_check_done (lit_check_done),
      .cd_bad        (lit_bad),
      .cd_has_eob    (lit_has_eob),
      .cd_build_start(cd_build_start),
      .cd_build_done (lit_build_done),
      .cd_re         (cd_re),
      .cd_raddr      (win_next[8:0]),
      .cd_entry      (lit_entry),
      .cd_long_start (dc_long_start && !dc_dist_mode_q),
      .cd_long_bits  (win_q[14:0]),
      .cd_long_entry (lit_long_entry)
  );

  hw_inf_code #(
      .DIST  (1),
      .SYMS  (32),
      .ROOT  (8),
      .LONG_W(5)
  ) u_dist (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_clear      (cd_clear),
      .cd_fixed      (cd_fixed),
      .cd_syms       (cd_ndist),
      .cd_wr_valid   (cw_valid_q),
      .cd_wr_lo      (cw_dist_lo),
      .cd_wr_hi      (cw_dist_hi),
      .cd_wr_len     (cw_len_q),
      .cd_check_start(cd_check_start),
      .cd_check_done (dist_check_done),
      .cd_bad        (dist_bad),
      .cd_has_eob    (dist_has_eob_unused),
      .cd_build_start(cd_build_start),
      .cd_build_done (dist_build_done),
      .cd_re         (cd_re),
      .cd_raddr      (win_next[7:0]),
      .cd_entry      (dist_entry),
      .cd_long_start (dc_long_start && dc_dist_mode_q),
      .cd_long_bits  (win_q[14:0]),
      .cd_long_entry (dist_long_entry)
  );

  // code length code
  reg cl_clear;
  reg cl_wr_valid;
  reg cl_check_start;
  reg cl_build_start;
  wire cl_check_done;
  wire cl_bad;
  wire cl_build_done;
  wire [4:0] cl_sym;
  wire [3:0] cl_total;
  wire [6:0] cl_extra;

  hw_inf_clen u_clen (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_clear      (cl_clear),
      .cl_wr_valid   (cl_wr_valid),
      .cl_wr_index   (cl_order(dc_index_q)),
      .cl_wr_len     (win_q[2:0]),
      .cl_check_start(cl_check_start),
      .cl_check_done (cl_check_done),
      .cl_bad        (cl_bad),
      .cl_build_start(cl_build_start),
      .cl_build_done (cl_build_done),
      .cl_bits       (win_q[13:0]),
      .cl_sym        (cl_sym),
      .cl_total      (cl_total),
      .cl_extra      (cl_extra)
  );

  // symbol loop: table ram output, window shift, next address
  wire [ENTRY_W-1:0] lp_entry = (dc_long_q == LONG_READY) ?
      (dc_dist_mode_q ? dist_long_entry : lit_long_entry) :
      (dc_dist_mode_q ? dist_entry : lit_entry);
  wire [2:0] lp_kind = lp_entry[19:17];
  wire [4:0] lp_total = lp_entry[16:12];
  wire lp_live = (dc_state_q == D_DECODE) && win_go && dc_room_q && (dc_long_q != LONG_LOOKUP);
  wire lp_take = lp_live && (lp_kind != KIND_LONG);

  // symbol stage 1: extra bits and values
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

  // symbol stage 2: checks against output so far, commands
  reg s2_valid_q;
  reg [2:0] s2_kind_q;
  reg [15:0] s2_value_q;
  reg s2_trunc_q;
  reg [BIT_W-1:0] s2_end_q;
  reg s2_dist_q;
  wire [OUT_W-1:0] s2_match_end = dc_produced_q + {{(OUT_W - 9) {1'b0}}, dc_match_len_q};
  wire s2_lit = s2_valid_q && (s2_kind_q == KIND_LIT);
  wire s2_dist = s2_valid_q && (s2_kind_q == KIND_DIST);
  wire s2_far = s2_dist && ({{(OUT_W - 16) {1'b0}}, s2_value_q} > dc_produced_q);
  wire s2_over = (s2_lit && (dc_produced_q >= {1'b0, dc_limit_q})) ||
      (s2_dist && (s2_match_end > {1'b0, dc_limit_q}));
  wire s2_bad = s2_valid_q && (s2_kind_q == KIND_BAD);
  wire s2_err = s2_valid_q && (s2_trunc_q || s2_bad || s2_far || s2_over);
  wire [ERR_CODE_W-1:0] s2_code = s2_trunc_q ? ERR_INF_TRUNCATED :
      (s2_bad ? (s2_dist_q ? ERR_INF_DIST_SYMBOL : ERR_INF_LITLEN_SYMBOL) :
      (s2_far ? ERR_INF_DIST_FAR : ERR_INF_OVER_LIMIT));
  // bit positions below are reported by byte
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BIT_W-1:0] s2_last_bit = s2_end_q - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEN_W-1:0] s2_byte = s2_trunc_q ? dc_len_q : s2_last_bit[BIT_W-1:3];
  wire s2_push = (s2_lit || s2_dist) && !s2_err;
  wire dc_pipe_empty = !s1_valid_q && !s2_valid_q;

  // block state machine
  reg [4:0] dc_state_next;
  reg fsm_err;
  reg [ERR_CODE_W-1:0] fsm_code;
  reg [LEN_W-1:0] fsm_byte;
  reg fsm_push;
  reg [CMD_W-1:0] fsm_cmd;
  reg [2:0] fsm_stored_bytes;

  // bit positions below are reported by byte, and the room below the limit is under 2^23
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BIT_W-1:0] pos_last_bit = win_pos_q - 1'b1;
  wire [LEN_W-1:0] pos_byte_before = pos_last_bit[BIT_W-1:3];
  wire [8:0] dyn_nlen = 9'd257 + {4'd0, win_q[4:0]};
  wire [5:0] dyn_ndist = 6'd1 + {1'b0, win_q[9:5]};
  wire [2:0] align_bits = 3'd0 - win_pos_q[2:0];
  wire [3:0] stored_avail = win_valid_q[6:3] > 4'd4 ? 4'd4 : win_valid_q[6:3];
  wire [2:0] stored_take = (dc_stored_left_q < {12'd0, stored_avail}) ? dc_stored_left_q[2:0] :
      stored_avail[2:0];
  wire [OUT_W-1:0] stored_end = dc_produced_q + {{(OUT_W - 3) {1'b0}}, stored_take};
  wire [OUT_W-1:0] stored_room = {1'b0, dc_limit_q} - dc_produced_q;
  wire [8:0] cl_copy = (cl_sym == 5'd18) ? 9'd11 + {2'd0, cl_extra} :
      ((cl_sym[4]) ? 9'd3 + {2'd0, cl_extra} : 9'd1);
  wire [9:0] cl_have_end = {1'b0, dc_have_q} + {1'b0, cl_copy};
  wire [9:0] cl_total_syms = {1'b0, dc_nlen_q} + {4'd0, dc_ndist_q};
  wire [BIT_W-1:0] cl_last_bit = win_pos_q + {{(BIT_W - 4) {1'b0}}, cl_total} - 1'b1;
  wire [BIT_W-1:0] head_last_bit = win_pos_q + {{(BIT_W - 2) {1'b0}}, 2'd2};
  wire [BIT_W-1:0] dyn_last_bit = win_pos_q + {{(BIT_W - 4) {1'b0}}, 4'd13};
  wire [BIT_W-1:0] trail_used = win_pos_q + {{(BIT_W - 3) {1'b0}}, 3'd7};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    dc_state_next = dc_state_q;
    dc_consume = 6'd0;
    fsm_err = 1'b0;
    fsm_code = ERR_INF_TRUNCATED;
    fsm_byte = dc_len_q;
    fsm_push = 1'b0;
    fsm_cmd = {CMD_W{1'b0}};
    fsm_stored_bytes = 3'd0;
    cd_clear = 1'b0;
    cd_fixed = 1'b0;
    cd_nlen = dyn_nlen;
    cd_ndist = {3'd0, dyn_ndist};
    cd_check_start = 1'b0;
    cd_build_start = 1'b0;
    cl_clear = 1'b0;
    cl_wr_valid = 1'b0;
    cl_check_start = 1'b0;
    cl_build_start = 1'b0;
    dc_long_start = 1'b0;

    case (dc_state_q)
      D_HEAD: begin
        if (dc_pipe_empty && win_go) begin
          if (win_in_done && (win_valid_q < 7'd3)) begin
            fsm_err = 1'b1;
          end else if (win_q[2:1] == 2'd3) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_BLOCK_TYPE;
            fsm_byte = head_last_bit[BIT_W-1:3];
          end else begin
            dc_consume = 6'd3;
            if (win_q[2:1] == 2'd0) begin
              dc_state_next = D_ALIGN;
            end else if (win_q[2:1] == 2'd2) begin
              dc_state_next = D_DYN_HEAD;
            end else if (dc_fixed_valid_q) begin
              dc_state_next = D_DEC_START;
            end else begin
              cd_fixed = 1'b1;
              cd_nlen = 9'd288;
              cd_ndist = 9'd32;
              dc_state_next = D_CODE_CHECK;
            end
          end
        end
      end

      D_ALIGN: begin
        dc_consume = {3'd0, align_bits};
        dc_state_next = D_STORED_LEN;
      end

      D_STORED_LEN: begin
        if (win_go) begin
          if (win_in_done && (win_valid_q < 7'd32)) begin
            fsm_err = 1'b1;
          end else if (win_q[15:0] != ~win_q[31:16]) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_STORED_LEN;
            fsm_byte = win_pos_q[BIT_W-1:3] + {{(LEN_W - 2) {1'b0}}, 2'd3};
          end else begin
            dc_consume = 6'd32;
            if (win_q[15:0] != 16'd0) begin
              dc_state_next = D_STORED_COPY;
            end else begin
              dc_state_next = dc_final_q ? D_TRAIL : D_HEAD;
            end
          end
        end
      end

      D_STORED_COPY: begin
        if (win_go && dc_room_q) begin
          if (stored_take == 3'd0) begin
            fsm_err = 1'b1;
          end else if (stored_end > {1'b0, dc_limit_q}) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_OVER_LIMIT;
            fsm_byte = win_pos_q[BIT_W-1:3] + stored_room[LEN_W-1:0];
          end else begin
            dc_consume = {stored_take, 3'd0};
            fsm_push = 1'b1;
            fsm_stored_bytes = stored_take;
            fsm_cmd = {CMD_LIT, 6'd0, stored_take, 16'd0, win_q[31:0]};
            if (dc_stored_left_q == {13'd0, stored_take}) begin
              dc_state_next = dc_final_q ? D_TRAIL : D_HEAD;
            end
          end
        end
      end

      D_DYN_HEAD: begin
        if (win_go) begin
          if (win_in_done && (win_valid_q < 7'd14)) begin
            fsm_err = 1'b1;
          end else if ((dyn_nlen > 9'd286) || (dyn_ndist > 6'd30)) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_SYMBOL_COUNT;
            fsm_byte = dyn_last_bit[BIT_W-1:3];
          end else begin
            dc_consume = 6'd14;
            cd_clear = 1'b1;
            cl_clear = 1'b1;
            dc_state_next = D_CL_LENS;
          end
        end
      end

      D_CL_LENS: begin
        if (win_go) begin
          if (win_in_done && (win_valid_q < 7'd3)) begin
            fsm_err = 1'b1;
          end else begin
            dc_consume  = 6'd3;
            cl_wr_valid = 1'b1;
            if (dc_index_q == dc_ncode_q - 5'd1) begin
              dc_state_next = D_CL_CHECK;
            end
          end
        end
      end

      D_CL_CHECK: begin
        if (!dc_sub_q) begin
          cl_check_start = 1'b1;
        end else if (cl_check_done) begin
          if (cl_bad) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_CLEN_CODE;
            fsm_byte = pos_byte_before;
          end else begin
            cl_build_start = 1'b1;
            dc_state_next  = D_CL_BUILD;
          end
        end
      end

      D_CL_BUILD: begin
        if (dc_sub_q && cl_build_done) begin
          dc_state_next = D_CL_DECODE;
        end
      end

      D_CL_DECODE: begin
        if (win_go) begin
          if (win_in_done && ({3'd0, cl_total} > win_valid_q)) begin
            fsm_err = 1'b1;
          end else if ((cl_sym == 5'd16) && (dc_have_q == 9'd0)) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_REPEAT_FIRST;
            fsm_byte = cl_last_bit[BIT_W-1:3];
          end else if (cl_have_end > cl_total_syms) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_REPEAT_PAST;
            fsm_byte = cl_last_bit[BIT_W-1:3];
          end else begin
            dc_consume = {2'd0, cl_total};
            if (cl_have_end == cl_total_syms) begin
              dc_state_next = D_CL_WAIT;
            end
          end
        end
      end

      D_CL_WAIT: begin
        dc_state_next = D_CODE_CHECK;
      end

      D_CODE_CHECK: begin
        if (!dc_sub_q) begin
          if (!dc_fixed_block_q && !lit_has_eob) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_NO_EOB;
            fsm_byte = pos_byte_before;
          end else begin
            cd_check_start = 1'b1;
          end
        end else if (lit_check_done && dist_check_done) begin
          if (lit_bad) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_LITLEN_CODE;
            fsm_byte = pos_byte_before;
          end else if (dist_bad) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_DIST_CODE;
            fsm_byte = pos_byte_before;
          end else begin
            cd_build_start = 1'b1;
            dc_state_next  = D_BUILD;
          end
        end
      end

      D_BUILD: begin
        if (dc_sub_q && lit_build_done && dist_build_done) begin
          dc_state_next = D_DEC_START;
        end
      end

      D_DEC_START: begin
        dc_state_next = D_DECODE;
      end

      D_DECODE: begin
        dc_consume = lp_live ? {1'b0, lp_total} : 6'd0;
        dc_long_start = lp_live && (lp_kind == KIND_LONG) && (dc_long_q == LONG_IDLE);
        if (lp_take && (lp_kind == KIND_EOB)) begin
          dc_state_next = dc_final_q ? D_TRAIL : D_HEAD;
        end
      end

      D_TRAIL: begin
        if (dc_pipe_empty) begin
          if (trail_used[BIT_W-1:3] < dc_len_q) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_TRAILING;
            fsm_byte = trail_used[BIT_W-1:3];
          end else begin
            dc_state_next = D_END;
          end
        end
      end

      D_END: begin
        if (dc_room_q) begin
          fsm_push = 1'b1;
          fsm_cmd = {CMD_END, {(CMD_W - 2) {1'b0}}};
          dc_state_next = D_IDLE;
        end
      end

      default: begin
        dc_state_next = dc_state_q;
      end
    endcase
  end

  wire dc_err = dc_running && (s2_err || fsm_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_state_q <= D_IDLE;
      dc_sub_q <= 1'b0;
      dc_len_q <= {LEN_W{1'b0}};
      dc_limit_q <= {LEN_W{1'b0}};
      dc_loaded_q <= {LEN_W{1'b0}};
      dc_final_q <= 1'b0;
      dc_fixed_valid_q <= 1'b0;
      dc_fixed_block_q <= 1'b0;
      dc_nlen_q <= 9'd0;
      dc_ndist_q <= 6'd0;
      dc_ncode_q <= 5'd0;
      dc_index_q <= 5'd0;
      dc_have_q <= 9'd0;
      dc_prev_q <= 4'd0;
      dc_stored_left_q <= 16'd0;
      dc_dist_mode_q <= 1'b0;
      dc_long_q <= LONG_IDLE;
      cw_start_q <= 9'd0;
      cw_copy_q <= 8'd0;
      cw_len_q <= 4'd0;
      dc_room_q <= 1'b0;
      dc_produced_q <= {OUT_W{1'b0}};
      dc_match_len_q <= 9'd0;
      win_valid_q <= {VALID_W{1'b0}};
      win_pos_q <= {BIT_W{1'b0}};
      cw_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      dc_room_q  <= (cmd_count <= ROOM_COUNT);
      cw_valid_q <= 1'b0;
      if (dc_start) begin
        dc_state_q <= D_HEAD;
        dc_sub_q <= 1'b0;
        dc_len_q <= dc_len;
        dc_limit_q <= dc_limit;
        dc_loaded_q <= {LEN_W{1'b0}};
        dc_final_q <= 1'b0;
        dc_produced_q <= {OUT_W{1'b0}};
        dc_dist_mode_q <= 1'b0;
        dc_long_q <= LONG_IDLE;
        win_valid_q <= {VALID_W{1'b0}};
        win_pos_q <= {BIT_W{1'b0}};
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
      end else if (dc_abort || dc_err) begin
        dc_state_q <= D_IDLE;
        dc_sub_q <= 1'b0;
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
        dc_long_q <= LONG_IDLE;
        dc_dist_mode_q <= 1'b0;
      end else begin
        dc_state_q <= dc_state_next;
        dc_sub_q <= (dc_state_next == dc_state_q);

        // window
        win_valid_q <= win_valid_next;
        win_pos_q <= win_pos_end;
        if (win_take) begin
          dc_loaded_q <= dc_loaded_q + {{(LEN_W - 3) {1'b0}}, fe_word_bytes};
        end

        // block fields
        if ((dc_state_q == D_HEAD) && (dc_consume != 6'd0)) begin
          dc_final_q <= win_q[0];
          dc_fixed_block_q <= (win_q[2:1] == 2'd1);
          dc_dist_mode_q <= 1'b0;
          dc_long_q <= LONG_IDLE;
          if (win_q[2:1] == 2'd1) begin
            dc_nlen_q  <= 9'd288;
            dc_ndist_q <= 6'd32;
          end
        end
        if (cd_fixed) begin
          dc_fixed_valid_q <= 1'b0;
        end
        if ((dc_state_q == D_BUILD) && (dc_state_next == D_DEC_START)) begin
          dc_fixed_valid_q <= dc_fixed_block_q;
        end
        if (cd_clear) begin
          dc_fixed_valid_q <= 1'b0;
          dc_nlen_q <= dyn_nlen;
          dc_ndist_q <= dyn_ndist;
          dc_ncode_q <= 5'd4 + {1'b0, win_q[13:10]};
          dc_index_q <= 5'd0;
        end
        if (cl_wr_valid) begin
          dc_index_q <= dc_index_q + 5'd1;
        end
        if (cl_build_start) begin
          dc_have_q <= 9'd0;
          dc_prev_q <= 4'd0;
        end
        if ((dc_state_q == D_STORED_LEN) && (dc_consume != 6'd0)) begin
          dc_stored_left_q <= win_q[15:0];
        end
        if (fsm_stored_bytes != 3'd0) begin
          dc_stored_left_q <= dc_stored_left_q - {13'd0, fsm_stored_bytes};
          dc_produced_q <= stored_end;
        end

        // code length symbols
        if ((dc_state_q == D_CL_DECODE) && (dc_consume != 6'd0)) begin
          dc_have_q  <= cl_have_end[8:0];
          cw_valid_q <= 1'b1;
          cw_start_q <= dc_have_q;
          cw_copy_q  <= cl_copy[7:0];
          if (cl_sym[4]) begin
            cw_len_q  <= (cl_sym == 5'd16) ? dc_prev_q : 4'd0;
            dc_prev_q <= (cl_sym == 5'd16) ? dc_prev_q : 4'd0;
          end else begin
            cw_len_q  <= cl_sym[3:0];
            dc_prev_q <= cl_sym[3:0];
          end
        end

        // loop modes
        if (dc_long_start) begin
          dc_long_q <= LONG_LOOKUP;
        end else if (dc_long_q == LONG_LOOKUP) begin
          dc_long_q <= LONG_READY;
        end else if (lp_take) begin
          dc_long_q <= LONG_IDLE;
        end
        if (lp_take) begin
          dc_dist_mode_q <= !dc_dist_mode_q && (lp_kind == KIND_LEN);
        end

        // symbol stages
        s1_valid_q <= lp_take;
        s2_valid_q <= s1_valid_q;
        if (s2_valid_q && (s2_kind_q == KIND_LEN)) begin
          dc_match_len_q <= s2_value_q[8:0];
        end
        if (s2_push) begin
          dc_produced_q <= s2_lit ? dc_produced_q + 1'b1 : s2_match_end;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (lp_take) begin
      s1_kind_q <= lp_kind;
      s1_sym_q <= lp_entry[7:0];
      s1_code_len_q <= lp_entry[11:8];
      s1_bits_q <= win_q[27:0];
      s1_end_q <= win_pos_end;
      s1_dist_q <= dc_dist_mode_q;
    end
    if (s1_valid_q) begin
      s2_kind_q  <= s1_kind_q;
      s2_value_q <= s1_value;
      s2_trunc_q <= (s1_end_q > dc_end_bits);
      s2_end_q   <= s1_end_q;
      s2_dist_q  <= s1_dist_q;
    end
  end

  // bits above the valid count must read as zero, so the window is cleared per chunk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= {WIN_W{1'b0}};
    end else if (dc_start) begin
      win_q <= {WIN_W{1'b0}};
    end else if (!dc_abort && !dc_err) begin
      win_q <= win_next;
    end
  end

  // commands and errors
  assign cmd_valid = dc_running && !dc_err && !dc_abort && (s2_push || fsm_push);
  assign cmd_data = s2_push ? (s2_lit ? {CMD_LIT, 9'd1, 16'd0, 24'd0, s2_value_q[7:0]} :
      {CMD_MATCH, dc_match_len_q, s2_value_q, 32'd0}) : fsm_cmd;

  reg dc_err_valid_q;
  reg [ERR_CODE_W-1:0] dc_err_code_q;
  reg [LEN_W-1:0] dc_err_byte_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_err_valid_q <= 1'b0;
      dc_err_code_q  <= ERR_NONE;
      dc_err_byte_q  <= {LEN_W{1'b0}};
    end else begin
      dc_err_valid_q <= dc_err && !dc_abort && !dc_start;
      if (dc_err) begin
        dc_err_code_q <= s2_err ? s2_code : fsm_code;
        dc_err_byte_q <= s2_err ? s2_byte : fsm_byte;
      end
    end
  end

  assign dc_err_valid = dc_err_valid_q;
  assign dc_err_code  = dc_err_code_q;
  assign dc_err_byte  = dc_err_byte_q;

endmodule
