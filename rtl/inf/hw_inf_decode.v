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
  localparam CMD_COUNT_W = 4;

  localparam [2:0] KIND_LEN = 3'd1;
  localparam [2:0] KIND_EOB = 3'd2;
  localparam [2:0] KIND_LONG = 3'd3;

  localparam [1:0] CMD_LIT = 2'd0;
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
  // the room flag samples the fifo count one cycle before a symbol is taken, and the
  // symbol's command is pushed three cycles after, so five more commands can still arrive
  localparam [CMD_COUNT_W:0] ROOM_COUNT = 5'd5;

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
  reg [15:0] dc_stored_left_q;
  reg dc_dist_mode_q;
  reg [1:0] dc_long_q;
  reg dc_room_q;
  reg [OUT_W-1:0] dc_produced_q;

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

  assign fe_word_ready = dc_running && (win_valid_q < REFILL_BELOW);

  // code tables
  reg cd_clear;
  reg cd_fixed;
  reg [8:0] cd_nlen;
  reg [8:0] cd_ndist;
  reg cd_check_start;
  reg cd_build_start;
  wire cd_check_done;
  wire cd_lit_bad;
  wire cd_dist_bad;
  wire cd_has_eob;
  wire cd_build_done;
  reg cl_clear;
  reg cl_wr_valid;
  reg cl_check_start;
  reg cl_build_start;
  wire cl_check_done;
  wire cl_bad;
  wire cl_build_done;
  wire [4:0] cl_sym;
  wire [3:0] cl_total;
  wire cl_first;
  wire [9:0] cl_have_end;
  wire cd_re = (dc_state_q == D_DEC_START) || (dc_state_q == D_DECODE);
  reg dc_long_start;
  wire [ENTRY_W-1:0] lp_entry;
  wire dc_hold;

  hw_inf_tables u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .tb_hold       (dc_hold),
      .tb_nlen       (dc_nlen_q),
      .cd_clear      (cd_clear),
      .cd_fixed      (cd_fixed),
      .cd_nlen       (cd_nlen),
      .cd_ndist      (cd_ndist),
      .cd_check_start(cd_check_start),
      .cd_check_done (cd_check_done),
      .cd_lit_bad    (cd_lit_bad),
      .cd_dist_bad   (cd_dist_bad),
      .cd_has_eob    (cd_has_eob),
      .cd_build_start(cd_build_start),
      .cd_build_done (cd_build_done),
      .cl_clear      (cl_clear),
      .cl_wr_valid   (cl_wr_valid),
      .cl_wr_index   (dc_index_q),
      .cl_check_start(cl_check_start),
      .cl_check_done (cl_check_done),
      .cl_bad        (cl_bad),
      .cl_build_start(cl_build_start),
      .cl_build_done (cl_build_done),
      .cl_step       ((dc_state_q == D_CL_DECODE) && (dc_consume != 6'd0)),
      .cl_bits       (win_q[13:0]),
      .cl_sym        (cl_sym),
      .cl_total      (cl_total),
      .cl_first      (cl_first),
      .cl_have_end   (cl_have_end),
      .lp_re         (cd_re),
      .lp_raddr      (win_next[8:0]),
      .lp_dist_mode  (dc_dist_mode_q),
      .lp_long_start (dc_long_start),
      .lp_long_ready (dc_long_q == LONG_READY),
      .lp_long_bits  (win_q[14:0]),
      .lp_entry      (lp_entry)
  );

  // symbol loop: table ram output, window shift, next address
  wire [2:0] lp_kind = lp_entry[19:17];
  wire [4:0] lp_total = lp_entry[16:12];
  wire lp_live = (dc_state_q == D_DECODE) && win_go && dc_room_q && (dc_long_q != LONG_LOOKUP);
  wire lp_take = lp_live && (lp_kind != KIND_LONG);

  // symbol stages
  wire sy_push;
  wire [CMD_W-1:0] sy_cmd;
  wire [OUT_W-1:0] sy_produced_next;
  wire sy_err;
  wire [ERR_CODE_W-1:0] sy_code;
  wire [LEN_W-1:0] sy_byte;
  wire sy_empty;

  hw_inf_symbol u_symbol (
      .clk             (clk),
      .rst_n           (rst_n),
      .sy_flush        (dc_hold),
      .sy_take         (lp_take),
      .sy_entry        (lp_entry),
      .sy_bits         (win_q[27:0]),
      .sy_end          (win_pos_end),
      .sy_dist         (dc_dist_mode_q),
      .sy_len          (dc_len_q),
      .sy_limit        (dc_limit_q),
      .sy_produced     (dc_produced_q),
      .sy_push         (sy_push),
      .sy_cmd          (sy_cmd),
      .sy_produced_next(sy_produced_next),
      .sy_err          (sy_err),
      .sy_code         (sy_code),
      .sy_byte         (sy_byte),
      .sy_empty        (sy_empty)
  );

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
        if (sy_empty && win_go) begin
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
          end else if ((cl_sym == 5'd16) && cl_first) begin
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
          if (!dc_fixed_block_q && !cd_has_eob) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_NO_EOB;
            fsm_byte = pos_byte_before;
          end else begin
            cd_check_start = 1'b1;
          end
        end else if (cd_check_done) begin
          if (cd_lit_bad) begin
            fsm_err  = 1'b1;
            fsm_code = ERR_INF_LITLEN_CODE;
            fsm_byte = pos_byte_before;
          end else if (cd_dist_bad) begin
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
        if (dc_sub_q && cd_build_done) begin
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
        if (sy_empty) begin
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

  wire dc_err = dc_running && (sy_err || fsm_err);

  assign dc_hold = dc_start || dc_abort || dc_err;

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
      dc_stored_left_q <= 16'd0;
      dc_dist_mode_q <= 1'b0;
      dc_long_q <= LONG_IDLE;
      dc_room_q <= 1'b0;
      dc_produced_q <= {OUT_W{1'b0}};
      win_valid_q <= {VALID_W{1'b0}};
      win_pos_q <= {BIT_W{1'b0}};
    end else begin
      dc_room_q <= (cmd_count <= ROOM_COUNT);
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
      end else if (dc_abort || dc_err) begin
        dc_state_q <= D_IDLE;
        dc_sub_q <= 1'b0;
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
        if ((dc_state_q == D_STORED_LEN) && (dc_consume != 6'd0)) begin
          dc_stored_left_q <= win_q[15:0];
        end
        if (fsm_stored_bytes != 3'd0) begin
          dc_stored_left_q <= dc_stored_left_q - {13'd0, fsm_stored_bytes};
          dc_produced_q <= stored_end;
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

        if (sy_push) begin
          dc_produced_q <= sy_produced_next;
        end
      end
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

  // command register
  reg cmd_valid_q;
  reg [CMD_W-1:0] cmd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= dc_running && !dc_hold && (sy_push || fsm_push);
    end
  end

  always @(posedge clk) begin
    if (sy_push || fsm_push) begin
      cmd_data_q <= sy_push ? sy_cmd : fsm_cmd;
    end
  end

  assign cmd_valid = cmd_valid_q;
  assign cmd_data  = cmd_data_q;

  // error report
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
        dc_err_code_q <= sy_err ? sy_code : fsm_code;
        dc_err_byte_q <= sy_err ? sy_byte : fsm_byte;
      end
    end
  end

  assign dc_err_valid = dc_err_valid_q;
  assign dc_err_code  = dc_err_code_q;
  assign dc_err_byte  = dc_err_byte_q;

endmodule
