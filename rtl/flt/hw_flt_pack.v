module hw_flt_pack (
    clk,
    rst_n,
    pk_valid,
    pk_ready,
    pk_data,
    pk_count,
    pk_slot,
    pk_eoj,
    pk_values,
    job_width,
    job_kill,
    bt_valid,
    bt_ready,
    bt_data,
    bt_bytes,
    bt_slot,
    bt_eoj,
    bt_values,
    bt_rows,
    pack_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam LANE_BYTES = HW_VALUE_W / 8;
  localparam TOKEN_BYTES = HW_LANES * LANE_BYTES;
  localparam TOKEN_BYTES_W = 8;
  localparam ROTATE_BYTES = TOKEN_BYTES + HW_BEAT_BYTES;
  localparam ROTATE_W = ROTATE_BYTES * 8;
  localparam SPAN_BYTES = ROTATE_BYTES + HW_BEAT_BYTES;
  localparam SPAN_W = SPAN_BYTES * 8;
  localparam FILL_W = 9;

  input wire clk;
  input wire rst_n;
  input wire pk_valid;
  output wire pk_ready;
  input wire [LANES_W-1:0] pk_data;
  input wire [HW_LANE_CNT_W-1:0] pk_count;
  input wire [HW_SLOT_W-1:0] pk_slot;
  input wire pk_eoj;
  input wire [HW_COUNT_W-1:0] pk_values;
  input wire [HW_SLOTS*2-1:0] job_width;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire bt_valid;
  input wire bt_ready;
  output wire [HW_DATA_W-1:0] bt_data;
  output wire [6:0] bt_bytes;
  output wire [HW_SLOT_W-1:0] bt_slot;
  output wire bt_eoj;
  output wire [HW_COUNT_W-1:0] bt_values;
  output wire [HW_COUNT_W-1:0] bt_rows;
  output wire [HW_SLOTS-1:0] pack_busy;

  // compact the lanes to w/8 bytes each
  wire [1:0] pk_width;
  wire width_is_8;
  wire width_is_16;
  wire width_is_32;
  wire [HW_LANES-1:0] pk_lane_active;
  wire [LANES_W-1:0] pk_compact;
  reg [TOKEN_BYTES_W-1:0] pk_bytes;

  assign pk_width = job_width[pk_slot*2+:2];
  assign width_is_8 = (pk_width == WIDTH_8);
  assign width_is_16 = (pk_width == WIDTH_16);
  assign width_is_32 = (pk_width == WIDTH_32);

  always @(*) begin
    case (pk_width)
      WIDTH_8:  pk_bytes = {3'd0, pk_count};
      WIDTH_16: pk_bytes = {2'd0, pk_count, 1'b0};
      WIDTH_32: pk_bytes = {1'b0, pk_count, 2'd0};
      default:  pk_bytes = {pk_count, 3'd0};
    endcase
  end

  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_active
      assign pk_lane_active[i] = (pk_count > i);
    end

    for (i = 0; i < TOKEN_BYTES; i = i + 1) begin : g_compact
      wire [7:0] byte_8;
      wire [7:0] byte_16;
      wire [7:0] byte_32;
      wire [7:0] byte_64;
      wire live_8;
      wire live_16;
      wire live_32;
      wire live_64;
      wire [7:0] byte_any;
      wire byte_live;

      if (i < HW_LANES) begin : g_has_8
        assign byte_8 = pk_data[i*HW_VALUE_W+:8];
        assign live_8 = pk_lane_active[i];
      end else begin : g_no_8
        assign byte_8 = 8'd0;
        assign live_8 = 1'b0;
      end

      if (i < 2 * HW_LANES) begin : g_has_16
        assign byte_16 = pk_data[(i/2)*HW_VALUE_W+(i%2)*8+:8];
        assign live_16 = pk_lane_active[i/2];
      end else begin : g_no_16
        assign byte_16 = 8'd0;
        assign live_16 = 1'b0;
      end

      if (i < 4 * HW_LANES) begin : g_has_32
        assign byte_32 = pk_data[(i/4)*HW_VALUE_W+(i%4)*8+:8];
        assign live_32 = pk_lane_active[i/4];
      end else begin : g_no_32
        assign byte_32 = 8'd0;
        assign live_32 = 1'b0;
      end

      assign byte_64 = pk_data[i*8+:8];
      assign live_64 = pk_lane_active[i/8];

      // steer first, then clear the bytes past the token
      assign byte_any = width_is_8 ? byte_8 : width_is_16 ? byte_16 : width_is_32 ? byte_32 : byte_64;
      assign byte_live = width_is_8 ? live_8 : width_is_16 ? live_16 : width_is_32 ? live_32 : live_64;

      assign pk_compact[i*8+:8] = byte_any & {8{byte_live}};
    end
  endgenerate

  // byte position of each token within its beat
  reg [HW_BEAT_W-1:0] run_offset_q;
  reg [HW_COUNT_W-1:0] run_rows_q;
  reg [HW_SLOT_W-1:0] run_slot_q;
  wire run_kill;
  wire [HW_BEAT_W-1:0] run_offset;
  wire [HW_COUNT_W-1:0] run_rows;
  wire [ROTATE_W-1:0] rotate_data;
  wire rt_ready;
  wire rt_load;

  assign run_kill = job_kill[run_slot_q];
  assign run_offset = run_kill ? {HW_BEAT_W{1'b0}} : run_offset_q;
  assign run_rows = run_kill ? {HW_COUNT_W{1'b0}} : run_rows_q;
  assign rotate_data = {{(ROTATE_W - LANES_W) {1'b0}}, pk_compact} << {run_offset, 3'b000};
  assign rt_load = pk_valid && rt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_offset_q <= {HW_BEAT_W{1'b0}};
      run_rows_q   <= {HW_COUNT_W{1'b0}};
      run_slot_q   <= {HW_SLOT_W{1'b0}};
    end else if (rt_load && pk_eoj) begin
      run_offset_q <= {HW_BEAT_W{1'b0}};
      run_rows_q   <= {HW_COUNT_W{1'b0}};
    end else if (rt_load) begin
      run_offset_q <= run_offset + pk_bytes[HW_BEAT_W-1:0];
      run_rows_q   <= run_rows + {{(HW_COUNT_W - HW_LANE_CNT_W) {1'b0}}, pk_count};
      run_slot_q   <= pk_slot;
    end else if (run_kill) begin
      run_offset_q <= {HW_BEAT_W{1'b0}};
      run_rows_q   <= {HW_COUNT_W{1'b0}};
    end
  end

  // rotated token
  reg rt_valid_s1;
  reg [HW_SLOT_W-1:0] rt_slot_s1;
  reg rt_eoj_s1;
  reg [TOKEN_BYTES_W-1:0] rt_bytes_s1;
  reg [HW_BEAT_W-1:0] rt_offset_s1;
  reg [ROTATE_W-1:0] rt_data_s1;
  reg [HW_COUNT_W-1:0] rt_values_s1;
  reg [HW_COUNT_W-1:0] rt_rows_s1;
  wire rt_consume;

  assign rt_ready = !rt_valid_s1 || rt_consume;
  assign pk_ready = rt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_s1 <= 1'b0;
      rt_slot_s1  <= {HW_SLOT_W{1'b0}};
      rt_eoj_s1   <= 1'b0;
      rt_bytes_s1 <= {TOKEN_BYTES_W{1'b0}};
    end else if (rt_load) begin
      rt_valid_s1 <= 1'b1;
      rt_slot_s1  <= pk_slot;
      rt_eoj_s1   <= pk_eoj;
      rt_bytes_s1 <= pk_bytes;
    end else if (rt_consume) begin
      rt_valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rt_load) begin
      rt_offset_s1 <= run_offset;
      rt_data_s1   <= rotate_data;
      rt_values_s1 <= pk_values;
      rt_rows_s1   <= run_rows;
    end
  end

  // accumulator, emits one beat per cycle while it holds 64 bytes or more
  reg [SPAN_W-1:0] acc_data_q;
  reg [FILL_W-1:0] acc_fill_q;
  reg [HW_SLOT_W-1:0] acc_slot_q;

  wire acc_drop;
  wire acc_full;
  wire rt_kill;
  wire rt_live_data;
  wire rt_live_eoj;
  wire push_full;
  wire push_partial;
  wire push_eoj;
  wire [FILL_W-1:0] acc_after;
  wire acc_room;
  wire acc_accept;
  wire [SPAN_W-1:0] acc_shifted;
  wire acc_high;
  wire [HW_BEAT_BYTES-1:0] offset_waiting;
  wire [2*HW_BEAT_BYTES-1:0] acc_waiting;
  wire [SPAN_W-1:0] rt_placed;
  wire [SPAN_W-1:0] acc_merged;

  assign acc_drop = (acc_fill_q != {FILL_W{1'b0}}) && job_kill[acc_slot_q];
  assign acc_full = (acc_fill_q >= HW_BEAT_BYTES);
  assign rt_kill = rt_valid_s1 && job_kill[rt_slot_s1];
  assign rt_live_data = rt_valid_s1 && !rt_kill && !rt_eoj_s1 && !acc_drop;
  assign rt_live_eoj = rt_valid_s1 && !rt_kill && rt_eoj_s1 && !acc_drop && !acc_full;

  assign push_full = acc_full && !acc_drop;
  assign push_partial = rt_live_eoj && (acc_fill_q != {FILL_W{1'b0}});
  assign push_eoj = rt_live_eoj && (acc_fill_q == {FILL_W{1'b0}});

  assign acc_after = (push_full && bt_ready) ? acc_fill_q - HW_BEAT_BYTES[FILL_W-1:0] : acc_fill_q;
  // take a token while under two beats wait, so that a token longer than a beat does not stall
  // the next one while the port drains a beat per cycle
  assign acc_room = (acc_after < 2 * HW_BEAT_BYTES);
  assign acc_accept = rt_live_data && acc_room;
  // a token with no selected value adds nothing, so it passes while the accumulator is full
  assign rt_consume = rt_kill || (push_eoj && bt_ready) ||
      (rt_live_data && (acc_room || (rt_bytes_s1 == {TOKEN_BYTES_W{1'b0}})));

  assign acc_shifted = (push_full && bt_ready) ? (acc_data_q >> HW_DATA_W) : acc_data_q;

  // a token starts at its own offset, one beat up while a full beat waits below it, and the
  // bytes below it are still waiting in the accumulator
  assign acc_high = (acc_after >= HW_BEAT_BYTES);
  assign offset_waiting = ~({HW_BEAT_BYTES{1'b1}} << rt_offset_s1);
  assign acc_waiting = acc_high ? {offset_waiting, {HW_BEAT_BYTES{1'b1}}} :
      {{HW_BEAT_BYTES{1'b0}}, offset_waiting};
  assign rt_placed = acc_high ? {rt_data_s1, {HW_DATA_W{1'b0}}} : {{HW_DATA_W{1'b0}}, rt_data_s1};

  generate
    for (i = 0; i < SPAN_BYTES; i = i + 1) begin : g_merge
      if (i < 2 * HW_BEAT_BYTES) begin : g_low
        assign acc_merged[i*8+:8] = acc_waiting[i] ? acc_shifted[i*8+:8] : rt_placed[i*8+:8];
      end else begin : g_high
        assign acc_merged[i*8+:8] = rt_placed[i*8+:8];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_fill_q <= {FILL_W{1'b0}};
      acc_slot_q <= {HW_SLOT_W{1'b0}};
    end else if (acc_drop || (push_partial && bt_ready)) begin
      acc_fill_q <= {FILL_W{1'b0}};
    end else if (acc_accept) begin
      acc_fill_q <= acc_after + rt_bytes_s1;
      acc_slot_q <= rt_slot_s1;
    end else begin
      acc_fill_q <= acc_after;
    end
  end

  always @(posedge clk) begin
    if (acc_accept) begin
      acc_data_q <= acc_merged;
    end else if (push_full && bt_ready) begin
      acc_data_q <= acc_shifted;
    end
  end

  // beats
  assign bt_valid = push_full || push_partial || push_eoj;
  assign bt_data = acc_data_q[HW_DATA_W-1:0] & {HW_DATA_W{!push_eoj}};
  assign bt_bytes = push_full ? HW_BEAT_BYTES[6:0] : push_partial ? acc_fill_q[6:0] : 7'd0;
  assign bt_slot = push_eoj ? rt_slot_s1 : acc_slot_q;
  assign bt_eoj = push_eoj;
  // the totals only mean something on the end-of-job token, and are zero before it so that
  // a waiting beat holds while the next token loads behind it
  assign bt_values = rt_values_s1 & {HW_COUNT_W{push_eoj}};
  assign bt_rows = rt_rows_s1 & {HW_COUNT_W{push_eoj}};

  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign pack_busy[s] = (rt_valid_s1 && (rt_slot_s1 == s)) ||
          ((acc_fill_q != {FILL_W{1'b0}}) && (acc_slot_q == s)) ||
          (((run_offset_q != {HW_BEAT_W{1'b0}}) || (run_rows_q != {HW_COUNT_W{1'b0}})) &&
           (run_slot_q == s));
    end
  endgenerate

endmodule
