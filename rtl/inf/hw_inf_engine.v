module hw_inf_engine (
    clk,
    rst_n,
    en_start,
    en_slot,
    en_addr,
    en_len,
    en_limit,
    en_hdr_off,
    job_kill,
    en_idle,
    en_idle_next,
    en_slot_q,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    en_err_valid,
    en_err_code,
    en_err_soff,
    en_err_grant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CMD_W = 59;
  localparam CMD_DEPTH = 10;
  localparam CMD_DEPTH_W = 4;
  localparam [HW_SOFF_W-1:0] HEADER_BYTES = 3;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_RUN = 2'd1;
  localparam [1:0] E_STOP = 2'd2;
  localparam [1:0] E_FINISH = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire en_start;
  input wire [HW_SLOT_W-1:0] en_slot;
  input wire [HW_ADDR_W-1:0] en_addr;
  input wire [HW_CHUNK_LEN_W-1:0] en_len;
  input wire [HW_CHUNK_LEN_W-1:0] en_limit;
  input wire [HW_SOFF_W-1:0] en_hdr_off;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire en_idle;
  output wire en_idle_next;
  output wire [HW_SLOT_W-1:0] en_slot_q;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  input wire rd_data_valid;
  output wire rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  output wire pl_valid;
  input wire pl_ready;
  output wire [HW_LINE_W-1:0] pl_data;
  output wire [HW_LINE_BYTES_W-1:0] pl_bytes;
  output wire pl_last;
  output wire en_err_valid;
  output wire [ERR_CODE_W-1:0] en_err_code;
  output wire [HW_SOFF_W-1:0] en_err_soff;
  input wire en_err_grant;

  reg [1:0] en_state_q;
  reg [HW_SLOT_W-1:0] en_slot_r;
  reg [HW_SOFF_W-1:0] en_body_off_q;
  reg en_err_pend_q;
  reg [ERR_CODE_W-1:0] en_err_code_q;
  reg [HW_SOFF_W-1:0] en_err_soff_q;

  wire en_kill = (en_state_q != E_IDLE) && job_kill[en_slot_r];

  wire fe_quiet;
  wire fe_word_valid;
  wire fe_word_ready;
  wire [31:0] fe_word;
  wire [2:0] fe_word_bytes;
  wire dc_err_valid;
  wire [ERR_CODE_W-1:0] dc_err_code;
  wire [HW_CHUNK_LEN_W-1:0] dc_err_byte;
  wire cmd_in_valid;
  wire cmd_in_ready_unused;
  wire [CMD_W-1:0] cmd_in_data;
  wire cmd_out_valid;
  wire cmd_out_ready;
  wire [CMD_W-1:0] cmd_out_data;
  wire [CMD_DEPTH_W:0] cmd_count;
  wire ln_room;
  wire cp_out_push;
  wire [63:0] cp_out_data;
  wire [3:0] cp_out_count;
  wire cp_out_last;
  wire ln_empty;
  wire ln_last_pushed;

  // teardown, where an error waits for its reads and a kill drops them. A kill still waits
  // for a raised request to be taken, which the streamer drops while the kill holds, so
  // that request never reaches the engine's next chunk.
  wire en_abort = (en_state_q == E_RUN) && (en_kill || dc_err_valid);
  wire fe_drop = en_kill;
  wire fe_stop = en_abort;
  wire cp_flush = en_start || en_abort;
  wire en_stop_done = !en_err_pend_q && (fe_quiet || (en_kill && !rd_req_valid)) && ln_empty;
  wire en_finish_done = ln_empty && fe_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_state_q <= E_IDLE;
      en_slot_r <= {HW_SLOT_W{1'b0}};
      en_body_off_q <= {HW_SOFF_W{1'b0}};
      en_err_pend_q <= 1'b0;
      en_err_code_q <= ERR_NONE;
      en_err_soff_q <= {HW_SOFF_W{1'b0}};
    end else begin
      case (en_state_q)
        E_IDLE: begin
          if (en_start) begin
            en_state_q <= E_RUN;
            en_slot_r <= en_slot;
            en_body_off_q <= en_hdr_off + HEADER_BYTES;
          end
        end
        E_RUN: begin
          if (en_kill) begin
            en_state_q <= E_STOP;
          end else if (dc_err_valid) begin
            en_state_q <= E_STOP;
            en_err_pend_q <= 1'b1;
            en_err_code_q <= dc_err_code;
            en_err_soff_q <= en_body_off_q + {{(HW_SOFF_W - HW_CHUNK_LEN_W) {1'b0}}, dc_err_byte};
          end else if (ln_last_pushed) begin
            en_state_q <= E_FINISH;
          end
        end
        E_STOP: begin
          if (en_kill || en_err_grant) begin
            en_err_pend_q <= 1'b0;
          end
          if (en_stop_done) begin
            en_state_q <= E_IDLE;
          end
        end
        default: begin
          if (en_finish_done) begin
            en_state_q <= E_IDLE;
          end
        end
      endcase
    end
  end

  assign en_idle = (en_state_q == E_IDLE);

  // idle after this edge, so that hw_inf can register its idle and busy flags
  assign en_idle_next = en_idle ? !en_start :
      (((en_state_q == E_STOP) && en_stop_done) || ((en_state_q == E_FINISH) && en_finish_done));

  assign en_slot_q = en_slot_r;
  assign en_err_valid = en_err_pend_q;
  assign en_err_code = en_err_code_q;
  assign en_err_soff = en_err_soff_q;

  hw_inf_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_start     (en_start),
      .fe_addr      (en_addr),
      .fe_len       (en_len),
      .fe_stop      (fe_stop),
      .fe_drop      (fe_drop),
      .fe_quiet     (fe_quiet),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_beats (rd_req_beats),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .fe_word_valid(fe_word_valid),
      .fe_word_ready(fe_word_ready),
      .fe_word      (fe_word),
      .fe_word_bytes(fe_word_bytes)
  );

  hw_inf_decode u_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .dc_start     (en_start),
      .dc_len       (en_len),
      .dc_limit     (en_limit),
      .dc_abort     (en_abort),
      .fe_word_valid(fe_word_valid),
      .fe_word_ready(fe_word_ready),
      .fe_word      (fe_word),
      .fe_word_bytes(fe_word_bytes),
      .cmd_valid    (cmd_in_valid),
      .cmd_data     (cmd_in_data),
      .cmd_count    (cmd_count),
      .dc_err_valid (dc_err_valid),
      .dc_err_code  (dc_err_code),
      .dc_err_byte  (dc_err_byte)
  );

  // the decoder pushes only with room for its pipeline, so in_ready is always high here. A
  // command still in the decoder's output register at an abort is dropped by the flush.
  hw_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .DEPTH_W(CMD_DEPTH_W)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(cp_flush),
      .in_valid  (cmd_in_valid),
      .in_ready  (cmd_in_ready_unused),
      .in_data   (cmd_in_data),
      .out_valid (cmd_out_valid),
      .out_ready (cmd_out_ready),
      .out_data  (cmd_out_data),
      .fifo_count(cmd_count)
  );

  hw_inf_copy u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .cp_flush    (cp_flush),
      .cmd_valid   (cmd_out_valid),
      .cmd_ready   (cmd_out_ready),
      .cmd_data    (cmd_out_data),
      .ln_room     (ln_room),
      .cp_out_push (cp_out_push),
      .cp_out_data (cp_out_data),
      .cp_out_count(cp_out_count),
      .cp_out_last (cp_out_last)
  );

  hw_inf_line u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .ln_close      (en_abort),
      .ln_room       (ln_room),
      .in_push       (cp_out_push && !en_abort),
      .in_data       (cp_out_data),
      .in_count      (cp_out_count),
      .in_last       (cp_out_last),
      .pl_valid      (pl_valid),
      .pl_ready      (pl_ready),
      .pl_data       (pl_data),
      .pl_bytes      (pl_bytes),
      .pl_last       (pl_last),
      .ln_empty      (ln_empty),
      .ln_last_pushed(ln_last_pushed)
  );

endmodule
