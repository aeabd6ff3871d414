module hw_chk_rd (
    clk,
    rst_n,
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
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_data_valid,
    rd_data_ready,
    rd_data_room,
    rd_data,
    rd_data_last,
    bt_valid,
    bt_pop,
    bt_data,
    bt_tag,
    rq_outstanding,
    trk_count,
    bt_count
);

  // shared definitions, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHK_TAG_W = HW_SOFF_W + 1 - HW_BEAT_W;
  localparam RQ_MAX_OUT = 16;
  localparam RQ_OUT_W = 5;
  localparam TRK_DEPTH_W = 4;
  localparam BT_DEPTH = 8;
  localparam BT_DEPTH_W = 3;
  localparam BT_W = HW_DATA_W + CHK_TAG_W;
  localparam [BT_DEPTH_W:0] BT_ROOM = BT_DEPTH - HW_RD_SKID;

  localparam [2:0] RQ_IDLE = 3'd0;
  localparam [2:0] RQ_PREP = 3'd1;
  localparam [2:0] RQ_LOAD = 3'd2;
  localparam [2:0] RQ_TURN = 3'd3;
  localparam [2:0] RQ_JUMP = 3'd4;
  localparam [2:0] RQ_SETTLE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire rq_start;
  input wire [HW_ALIGN_ADDR_W-1:0] rq_base;
  input wire [CHK_TAG_W-1:0] rq_total;
  input wire rq_stop;
  input wire rq_flush;
  input wire rq_discard;
  input wire rq_redirect;
  input wire [CHK_TAG_W-1:0] rq_redirect_beat;
  input wire [CHK_TAG_W:0] rq_horizon;
  output wire rq_idle;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  input wire rd_data_valid;
  output wire rd_data_ready;
  output wire rd_data_room;
  input wire [HW_DATA_W-1:0] rd_data;
  input wire rd_data_last;
  output wire bt_valid;
  input wire bt_pop;
  output wire [HW_DATA_W-1:0] bt_data;
  output wire [CHK_TAG_W-1:0] bt_tag;
  output wire [RQ_OUT_W-1:0] rq_outstanding;
  output wire [TRK_DEPTH_W:0] trk_count;
  output wire [BT_DEPTH_W:0] bt_count;

  reg [2:0] rq_state_q;
  reg [HW_ALIGN_ADDR_W-1:0] rq_base_q;
  reg [CHK_TAG_W-1:0] rq_total_q;
  reg [HW_ALIGN_ADDR_W-1:0] rq_abs_q;
  reg [CHK_TAG_W-1:0] rq_left_q;
  reg [CHK_TAG_W-1:0] rq_next_q;
  reg [HW_RD_BEATS_W-1:0] rq_beats_q;
  reg [RQ_OUT_W-1:0] rq_out_q;

  reg rq_req_valid_q;
  reg [HW_ALIGN_ADDR_W-1:0] rq_req_abs_q;
  reg [HW_RD_BEATS_W-1:0] rq_req_beats_q;
  reg [CHK_TAG_W-1:0] rq_req_tag_q;

  reg rdir_pend_q;
  reg [CHK_TAG_W-1:0] rdir_beat_q;
  reg rdir_go_q;
  reg [CHK_TAG_W-1:0] rdir_next_q;
  reg [HW_ALIGN_ADDR_W-1:0] rdir_abs_q;
  reg [CHK_TAG_W-1:0] rdir_left_q;

  reg rx_first_q;
  reg [CHK_TAG_W-1:0] rx_next_q;

  // burst size: at most 16 beats, the beats left and the beats to the 4 KiB page end
  wire [3:0] rq_page_left = 4'd0 - rq_abs_q[3:0];
  wire rq_page_near = (rq_abs_q[5:4] == 2'b11) && (|rq_abs_q[3:0]);
  wire [HW_RD_BEATS_W-1:0] rq_page_cap = rq_page_near ? {1'b0, rq_page_left[3:0]} : 5'd16;
  wire rq_left_big = |rq_left_q[CHK_TAG_W-1:4];
  wire [HW_RD_BEATS_W-1:0] rq_left_cap = rq_left_big ? 5'd16 : {1'b0, rq_left_q[3:0]};
  wire [HW_RD_BEATS_W-1:0] rq_size_cap = (rq_page_cap < rq_left_cap) ? rq_page_cap : rq_left_cap;

  // reads stop at the horizon set by the walker
  reg [CHK_TAG_W:0] rq_room_q;
  wire rq_room_big = |rq_room_q[CHK_TAG_W-1:4];
  wire rq_room_none = rq_room_q[CHK_TAG_W] || (rq_room_q == {(CHK_TAG_W + 1) {1'b0}});
  wire [HW_RD_BEATS_W-1:0] rq_room_cap = rq_room_big ? 5'd16 : {1'b0, rq_room_q[3:0]};
  wire [HW_RD_BEATS_W-1:0] rq_burst = (rq_room_cap < rq_size_cap) ? rq_room_cap : rq_size_cap;

  wire rq_handshake = rq_req_valid_q && rd_req_ready;
  wire rq_out_room = (rq_out_q < RQ_MAX_OUT[RQ_OUT_W-1:0]);
  wire rq_load = (rq_state_q == RQ_LOAD) && !rdir_pend_q && !rq_stop && !rq_flush &&
      (!rq_req_valid_q || rd_req_ready) && rq_out_room;

  // beat receive
  wire [CHK_TAG_W-1:0] trk_head;
  // the outstanding limit keeps the tracking fifo within bounds, which the checker verifies
  /* verilator lint_off UNUSEDSIGNAL */
  wire trk_valid;
  wire trk_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bt_in_ready;
  wire rx_take = rd_data_valid && !rq_discard && bt_in_ready;
  wire rx_burst_end = rx_take && rd_data_last;
  wire [CHK_TAG_W-1:0] rx_tag = rx_first_q ? trk_head : rx_next_q;

  assign rd_data_ready = rq_discard || bt_in_ready;
  // room for every beat the streamer may have selected, so a stalled bypass never leaves a
  // beat at the head of the streamer's shared output queue
  assign rd_data_room = rq_discard || (bt_count <= BT_ROOM);
  assign rd_req_valid = rq_req_valid_q;
  assign rd_req_addr = {rq_req_abs_q, {HW_BEAT_W{1'b0}}};
  assign rd_req_beats = rq_req_beats_q;
  assign rq_idle = !rq_req_valid_q && (rq_out_q == {RQ_OUT_W{1'b0}});
  assign rq_outstanding = rq_out_q;

  // requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_state_q  <= RQ_IDLE;
      rq_left_q   <= {CHK_TAG_W{1'b0}};
      rq_next_q   <= {CHK_TAG_W{1'b0}};
      rdir_pend_q <= 1'b0;
      rdir_go_q   <= 1'b0;
    end else if (rq_flush || rq_stop) begin
      rq_state_q  <= RQ_IDLE;
      rdir_pend_q <= 1'b0;
    end else begin
      case (rq_state_q)
        RQ_IDLE: begin
          if (rq_start) begin
            rq_state_q <= RQ_PREP;
            rq_left_q  <= rq_total;
            rq_next_q  <= {CHK_TAG_W{1'b0}};
          end
        end
        RQ_PREP: begin
          if (rdir_pend_q) begin
            rq_state_q <= RQ_TURN;
          end else if ((|rq_left_q) && !rq_room_none) begin
            rq_state_q <= RQ_LOAD;
          end
        end
        RQ_LOAD: begin
          if (rdir_pend_q) begin
            rq_state_q <= RQ_TURN;
          end else if (rq_load) begin
            rq_state_q <= RQ_SETTLE;
            rq_left_q  <= rq_left_q - {{(CHK_TAG_W - HW_RD_BEATS_W) {1'b0}}, rq_beats_q};
            rq_next_q  <= rq_next_q + {{(CHK_TAG_W - HW_RD_BEATS_W) {1'b0}}, rq_beats_q};
          end
        end
        RQ_TURN: begin
          rq_state_q <= RQ_JUMP;
          rdir_go_q  <= (rdir_beat_q > rq_next_q);
        end
        RQ_JUMP: begin
          rq_state_q <= RQ_SETTLE;
          if (rdir_go_q) begin
            rq_left_q <= rdir_left_q;
            rq_next_q <= rdir_next_q;
          end
        end
        RQ_SETTLE: begin
          rq_state_q <= RQ_PREP;
        end
        default: begin
          rq_state_q <= RQ_IDLE;
        end
      endcase

      // a newer redirect always lies further on, so it replaces a pending one
      if (rq_redirect) begin
        rdir_pend_q <= 1'b1;
      end else if (rq_state_q == RQ_TURN) begin
        rdir_pend_q <= 1'b0;
      end
    end
  end

  // room is one cycle behind rq_next_q, which the settle state covers
  always @(posedge clk) begin
    rq_room_q <= rq_horizon - {1'b0, rq_next_q};
  end

  // request address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_abs_q <= {HW_ALIGN_ADDR_W{1'b0}};
    end else if ((rq_state_q == RQ_JUMP) && rdir_go_q && !rq_flush && !rq_stop) begin
      rq_abs_q <= rdir_abs_q;
    end else if (rq_load) begin
      rq_abs_q <= rq_abs_q + {{(HW_ALIGN_ADDR_W - HW_RD_BEATS_W) {1'b0}}, rq_beats_q};
    end else if (rq_start && (rq_state_q == RQ_IDLE)) begin
      rq_abs_q <= rq_base;
    end
  end

  // requester datapath
  always @(posedge clk) begin
    if (rq_start && (rq_state_q == RQ_IDLE)) begin
      rq_base_q  <= rq_base;
      rq_total_q <= rq_total;
    end
    if (rq_state_q == RQ_PREP) begin
      rq_beats_q <= rq_burst;
    end
    if (rq_load) begin
      rq_req_abs_q   <= rq_abs_q;
      rq_req_beats_q <= rq_beats_q;
      rq_req_tag_q   <= rq_next_q;
    end
    if (rq_redirect) begin
      rdir_beat_q <= rq_redirect_beat;
    end
    if (rq_state_q == RQ_TURN) begin
      rdir_next_q <= rdir_beat_q;
      rdir_abs_q  <= rq_base_q + {{(HW_ALIGN_ADDR_W - CHK_TAG_W) {1'b0}}, rdir_beat_q};
      rdir_left_q <= rq_total_q - rdir_beat_q;
    end
  end

  // request register and outstanding bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_req_valid_q <= 1'b0;
      rq_out_q <= {RQ_OUT_W{1'b0}};
    end else if (rq_flush) begin
      rq_req_valid_q <= 1'b0;
      rq_out_q <= {RQ_OUT_W{1'b0}};
    end else begin
      if (rq_load) begin
        rq_req_valid_q <= 1'b1;
      end else if (rq_handshake) begin
        rq_req_valid_q <= 1'b0;
      end
      rq_out_q <= rq_out_q + {{(RQ_OUT_W - 1) {1'b0}}, rq_load} -
          {{(RQ_OUT_W - 1) {1'b0}}, rx_burst_end};
    end
  end

  // burst tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_first_q <= 1'b1;
    end else if (rq_flush || rq_start) begin
      rx_first_q <= 1'b1;
    end else if (rx_take) begin
      rx_first_q <= rd_data_last;
    end
  end

  always @(posedge clk) begin
    if (rx_take) begin
      rx_next_q <= rx_tag + {{(CHK_TAG_W - 1) {1'b0}}, 1'b1};
    end
  end

  hw_fifo #(
      .WIDTH  (CHK_TAG_W),
      .DEPTH  (RQ_MAX_OUT),
      .DEPTH_W(TRK_DEPTH_W)
  ) u_trk (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(rq_flush),
      .in_valid  (rq_handshake),
      .in_ready  (trk_in_ready),
      .in_data   (rq_req_tag_q),
      .out_valid (trk_valid),
      .out_ready (rx_burst_end),
      .out_data  (trk_head),
      .fifo_count(trk_count)
  );

  wire [BT_W-1:0] bt_out;

  hw_fifo #(
      .WIDTH  (BT_W),
      .DEPTH  (BT_DEPTH),
      .DEPTH_W(BT_DEPTH_W)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(rq_flush || rq_start),
      .in_valid  (rx_take),
      .in_ready  (bt_in_ready),
      .in_data   ({rx_tag, rd_data}),
      .out_valid (bt_valid),
      .out_ready (bt_pop),
      .out_data  (bt_out),
      .fifo_count(bt_count)
  );

  assign bt_data = bt_out[HW_DATA_W-1:0];
  assign bt_tag  = bt_out[BT_W-1:HW_DATA_W];

endmodule
