module hw_chk_walk #(
    parameter INF_ENABLE = 1
) (
    clk,
    rst_n,
    js_valid,
    js_ready,
    js_slot,
    job_stream_addr,
    job_stream_len,
    job_zlib,
    job_chunk_limit,
    job_kill,
    walk_slot,
    walk_busy,
    rq_start,
    rq_base,
    rq_total,
    rq_stop,
    rq_flush,
    rq_discard,
    rq_redirect,
    rq_redirect_beat,
    rq_horizon,
    rq_idle,
    bt_valid,
    bt_pop,
    bt_data,
    bt_tag,
    fr_valid,
    fr_shift,
    fr_fill,
    fr_end,
    fr_last,
    fr_lines,
    pk_close,
    pk_rot_busy,
    pk_credit_ok,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    tk_valid,
    tk_ready,
    tk_engine,
    tk_slot,
    tk_addr,
    tk_len,
    tk_limit,
    tk_hdr_off,
    inf_idle,
    chk_err_valid,
    chk_err_slot,
    chk_err_code,
    chk_err_soff
);

  // shared definitions, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHK_OFF_W = HW_SOFF_W + 1;
  localparam CHK_TAG_W = CHK_OFF_W - HW_BEAT_W;
  localparam LINE_FILL_W = 7;
  localparam CHK_HDR_BYTES = 3;
  localparam INFLATE_BUILT = (INF_ENABLE != 0);
  localparam [CHK_TAG_W:0] READ_AHEAD = 32;
  localparam [CHK_TAG_W:0] READ_AHEAD_STORED = 128;

  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_SETUP = 4'd1;
  localparam [3:0] W_SIZE = 4'd2;
  localparam [3:0] W_OPEN = 4'd3;
  localparam [3:0] W_HEAD = 4'd4;
  localparam [3:0] W_ROOM = 4'd5;
  localparam [3:0] W_GATHER = 4'd6;
  localparam [3:0] W_DECODE = 4'd7;
  localparam [3:0] W_CHECK = 4'd8;
  localparam [3:0] W_BODY = 4'd9;
  localparam [3:0] W_EOJ = 4'd10;
  localparam [3:0] W_DRAIN = 4'd11;
  localparam [3:0] W_ERROR = 4'd12;
  localparam [3:0] W_KILL = 4'd13;

  input wire clk;
  input wire rst_n;
  input wire js_valid;
  output wire js_ready;
  input wire [HW_SLOT_W-1:0] js_slot;
  input wire [HW_SLOTS*HW_ADDR_W-1:0] job_stream_addr;
  input wire [HW_SLOTS*HW_SOFF_W-1:0] job_stream_len;
  input wire [HW_SLOTS-1:0] job_zlib;
  input wire [HW_SLOTS*HW_CHUNK_LEN_W-1:0] job_chunk_limit;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOT_W-1:0] walk_slot;
  output wire [HW_SLOTS-1:0] walk_busy;
  output wire rq_start;
  output wire [HW_ALIGN_ADDR_W-1:0] rq_base;
  output wire [CHK_TAG_W-1:0] rq_total;
  output wire rq_stop;
  output wire rq_flush;
  output wire rq_discard;
  output wire rq_redirect;
  output wire [CHK_TAG_W-1:0] rq_redirect_beat;
  output wire [CHK_TAG_W:0] rq_horizon;
  input wire rq_idle;
  input wire bt_valid;
  output wire bt_pop;
  input wire [HW_DATA_W-1:0] bt_data;
  input wire [CHK_TAG_W-1:0] bt_tag;
  output wire fr_valid;
  output wire [HW_BEAT_W-1:0] fr_shift;
  output wire [LINE_FILL_W-1:0] fr_fill;
  output wire [LINE_FILL_W:0] fr_end;
  output wire fr_last;
  output wire [1:0] fr_lines;
  output wire pk_close;
  input wire pk_rot_busy;
  input wire pk_credit_ok;
  output wire oq_valid;
  input wire oq_ready;
  output wire [HW_SLOT_W-1:0] oq_slot;
  output wire [HW_PROD_W-1:0] oq_producer;
  output wire oq_eoj;
  output wire [HW_SOFF_W-1:0] oq_hdr_off;
  output wire tk_valid;
  input wire tk_ready;
  output wire [2:0] tk_engine;
  output wire [HW_SLOT_W-1:0] tk_slot;
  output wire [HW_ADDR_W-1:0] tk_addr;
  output wire [HW_CHUNK_LEN_W-1:0] tk_len;
  output wire [HW_CHUNK_LEN_W-1:0] tk_limit;
  output wire [HW_SOFF_W-1:0] tk_hdr_off;
  input wire [HW_ENGINES-1:0] inf_idle;
  output wire chk_err_valid;
  output wire [HW_SLOT_W-1:0] chk_err_slot;
  output wire [7:0] chk_err_code;
  output wire [HW_SOFF_W-1:0] chk_err_soff;

  genvar g;
  integer e;
  integer n;

  // job configuration
  reg [3:0] walk_state_q;
  reg [HW_SLOT_W-1:0] walk_slot_q;
  reg [HW_ADDR_W-1:0] cfg_addr_q;
  reg [HW_SOFF_W-1:0] cfg_len_q;
  reg cfg_zlib_q;
  reg [HW_CHUNK_LEN_W-1:0] cfg_limit_q;
  reg [CHK_OFF_W-1:0] end_off_q;
  reg [CHK_OFF_W-1:0] end_last_q;

  // cursor, in bytes from the beat holding the first stream byte
  reg [CHK_TAG_W-1:0] cur_beat_q;
  reg [HW_BEAT_W-1:0] cur_pos_q;

  // header
  reg [CHK_OFF_W-1:0] hdr_body_q;
  reg [CHK_OFF_W-1:0] hdr_body_m1_q;
  reg [HW_SOFF_W-1:0] hdr_soff_q;
  reg hdr_at_end_q;
  reg [1:0] hdr_have_q;
  reg [7:0] hdr_byte0_q;
  reg [7:0] hdr_byte1_q;
  reg [7:0] hdr_byte2_q;
  reg [HW_CHUNK_LEN_W-1:0] hdr_len_q;
  reg hdr_stored_q;
  reg hdr_empty_q;
  reg hdr_over_q;
  reg [HW_ADDR_W-1:0] hdr_body_addr_q;

  // body
  reg [CHK_OFF_W-1:0] body_end_q;
  reg [CHK_OFF_W-1:0] body_last_q;
  reg [LINE_FILL_W-1:0] line_fill_q;
  reg line_gap_q;

  // outputs
  reg oq_valid_q;
  reg [HW_SLOT_W-1:0] oq_slot_q;
  reg [HW_PROD_W-1:0] oq_producer_q;
  reg oq_eoj_q;
  reg [HW_SOFF_W-1:0] oq_hdr_off_q;
  reg tk_valid_q;
  reg tk_pend_q;
  reg [2:0] tk_engine_q;
  reg [HW_SLOT_W-1:0] tk_slot_q;
  reg [HW_ADDR_W-1:0] tk_addr_q;
  reg [HW_CHUNK_LEN_W-1:0] tk_len_q;
  reg [HW_CHUNK_LEN_W-1:0] tk_limit_q;
  reg [HW_SOFF_W-1:0] tk_hdr_off_q;
  reg err_valid_q;
  reg [HW_SLOT_W-1:0] err_slot_q;
  reg [ERR_CODE_W-1:0] err_code_q;
  reg [HW_SOFF_W-1:0] err_soff_q;
  reg [HW_ENGINES-1:0] eng_sent_q;

  // slot lookup
  wire [HW_ADDR_W-1:0] js_addr = job_stream_addr[js_slot*HW_ADDR_W+:HW_ADDR_W];
  wire [HW_SOFF_W-1:0] js_len = job_stream_len[js_slot*HW_SOFF_W+:HW_SOFF_W];
  wire [HW_CHUNK_LEN_W-1:0] js_limit = job_chunk_limit[js_slot*HW_CHUNK_LEN_W+:HW_CHUNK_LEN_W];
  wire js_zlib = job_zlib[js_slot];
  wire js_take = js_valid && (walk_state_q == W_IDLE);

  wire walk_active = (walk_state_q != W_IDLE) && (walk_state_q != W_KILL);
  wire walk_kill = walk_active && job_kill[walk_slot_q];

  assign walk_slot = walk_slot_q;

  // stream reads
  reg [CHK_TAG_W:0] rq_horizon_q;

  assign rq_start = (walk_state_q == W_SIZE) && !walk_kill && (|cfg_len_q);
  assign rq_base = cfg_addr_q[HW_ADDR_W-1:HW_BEAT_W];
  assign rq_total = end_off_q[CHK_OFF_W-1:HW_BEAT_W] +
      {{(CHK_TAG_W - 1) {1'b0}}, (|end_off_q[HW_BEAT_W-1:0])};
  assign rq_stop = (walk_state_q == W_EOJ) || (walk_state_q == W_ERROR);
  assign rq_flush = walk_kill;
  assign rq_discard = (walk_state_q == W_KILL);
  assign rq_redirect_beat = body_end_q[CHK_OFF_W-1:HW_BEAT_W];
  assign rq_horizon = rq_horizon_q;

  // beat at the cursor
  wire bt_here = bt_valid && (bt_tag == cur_beat_q);
  wire bt_stale = bt_valid && (bt_tag != cur_beat_q);
  wire walk_needs_beats = (walk_state_q == W_OPEN) || (walk_state_q == W_HEAD) ||
      (walk_state_q == W_ROOM) || (walk_state_q == W_GATHER) || (walk_state_q == W_DECODE) ||
      (walk_state_q == W_CHECK) || (walk_state_q == W_BODY);
  wire [CHK_OFF_W-1:0] cur_off = {cur_beat_q, cur_pos_q};

  // header bytes at the cursor
  wire [HW_BEAT_W-1:0] cur_pos_p1 = cur_pos_q + 6'd1;
  wire [HW_BEAT_W-1:0] cur_pos_p2 = cur_pos_q + 6'd2;
  wire [7:0] gather_b0 = bt_data[{cur_pos_q, 3'b000}+:8];
  wire [7:0] gather_b1 = bt_data[{cur_pos_p1, 3'b000}+:8];
  wire [7:0] gather_b2 = bt_data[{cur_pos_p2, 3'b000}+:8];
  wire [1:0] gather_need = 2'd3 - hdr_have_q;
  reg [1:0] gather_take;

  always @(*) begin
    gather_take = gather_need;
    if (cur_pos_q == 6'd63) begin
      gather_take = 2'd1;
    end else if ((cur_pos_q == 6'd62) && (gather_need == 2'd3)) begin
      gather_take = 2'd2;
    end
  end

  wire gather_go = (walk_state_q == W_GATHER) && bt_here && !walk_kill;
  wire [LINE_FILL_W-1:0] gather_pos = {1'b0, cur_pos_q} + {5'd0, gather_take};
  wire gather_done = (hdr_have_q + gather_take) == CHK_HDR_BYTES[1:0];

  wire [23:0] hdr_value = {hdr_byte2_q, hdr_byte1_q, hdr_byte0_q};
  wire [HW_CHUNK_LEN_W-1:0] hdr_length = hdr_value[23:1];

  // body fragment from the beat at the cursor
  wire body_final = (cur_beat_q == body_last_q[CHK_OFF_W-1:HW_BEAT_W]);
  wire [LINE_FILL_W-1:0] frag_stop = body_final ? ({1'b0, body_last_q[HW_BEAT_W-1:0]} + 7'd1) :
      7'd64;
  wire [LINE_FILL_W-1:0] frag_size = frag_stop - {1'b0, cur_pos_q};
  wire [LINE_FILL_W:0] frag_end = {1'b0, line_fill_q} + {1'b0, frag_size};
  wire frag_complete = frag_end[LINE_FILL_W] || body_final;
  wire frag_spill = body_final && frag_end[LINE_FILL_W] && (|frag_end[LINE_FILL_W-1:0]);
  wire [1:0] frag_lines = frag_spill ? 2'd2 : (frag_complete ? 2'd1 : 2'd0);
  wire [HW_BEAT_W-1:0] frag_shift = cur_pos_q - line_fill_q[HW_BEAT_W-1:0];
  // a body waits for its order-queue entry, so every bypass line belongs to an accepted entry
  wire frag_go = (walk_state_q == W_BODY) && bt_here && pk_credit_ok && !line_gap_q && !walk_kill &&
      !oq_valid_q;

  assign bt_pop = !walk_needs_beats ? bt_valid :
      (bt_stale || (frag_go && frag_stop[HW_BEAT_W]) || (gather_go && gather_pos[HW_BEAT_W]));

  // engine choice
  wire [HW_ENGINES-1:0] eng_free = inf_idle & ~eng_sent_q;
  reg [2:0] eng_pick;

  always @(*) begin
    eng_pick = 3'd0;
    for (e = HW_ENGINES - 1; e >= 0; e = e - 1) begin
      if (eng_free[e]) begin
        eng_pick = e[2:0];
      end
    end
  end

  // header checks in interface order
  wire check_past = (body_end_q > end_off_q);
  wire check_error = hdr_over_q || check_past || (!hdr_stored_q && !INFLATE_BUILT);
  wire [ERR_CODE_W-1:0] check_code = hdr_over_q ? ERR_CHUNK_OVER_LIMIT :
      (check_past ? ERR_CHUNK_PAST_END : ERR_CHUNK_NO_INFLATE);
  wire check_store = !check_error && hdr_stored_q && !hdr_empty_q && !oq_valid_q;
  wire check_ticket = !check_error && !hdr_stored_q && !oq_valid_q && !tk_valid_q &&
      !tk_pend_q && (|eng_free);
  wire check_skip = !check_error && hdr_stored_q && hdr_empty_q;

  // walker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= W_IDLE;
      walk_slot_q  <= {HW_SLOT_W{1'b0}};
      hdr_have_q   <= 2'd0;
      line_fill_q  <= {LINE_FILL_W{1'b0}};
      line_gap_q   <= 1'b0;
    end else if (walk_kill) begin
      walk_state_q <= W_KILL;
      line_fill_q  <= {LINE_FILL_W{1'b0}};
      line_gap_q   <= 1'b0;
    end else begin
      line_gap_q <= frag_go && frag_spill;
      case (walk_state_q)
        W_IDLE: begin
          if (js_valid) begin
            walk_state_q <= W_SETUP;
            walk_slot_q  <= js_slot;
          end
        end
        W_SETUP: begin
          walk_state_q <= W_SIZE;
        end
        W_SIZE: begin
          line_fill_q <= {LINE_FILL_W{1'b0}};
          if (cfg_zlib_q) begin
            walk_state_q <= W_HEAD;
          end else if (|cfg_len_q) begin
            walk_state_q <= W_OPEN;
          end else begin
            walk_state_q <= W_EOJ;
          end
        end
        W_OPEN: begin
          if (!oq_valid_q) begin
            walk_state_q <= W_BODY;
          end
        end
        W_HEAD: begin
          walk_state_q <= W_ROOM;
          hdr_have_q   <= 2'd0;
        end
        W_ROOM: begin
          if (hdr_at_end_q) begin
            walk_state_q <= W_EOJ;
          end else if (hdr_body_q > end_off_q) begin
            walk_state_q <= W_ERROR;
          end else begin
            walk_state_q <= W_GATHER;
          end
        end
        W_GATHER: begin
          if (gather_go) begin
            hdr_have_q <= hdr_have_q + gather_take;
            if (gather_done) begin
              walk_state_q <= W_DECODE;
            end
          end
        end
        W_DECODE: begin
          walk_state_q <= W_CHECK;
        end
        W_CHECK: begin
          if (check_error) begin
            walk_state_q <= W_ERROR;
          end else if (check_store) begin
            walk_state_q <= W_BODY;
          end else if (check_ticket || check_skip) begin
            walk_state_q <= W_HEAD;
          end
        end
        W_BODY: begin
          if (frag_go) begin
            if (body_final) begin
              walk_state_q <= cfg_zlib_q ? W_HEAD : W_EOJ;
              line_fill_q  <= {LINE_FILL_W{1'b0}};
            end else begin
              line_fill_q <= frag_end[LINE_FILL_W-1:0];
            end
          end
        end
        W_EOJ: begin
          if (!oq_valid_q) begin
            walk_state_q <= W_DRAIN;
          end
        end
        W_DRAIN: begin
          if (rq_idle) begin
            walk_state_q <= W_IDLE;
          end
        end
        W_ERROR: begin
          walk_state_q <= W_ERROR;
        end
        W_KILL: begin
          if (!job_kill[walk_slot_q]) begin
            walk_state_q <= W_IDLE;
          end
        end
        default: begin
          walk_state_q <= W_IDLE;
        end
      endcase
    end
  end

  // walker datapath
  always @(posedge clk) begin
    if (js_take) begin
      cfg_addr_q  <= js_addr;
      cfg_len_q   <= js_len;
      cfg_zlib_q  <= js_zlib;
      cfg_limit_q <= js_limit;
    end

    if (walk_state_q == W_SETUP) begin
      end_off_q <= {1'b0, cfg_len_q} + {{(CHK_OFF_W - HW_BEAT_W) {1'b0}}, cfg_addr_q[HW_BEAT_W-1:0]};
    end

    if (walk_state_q == W_SIZE) begin
      end_last_q <= end_off_q - {{(CHK_OFF_W - 1) {1'b0}}, 1'b1};
      cur_beat_q <= {CHK_TAG_W{1'b0}};
      cur_pos_q  <= cfg_addr_q[HW_BEAT_W-1:0];
    end

    if ((walk_state_q == W_OPEN) && !oq_valid_q) begin
      body_end_q  <= end_off_q;
      body_last_q <= end_last_q;
    end

    if (walk_state_q == W_HEAD) begin
      hdr_body_q <= cur_off + 33'd3;
      hdr_body_m1_q <= cur_off + 33'd2;
      hdr_soff_q <= cur_off[HW_SOFF_W-1:0] - {{(HW_SOFF_W - HW_BEAT_W) {1'b0}},
                                               cfg_addr_q[HW_BEAT_W-1:0]};
      hdr_at_end_q <= (cur_off == end_off_q);
    end

    if (gather_go) begin
      case (hdr_have_q)
        2'd0: begin
          hdr_byte0_q <= gather_b0;
          if (gather_take != 2'd1) begin
            hdr_byte1_q <= gather_b1;
          end
          if (gather_take == 2'd3) begin
            hdr_byte2_q <= gather_b2;
          end
        end
        2'd1: begin
          hdr_byte1_q <= gather_b0;
          if (gather_take == 2'd2) begin
            hdr_byte2_q <= gather_b1;
          end
        end
        default: begin
          hdr_byte2_q <= gather_b0;
        end
      endcase
      if (gather_pos[HW_BEAT_W]) begin
        cur_beat_q <= cur_beat_q + {{(CHK_TAG_W - 1) {1'b0}}, 1'b1};
      end
      cur_pos_q <= gather_pos[HW_BEAT_W-1:0];
    end

    if (walk_state_q == W_DECODE) begin
      body_end_q <= hdr_body_q + {{(CHK_OFF_W - HW_CHUNK_LEN_W) {1'b0}}, hdr_length};
      body_last_q <= hdr_body_m1_q + {{(CHK_OFF_W - HW_CHUNK_LEN_W) {1'b0}}, hdr_length};
      hdr_len_q <= hdr_length;
      hdr_stored_q <= hdr_value[0];
      hdr_empty_q <= ~|hdr_length;
      hdr_over_q <= (hdr_length > cfg_limit_q);
      hdr_body_addr_q <= {cfg_addr_q[HW_ADDR_W-1:HW_BEAT_W], {HW_BEAT_W{1'b0}}} +
          {{(HW_ADDR_W - CHK_OFF_W) {1'b0}}, hdr_body_q};
    end

    if ((walk_state_q == W_CHECK) && (check_ticket || check_skip)) begin
      cur_beat_q <= body_end_q[CHK_OFF_W-1:HW_BEAT_W];
      cur_pos_q  <= body_end_q[HW_BEAT_W-1:0];
    end

    if (frag_go) begin
      if (body_final) begin
        cur_beat_q <= body_end_q[CHK_OFF_W-1:HW_BEAT_W];
        cur_pos_q  <= body_end_q[HW_BEAT_W-1:0];
      end else begin
        cur_beat_q <= cur_beat_q + {{(CHK_TAG_W - 1) {1'b0}}, 1'b1};
        cur_pos_q  <= {HW_BEAT_W{1'b0}};
      end
    end
  end

  // zlib reads stop a short way past the next known header, so that little of a compressed
  // body is fetched before its header is seen. After a stored body they run further to keep
  // the bypass fed across a run of stored chunks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_horizon_q <= {(CHK_TAG_W + 1) {1'b0}};
    end else if (walk_state_q == W_SIZE) begin
      rq_horizon_q <= cfg_zlib_q ? READ_AHEAD : {1'b0, {CHK_TAG_W{1'b1}}};
    end else if ((walk_state_q == W_CHECK) && !check_error) begin
      rq_horizon_q <= {1'b0, body_end_q[CHK_OFF_W-1:HW_BEAT_W]} +
          (hdr_stored_q ? READ_AHEAD_STORED : READ_AHEAD);
    end
  end

  // a compressed body is skipped by moving the stream reads to the next header
  assign rq_redirect = (walk_state_q == W_CHECK) && check_ticket && !walk_kill;

  wire walk_error = !walk_kill && (((walk_state_q == W_ROOM) && !hdr_at_end_q &&
      (hdr_body_q > end_off_q)) || ((walk_state_q == W_CHECK) && check_error));

  // order queue
  wire oq_load_open = (walk_state_q == W_OPEN) && !oq_valid_q && !walk_kill;
  wire oq_load_store = (walk_state_q == W_CHECK) && check_store && !walk_kill;
  wire oq_load_ticket = (walk_state_q == W_CHECK) && check_ticket && !walk_kill;
  wire oq_load_eoj = (walk_state_q == W_EOJ) && !oq_valid_q && !walk_kill;
  wire oq_load = oq_load_open || oq_load_store || oq_load_ticket || oq_load_eoj;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_valid_q <= 1'b0;
    end else if (oq_load) begin
      oq_valid_q <= 1'b1;
    end else if (oq_valid_q && (oq_ready || job_kill[oq_slot_q])) begin
      oq_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (oq_load) begin
      oq_slot_q <= walk_slot_q;
      oq_eoj_q <= oq_load_eoj;
      oq_producer_q <= oq_load_ticket ? (HW_PROD_ENGINE0[HW_PROD_W-1:0] + {1'b0, eng_pick}) :
          HW_PROD_BYPASS[HW_PROD_W-1:0];
      if (oq_load_eoj) begin
        oq_hdr_off_q <= cfg_len_q;
      end else if (oq_load_open) begin
        oq_hdr_off_q <= {HW_SOFF_W{1'b0}};
      end else begin
        oq_hdr_off_q <= hdr_soff_q;
      end
    end
  end

  assign oq_valid = oq_valid_q;
  assign oq_slot = oq_slot_q;
  assign oq_producer = oq_producer_q;
  assign oq_eoj = oq_eoj_q;
  assign oq_hdr_off = oq_hdr_off_q;

  // inflate tickets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_q <= 1'b0;
      tk_pend_q  <= 1'b0;
      eng_sent_q <= {HW_ENGINES{1'b0}};
    end else begin
      // the ticket follows its accepted entry and is never withdrawn, so the engine always
      // closes the entry, also when the job is killed meanwhile
      if (oq_load_ticket) begin
        tk_pend_q <= 1'b1;
      end else if (tk_pend_q && oq_valid_q && (oq_ready || job_kill[oq_slot_q])) begin
        tk_pend_q  <= 1'b0;
        tk_valid_q <= oq_ready && !job_kill[oq_slot_q];
      end else if (tk_valid_q && tk_ready) begin
        tk_valid_q <= 1'b0;
      end
      for (n = 0; n < HW_ENGINES; n = n + 1) begin
        if (tk_valid_q && tk_ready && (tk_engine_q == n[2:0])) begin
          eng_sent_q[n] <= 1'b1;
        end else if (!inf_idle[n]) begin
          eng_sent_q[n] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (oq_load_ticket) begin
      tk_engine_q  <= eng_pick;
      tk_slot_q    <= walk_slot_q;
      tk_addr_q    <= hdr_body_addr_q;
      tk_len_q     <= hdr_len_q;
      tk_limit_q   <= cfg_limit_q;
      tk_hdr_off_q <= hdr_soff_q;
    end
  end

  assign tk_valid = tk_valid_q;
  assign tk_engine = tk_engine_q;
  assign tk_slot = tk_slot_q;
  assign tk_addr = tk_addr_q;
  assign tk_len = tk_len_q;
  assign tk_limit = tk_limit_q;
  assign tk_hdr_off = tk_hdr_off_q;

  // errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= walk_error;
    end
  end

  always @(posedge clk) begin
    if (walk_error) begin
      err_slot_q <= walk_slot_q;
      err_soff_q <= hdr_soff_q;
      err_code_q <= (walk_state_q == W_ROOM) ? ERR_CHUNK_PAST_END : check_code;
    end
  end

  assign chk_err_valid = err_valid_q;
  assign chk_err_slot  = err_slot_q;
  assign chk_err_code  = err_code_q;
  assign chk_err_soff  = err_soff_q;

  // closing line of a killed stored chunk
  reg  bp_accepted_q;
  reg  bp_final_q;
  wire bp_load = oq_load_open || oq_load_store;
  wire bp_open = bp_accepted_q && !bp_final_q;
  wire bp_close = (walk_state_q == W_KILL) && bp_open && !pk_rot_busy && pk_credit_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_accepted_q <= 1'b0;
      bp_final_q <= 1'b0;
    end else if (bp_load) begin
      bp_accepted_q <= 1'b0;
      bp_final_q <= 1'b0;
    end else begin
      if (oq_valid_q && oq_ready && !oq_eoj_q && (oq_producer_q == HW_PROD_BYPASS[HW_PROD_W-1:0]) &&
          !job_kill[oq_slot_q]) begin
        bp_accepted_q <= 1'b1;
      end
      if ((frag_go && body_final) || bp_close) begin
        bp_final_q <= 1'b1;
      end
    end
  end

  // bypass fragments
  assign fr_valid = frag_go;
  assign fr_shift = frag_shift;
  assign fr_fill  = line_fill_q;
  assign fr_end   = frag_end;
  assign fr_last  = body_final;
  assign fr_lines = frag_lines;
  assign pk_close = bp_close;

  // busy
  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign walk_busy[g] = (walk_active && (walk_slot_q == g)) ||
          (oq_valid_q && (oq_slot_q == g)) || ((tk_valid_q || tk_pend_q) && (tk_slot_q == g)) ||
          ((walk_state_q == W_KILL) && bp_open && (walk_slot_q == g));
    end
  endgenerate

  assign js_ready = (walk_state_q == W_IDLE);

endmodule
