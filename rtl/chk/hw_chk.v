module hw_chk #(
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
    chk_busy,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_data_room,
    rd_data,
    rd_data_last,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    bp_valid,
    bp_ready,
    bp_data,
    bp_bytes,
    bp_last,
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
  /* verilator lint_on UNUSEDPARAM */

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
  output wire [HW_SLOTS-1:0] chk_busy;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_SLOT_W-1:0] rd_req_slot;
  input wire rd_data_valid;
  output wire rd_data_ready;
  output wire rd_data_room;
  input wire [HW_DATA_W-1:0] rd_data;
  input wire rd_data_last;
  output wire oq_valid;
  input wire oq_ready;
  output wire [HW_SLOT_W-1:0] oq_slot;
  output wire [HW_PROD_W-1:0] oq_producer;
  output wire oq_eoj;
  output wire [HW_SOFF_W-1:0] oq_hdr_off;
  output wire bp_valid;
  input wire bp_ready;
  output wire [HW_LINE_W-1:0] bp_data;
  output wire [HW_LINE_BYTES_W-1:0] bp_bytes;
  output wire bp_last;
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

  localparam CHK_TAG_W = HW_SOFF_W + 1 - HW_BEAT_W;
  localparam LINE_FILL_W = 7;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] rq_outstanding;
  wire [4:0] trk_count;
  wire [3:0] bt_count;
  wire [2:0] pk_credit;
  wire pk_head_valid;
  wire [HW_SLOT_W-1:0] pk_head_slot;
  wire pk_push;
  wire pk_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // walker
  wire [HW_SLOT_W-1:0] walk_slot;
  wire [HW_SLOTS-1:0] walk_busy;
  wire rq_start;
  wire [HW_ALIGN_ADDR_W-1:0] rq_base;
  wire [CHK_TAG_W-1:0] rq_total;
  wire rq_stop;
  wire rq_flush;
  wire rq_discard;
  wire rq_redirect;
  wire [CHK_TAG_W-1:0] rq_redirect_beat;
  wire [CHK_TAG_W:0] rq_horizon;
  wire rq_idle;
  wire bt_valid;
  wire bt_pop;
  wire [HW_DATA_W-1:0] bt_data;
  wire [CHK_TAG_W-1:0] bt_tag;
  wire fr_valid;
  wire [HW_BEAT_W-1:0] fr_shift;
  wire [LINE_FILL_W-1:0] fr_fill;
  wire [LINE_FILL_W:0] fr_end;
  wire fr_last;
  wire [1:0] fr_lines;
  wire pk_close;
  wire pk_rot_busy;
  wire pk_credit_ok;
  wire [HW_SLOTS-1:0] pk_busy;

  hw_chk_walk #(
      .INF_ENABLE(INF_ENABLE)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .js_valid        (js_valid),
      .js_ready        (js_ready),
      .js_slot         (js_slot),
      .job_stream_addr (job_stream_addr),
      .job_stream_len  (job_stream_len),
      .job_zlib        (job_zlib),
      .job_chunk_limit (job_chunk_limit),
      .job_kill        (job_kill),
      .walk_slot       (walk_slot),
      .walk_busy       (walk_busy),
      .rq_start        (rq_start),
      .rq_base         (rq_base),
      .rq_total        (rq_total),
      .rq_stop         (rq_stop),
      .rq_flush        (rq_flush),
      .rq_discard      (rq_discard),
      .rq_redirect     (rq_redirect),
      .rq_redirect_beat(rq_redirect_beat),
      .rq_horizon      (rq_horizon),
      .rq_idle         (rq_idle),
      .bt_valid        (bt_valid),
      .bt_pop          (bt_pop),
      .bt_data         (bt_data),
      .bt_tag          (bt_tag),
      .fr_valid        (fr_valid),
      .fr_shift        (fr_shift),
      .fr_fill         (fr_fill),
      .fr_end          (fr_end),
      .fr_last         (fr_last),
      .fr_lines        (fr_lines),
      .pk_close        (pk_close),
      .pk_rot_busy     (pk_rot_busy),
      .pk_credit_ok    (pk_credit_ok),
      .oq_valid        (oq_valid),
      .oq_ready        (oq_ready),
      .oq_slot         (oq_slot),
      .oq_producer     (oq_producer),
      .oq_eoj          (oq_eoj),
      .oq_hdr_off      (oq_hdr_off),
      .tk_valid        (tk_valid),
      .tk_ready        (tk_ready),
      .tk_engine       (tk_engine),
      .tk_slot         (tk_slot),
      .tk_addr         (tk_addr),
      .tk_len          (tk_len),
      .tk_limit        (tk_limit),
      .tk_hdr_off      (tk_hdr_off),
      .inf_idle        (inf_idle),
      .chk_err_valid   (chk_err_valid),
      .chk_err_slot    (chk_err_slot),
      .chk_err_code    (chk_err_code),
      .chk_err_soff    (chk_err_soff)
  );

  // stream reads
  hw_chk_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rq_start        (rq_start),
      .rq_base         (rq_base),
      .rq_total        (rq_total),
      .rq_stop         (rq_stop),
      .rq_flush        (rq_flush),
      .rq_discard      (rq_discard),
      .rq_redirect     (rq_redirect),
      .rq_redirect_beat(rq_redirect_beat),
      .rq_horizon      (rq_horizon),
      .rq_idle         (rq_idle),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (rd_req_addr),
      .rd_req_beats    (rd_req_beats),
      .rd_data_valid   (rd_data_valid),
      .rd_data_ready   (rd_data_ready),
      .rd_data_room    (rd_data_room),
      .rd_data         (rd_data),
      .rd_data_last    (rd_data_last),
      .bt_valid        (bt_valid),
      .bt_pop          (bt_pop),
      .bt_data         (bt_data),
      .bt_tag          (bt_tag),
      .rq_outstanding  (rq_outstanding),
      .trk_count       (trk_count),
      .bt_count        (bt_count)
  );

  assign rd_req_slot = walk_slot;

  // bypass lines
  hw_chk_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .fr_valid     (fr_valid),
      .fr_data      (bt_data),
      .fr_shift     (fr_shift),
      .fr_fill      (fr_fill),
      .fr_end       (fr_end),
      .fr_last      (fr_last),
      .fr_lines     (fr_lines),
      .fr_slot      (walk_slot),
      .pk_close     (pk_close),
      .pk_close_slot(walk_slot),
      .pk_rot_busy  (pk_rot_busy),
      .pk_credit_ok (pk_credit_ok),
      .pk_busy      (pk_busy),
      .bp_valid     (bp_valid),
      .bp_ready     (bp_ready),
      .bp_data      (bp_data),
      .bp_bytes     (bp_bytes),
      .bp_last      (bp_last),
      .pk_credit    (pk_credit),
      .pk_head_valid(pk_head_valid),
      .pk_head_slot (pk_head_slot),
      .pk_push      (pk_push),
      .pk_push_ready(pk_push_ready)
  );

  assign chk_busy = walk_busy | pk_busy;

endmodule
