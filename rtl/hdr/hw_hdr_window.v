module hw_hdr_window (
    clk,
    rst_n,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    job_kill,
    win_consume,
    win_eoj_pop,
    win_data,
    win_list,
    win_count,
    win_slot,
    win_head_doff,
    win_head_soff,
    win_soff_ok,
    win_eoj,
    win_eoj_slot,
    win_eoj_soff,
    win_eoj_doff,
    win_beat_valid,
    win_beat_slot,
    win_held,
    win_spare_slot
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIN_BYTES = 192;
  localparam WIN_W = WIN_BYTES * 8;
  localparam WIN_COUNT_W = 8;
  localparam [WIN_COUNT_W-1:0] WIN_ROOM = 8'd128;
  localparam TRANS_DEPTH = 64;
  localparam TRANS_DEPTH_W = 6;
  localparam TRANS_START_W = 16;
  localparam TRANS_W = TRANS_START_W + HW_SOFF_W;
  localparam LIST_W = 640;
  localparam BEAT_W = HW_DATA_W + 7 + HW_SLOT_W + 1 + HW_SOFF_W + HW_DOFF_W;

  input wire clk;
  input wire rst_n;
  input wire sb_valid;
  output wire sb_ready;
  input wire [HW_DATA_W-1:0] sb_data;
  input wire [6:0] sb_bytes;
  input wire [HW_SLOT_W-1:0] sb_slot;
  input wire sb_eoj;
  input wire [HW_SOFF_W-1:0] sb_chunk_off;
  input wire [HW_DOFF_W-1:0] sb_dec_off;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire [6:0] win_consume;
  input wire win_eoj_pop;
  output wire [HW_DATA_W-1:0] win_data;
  output wire [LIST_W-1:0] win_list;
  output wire [WIN_COUNT_W-1:0] win_count;
  output wire [HW_SLOT_W-1:0] win_slot;
  output wire [HW_DOFF_W-1:0] win_head_doff;
  output wire [HW_SOFF_W-1:0] win_head_soff;
  output wire win_soff_ok;
  output wire win_eoj;
  output wire [HW_SLOT_W-1:0] win_eoj_slot;
  output wire [HW_SOFF_W-1:0] win_eoj_soff;
  output wire [HW_DOFF_W-1:0] win_eoj_doff;
  output wire win_beat_valid;
  output wire [HW_SLOT_W-1:0] win_beat_slot;
  output wire win_held;
  output wire [HW_SLOT_W-1:0] win_spare_slot;

  // input beat slice
  wire beat_valid;
  wire [HW_DATA_W-1:0] beat_data;
  wire [6:0] beat_bytes;
  wire [HW_SLOT_W-1:0] beat_slot;
  wire beat_eoj;
  wire [HW_SOFF_W-1:0] beat_soff;
  wire [HW_DOFF_W-1:0] beat_doff;

  // byte window, byte 0 at the head
  reg [WIN_W-1:0] win_q;
  reg [WIN_COUNT_W-1:0] count_q;
  reg [HW_SLOT_W-1:0] slot_q;
  reg [HW_DOFF_W-1:0] head_doff_q;
  reg first_q;
  reg [HW_SOFF_W-1:0] last_soff_q;
  reg [HW_SOFF_W-1:0] head_soff_q;

  wire beat_killed = beat_valid && job_kill[beat_slot];
  wire window_killed = job_kill[slot_q] && !first_q;
  wire sb_drop = job_kill[sb_slot];

  // chunk transitions
  // 64 entries, so that a window stalled on one-byte chunks still holds a whole group
  wire trans_in_ready;
  wire trans_out_valid;
  wire [TRANS_W-1:0] trans_out_data;
  // the fill level is not needed, in_ready gates the push
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRANS_DEPTH_W:0] trans_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire new_chunk = first_q || (beat_soff != last_soff_q);
  wire trans_room = trans_in_ready || !new_chunk;

  wire absorb = beat_valid && !beat_eoj && !beat_killed && (count_q <= WIN_ROOM) && trans_room;
  wire beat_take = absorb || (win_eoj_pop && beat_valid);
  wire sb_load = sb_valid && !sb_drop;
  reg [HW_SLOT_W-1:0] spare_slot_q;

  // beat capture, bytes past sb_bytes cleared
  wire [HW_DATA_W-1:0] sb_mask = ~({HW_DATA_W{1'b1}} << {sb_bytes, 3'b000});

  hw_skid #(
      .WIDTH(BEAT_W)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sb_load),
      .in_ready (sb_ready),
      .in_data  ({sb_data & sb_mask, sb_bytes, sb_slot, sb_eoj, sb_chunk_off, sb_dec_off}),
      .out_valid(beat_valid),
      .out_ready(beat_take || beat_killed),
      .out_data ({beat_data, beat_bytes, beat_slot, beat_eoj, beat_soff, beat_doff})
  );

  // the newest beat sits in the spare whenever the spare is full
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_slot_q <= {HW_SLOT_W{1'b0}};
    end else if (sb_load && sb_ready) begin
      spare_slot_q <= sb_slot;
    end
  end

  // join and shift
  wire [WIN_W-1:0] win_mask = ~({WIN_W{1'b1}} << {count_q, 3'b000});
  // a beat is only absorbed at 128 bytes or fewer, so the joined bytes always fit the window
  wire [WIN_W-1:0] beat_placed = {{(WIN_W - HW_DATA_W) {1'b0}}, beat_data} << {count_q, 3'b000};
  wire [WIN_W-1:0] joined = (win_q & win_mask) | (absorb ? beat_placed : {WIN_W{1'b0}});
  wire [WIN_W-1:0] shifted = joined >> {win_consume, 3'b000};
  wire [WIN_COUNT_W-1:0] count_in = absorb ? {1'b0, beat_bytes} : {WIN_COUNT_W{1'b0}};

  always @(posedge clk) begin
    win_q <= shifted;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {WIN_COUNT_W{1'b0}};
      slot_q <= {HW_SLOT_W{1'b0}};
      first_q <= 1'b1;
      last_soff_q <= {HW_SOFF_W{1'b0}};
      head_doff_q <= {HW_DOFF_W{1'b0}};
    end else if (window_killed) begin
      count_q <= {WIN_COUNT_W{1'b0}};
      first_q <= 1'b1;
    end else begin
      count_q <= count_q - {1'b0, win_consume} + count_in;
      if (absorb) begin
        slot_q <= beat_slot;
        first_q <= 1'b0;
        last_soff_q <= beat_soff;
      end else if (win_eoj_pop) begin
        first_q <= 1'b1;
      end
      if (absorb && first_q) begin
        head_doff_q <= beat_doff;
      end else begin
        head_doff_q <= head_doff_q + {{(HW_DOFF_W - 7) {1'b0}}, win_consume};
      end
    end
  end

  // chunk offset of the head byte
  // a transition is popped once the head reaches its first byte. The compare uses the low
  // 16 offset bits because an entry never lags the head by more than 64 pops of 64 bytes.
  wire [TRANS_START_W-1:0] trans_start = trans_out_data[HW_SOFF_W+:TRANS_START_W];
  wire [TRANS_START_W-1:0] trans_behind = head_doff_q[TRANS_START_W-1:0] - trans_start;
  wire trans_reached = trans_out_valid && !trans_behind[TRANS_START_W-1];
  wire trans_flush = window_killed || win_eoj_pop;
  wire trans_push = absorb && new_chunk;

  hw_fifo #(
      .WIDTH  (TRANS_W),
      .DEPTH  (TRANS_DEPTH),
      .DEPTH_W(TRANS_DEPTH_W)
  ) u_trans (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(trans_flush),
      .in_valid  (trans_push),
      .in_ready  (trans_in_ready),
      .in_data   ({beat_doff[TRANS_START_W-1:0], beat_soff}),
      .out_valid (trans_out_valid),
      .out_ready (trans_reached),
      .out_data  (trans_out_data),
      .fifo_count(trans_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_soff_q <= {HW_SOFF_W{1'b0}};
    end else if (trans_reached && !trans_flush) begin
      head_soff_q <= trans_out_data[HW_SOFF_W-1:0];
    end
  end

  assign win_data = win_q[HW_DATA_W-1:0];
  assign win_list = win_q[LIST_W-1:0];
  assign win_count = count_q;
  assign win_slot = slot_q;
  assign win_head_doff = head_doff_q;
  assign win_head_soff = head_soff_q;
  assign win_soff_ok = !trans_reached;
  assign win_eoj = beat_valid && beat_eoj && !beat_killed;
  assign win_eoj_slot = beat_slot;
  assign win_eoj_soff = beat_soff;
  assign win_eoj_doff = beat_doff;
  assign win_beat_valid = beat_valid;
  assign win_beat_slot = beat_slot;
  assign win_held = (count_q != {WIN_COUNT_W{1'b0}}) || trans_out_valid;
  assign win_spare_slot = spare_slot_q;

endmodule
