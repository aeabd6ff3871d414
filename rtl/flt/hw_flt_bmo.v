module hw_flt_bmo (
    clk,
    rst_n,
    bm_valid,
    bm_ready,
    bm_select,
    bm_count,
    bm_row,
    bm_slot,
    bm_eoj,
    job_kill,
    bb_valid,
    bb_ready,
    bb_data,
    bb_bytes,
    bb_slot,
    bb_eoj,
    bmo_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_ROW_W = 9;
  localparam WORD_ROW_W = 6;
  localparam BEAT_WORD_W = 3;
  localparam BEAT_WORDS = HW_DATA_W / HW_VALUE_W;
  localparam LAST_WORD = BEAT_WORDS - 1;
  localparam FIELD_W = HW_VALUE_W + HW_LANES;

  // bitmap slice fields
  localparam BEAT_DATA_LSB = 0;
  localparam BEAT_BYTES_LSB = BEAT_DATA_LSB + HW_DATA_W;
  localparam BEAT_EOJ_BIT = BEAT_BYTES_LSB + 7;
  localparam BEAT_W = BEAT_EOJ_BIT + 1;

  input wire clk;
  input wire rst_n;
  input wire bm_valid;
  output wire bm_ready;
  input wire [HW_LANES-1:0] bm_select;
  input wire [HW_LANE_CNT_W-1:0] bm_count;
  input wire [BEAT_ROW_W-1:0] bm_row;
  input wire [HW_SLOT_W-1:0] bm_slot;
  input wire bm_eoj;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire bb_valid;
  input wire bb_ready;
  output wire [HW_DATA_W-1:0] bb_data;
  output wire [6:0] bb_bytes;
  output wire [HW_SLOT_W-1:0] bb_slot;
  output wire bb_eoj;
  output wire [HW_SLOTS-1:0] bmo_busy;

  genvar j;
  genvar s;

  // stage 1, the token's bits moved to their place in a 64-bit word
  reg fd_valid_s1;
  reg [HW_SLOT_W-1:0] fd_slot_s1;
  reg fd_eoj_s1;
  reg [FIELD_W-1:0] fd_bits_s1;
  reg [BEAT_WORD_W-1:0] fd_word_s1;
  reg fd_ends_s1;
  reg fd_partial_s1;
  reg [6:0] fd_bytes_s1;

  wire [BEAT_ROW_W:0] bm_row_end;
  wire [FIELD_W-1:0] bm_bits;
  wire fd_kill;
  wire fd_fire;
  wire fd_load;

  assign bm_row_end = {1'b0, bm_row} + {{(BEAT_ROW_W + 1 - HW_LANE_CNT_W) {1'b0}}, bm_count};
  assign bm_bits = {{(FIELD_W - HW_LANES) {1'b0}}, bm_select} << bm_row[WORD_ROW_W-1:0];

  assign fd_kill = job_kill[fd_slot_s1];
  assign bm_ready = !fd_valid_s1 || fd_fire;
  assign fd_load = bm_valid && bm_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_valid_s1 <= 1'b0;
      fd_slot_s1  <= {HW_SLOT_W{1'b0}};
      fd_eoj_s1   <= 1'b0;
    end else if (fd_load) begin
      fd_valid_s1 <= 1'b1;
      fd_slot_s1  <= bm_slot;
      fd_eoj_s1   <= bm_eoj;
    end else if (fd_fire) begin
      fd_valid_s1 <= 1'b0;
    end
  end

  // for the end of job, the row is the job's row total
  always @(posedge clk) begin
    if (fd_load) begin
      fd_bits_s1    <= bm_bits;
      fd_word_s1    <= bm_row[WORD_ROW_W+:BEAT_WORD_W];
      fd_ends_s1    <= bm_row_end[BEAT_ROW_W];
      fd_partial_s1 <= (bm_row != {BEAT_ROW_W{1'b0}});
      fd_bytes_s1   <= {1'b0, bm_row[BEAT_ROW_W-1:3]} + {6'd0, |bm_row[2:0]};
    end
  end

  // beat being filled
  reg [HW_DATA_W-1:0] acc_q;
  reg acc_live_q;
  reg [HW_SLOT_W-1:0] acc_slot_q;
  reg eoj_phase_q;

  wire acc_use;
  wire [HW_DATA_W-1:0] acc_base;
  wire [HW_DATA_W-1:0] acc_merged;
  wire [HW_DATA_W-1:0] acc_carry;
  wire fd_live;
  wire push_full;
  wire push_partial;
  wire push_eoj;
  wire push;
  wire push_ready;
  wire merge;

  assign acc_use  = acc_live_q && !job_kill[acc_slot_q];
  assign acc_base = acc_q & {HW_DATA_W{acc_use}};

  generate
    for (j = 0; j < BEAT_WORDS; j = j + 1) begin : g_merge
      wire [HW_VALUE_W-1:0] low_part = (fd_word_s1 == j) ? fd_bits_s1[HW_VALUE_W-1:0] : {HW_VALUE_W{1'b0}};

      if (j > 0) begin : g_spill
        wire [HW_VALUE_W-1:0] high_part = (fd_word_s1 == j - 1) ?
            {{(HW_VALUE_W - HW_LANES) {1'b0}}, fd_bits_s1[FIELD_W-1:HW_VALUE_W]} : {HW_VALUE_W{1'b0}};

        assign acc_merged[j*HW_VALUE_W+:HW_VALUE_W] = acc_base[j*HW_VALUE_W+:HW_VALUE_W] | low_part | high_part;
        assign acc_carry[j*HW_VALUE_W+:HW_VALUE_W] = {HW_VALUE_W{1'b0}};
      end else begin : g_first
        assign acc_merged[j*HW_VALUE_W+:HW_VALUE_W] = acc_base[j*HW_VALUE_W+:HW_VALUE_W] | low_part;
        assign acc_carry[j*HW_VALUE_W+:HW_VALUE_W] = (fd_word_s1 == LAST_WORD[BEAT_WORD_W-1:0]) ?
            {{(HW_VALUE_W - HW_LANES) {1'b0}}, fd_bits_s1[FIELD_W-1:HW_VALUE_W]} : {HW_VALUE_W{1'b0}};
      end
    end
  endgenerate

  // a partial last beat goes out ahead of the end-of-job token, one per cycle
  assign fd_live = fd_valid_s1 && !fd_kill;
  assign push_full = fd_live && !fd_eoj_s1 && fd_ends_s1;
  assign push_partial = fd_live && fd_eoj_s1 && fd_partial_s1 && !eoj_phase_q;
  assign push_eoj = fd_live && fd_eoj_s1 && (!fd_partial_s1 || eoj_phase_q);
  assign push = push_full || push_partial || push_eoj;
  assign merge = fd_live && !fd_eoj_s1 && (!fd_ends_s1 || push_ready);
  assign fd_fire = fd_valid_s1 && (fd_kill || merge || (push_eoj && push_ready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_live_q  <= 1'b0;
      acc_slot_q  <= {HW_SLOT_W{1'b0}};
      eoj_phase_q <= 1'b0;
    end else begin
      if (merge) begin
        acc_live_q <= 1'b1;
        acc_slot_q <= fd_slot_s1;
      end else if (!acc_use || (push_eoj && push_ready)) begin
        acc_live_q <= 1'b0;
      end

      if (fd_kill || (push_eoj && push_ready)) begin
        eoj_phase_q <= 1'b0;
      end else if (push_partial && push_ready) begin
        eoj_phase_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (merge) begin
      acc_q <= fd_ends_s1 ? acc_carry : acc_merged;
    end
  end

  // bitmap slice
  wire [HW_DATA_W-1:0] push_data;
  wire [6:0] push_bytes;
  wire [BEAT_W-1:0] beat_out;
  wire [HW_SLOTS-1:0] beat_busy;

  assign push_data  = push_full ? acc_merged : push_partial ? acc_base : {HW_DATA_W{1'b0}};
  assign push_bytes = push_full ? HW_BEAT_BYTES[6:0] : push_partial ? fd_bytes_s1 : 7'd0;

  hw_flt_slice #(
      .WIDTH(BEAT_W)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_kill  (job_kill),
      .in_valid  (push),
      .in_ready  (push_ready),
      .in_data   ({push_eoj, push_bytes, push_data}),
      .in_slot   (fd_slot_s1),
      .out_valid (bb_valid),
      .out_ready (bb_ready),
      .out_data  (beat_out),
      .out_slot  (bb_slot),
      .slice_busy(beat_busy)
  );

  assign bb_data  = beat_out[BEAT_DATA_LSB+:HW_DATA_W];
  assign bb_bytes = beat_out[BEAT_BYTES_LSB+:7];
  assign bb_eoj   = beat_out[BEAT_EOJ_BIT];

  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign bmo_busy[s] = (fd_valid_s1 && (fd_slot_s1 == s)) || (acc_live_q && (acc_slot_q == s)) ||
          beat_busy[s];
    end
  endgenerate

endmodule
