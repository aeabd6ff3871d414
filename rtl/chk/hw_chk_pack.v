module hw_chk_pack (
    clk,
    rst_n,
    fr_valid,
    fr_data,
    fr_shift,
    fr_fill,
    fr_end,
    fr_last,
    fr_lines,
    fr_slot,
    pk_close,
    pk_close_slot,
    pk_rot_busy,
    pk_credit_ok,
    pk_busy,
    bp_valid,
    bp_ready,
    bp_data,
    bp_bytes,
    bp_last,
    pk_credit,
    pk_head_valid,
    pk_head_slot,
    pk_push,
    pk_push_ready
);

  // shared definitions, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_FILL_W = 7;
  localparam OUT_DEPTH = 4;
  localparam OUT_DEPTH_W = 2;
  localparam CREDIT_W = 3;
  localparam OUT_W = HW_LINE_W + HW_LINE_BYTES_W + 1 + HW_SLOT_W;
  localparam [HW_LINE_BYTES_W-1:0] LINE_FULL = 8'd128;

  input wire clk;
  input wire rst_n;
  input wire fr_valid;
  input wire [HW_DATA_W-1:0] fr_data;
  input wire [HW_BEAT_W-1:0] fr_shift;
  input wire [LINE_FILL_W-1:0] fr_fill;
  input wire [LINE_FILL_W:0] fr_end;
  input wire fr_last;
  input wire [1:0] fr_lines;
  input wire [HW_SLOT_W-1:0] fr_slot;
  input wire pk_close;
  input wire [HW_SLOT_W-1:0] pk_close_slot;
  output wire pk_rot_busy;
  output wire pk_credit_ok;
  output wire [HW_SLOTS-1:0] pk_busy;
  output wire bp_valid;
  input wire bp_ready;
  output wire [HW_LINE_W-1:0] bp_data;
  output wire [HW_LINE_BYTES_W-1:0] bp_bytes;
  output wire bp_last;
  output wire [CREDIT_W-1:0] pk_credit;
  output wire pk_head_valid;
  output wire [HW_SLOT_W-1:0] pk_head_slot;
  output wire pk_push;
  output wire pk_push_ready;

  genvar k;
  integer s;

  // rotate so that byte k of the result lands at line byte k and k + 64
  wire [HW_DATA_W-1:0] pk_rotated;

  generate
    for (k = 0; k < HW_BEAT_BYTES; k = k + 1) begin : g_rot
      localparam [HW_BEAT_W-1:0] BYTE_INDEX = k;
      wire [HW_BEAT_W-1:0] source = fr_shift + BYTE_INDEX;
      assign pk_rotated[k*8+:8] = fr_data[{source, 3'b000}+:8];
    end
  endgenerate

  reg pk_rot_valid_q;
  reg [HW_DATA_W-1:0] pk_rot_data_q;
  reg [LINE_FILL_W-1:0] pk_rot_fill_q;
  reg [LINE_FILL_W:0] pk_rot_end_q;
  reg pk_rot_last_q;
  reg [HW_SLOT_W-1:0] pk_rot_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rot_valid_q <= 1'b0;
    end else begin
      pk_rot_valid_q <= fr_valid;
    end
  end

  always @(posedge clk) begin
    if (fr_valid) begin
      pk_rot_data_q <= pk_rotated;
      pk_rot_fill_q <= fr_fill;
      pk_rot_end_q  <= fr_end;
      pk_rot_last_q <= fr_last;
      pk_rot_slot_q <= fr_slot;
    end
  end

  // merge into the line
  reg [HW_LINE_W-1:0] pk_line_q;
  reg pk_pend_valid_q;
  reg [HW_LINE_BYTES_W-1:0] pk_pend_bytes_q;
  reg [HW_SLOT_W-1:0] pk_pend_slot_q;
  wire [HW_LINE_W-1:0] pk_merged;

  generate
    for (k = 0; k < HW_LINE_BYTES; k = k + 1) begin : g_merge
      localparam [LINE_FILL_W:0] LINE_INDEX = k;
      assign pk_merged[k*8+:8] = (LINE_INDEX >= {1'b0, pk_rot_fill_q}) ?
          pk_rot_data_q[(k%HW_BEAT_BYTES)*8+:8] : pk_line_q[k*8+:8];
    end
  endgenerate

  wire pk_complete = pk_rot_end_q[LINE_FILL_W] || pk_rot_last_q;
  wire pk_overflow = pk_rot_end_q[LINE_FILL_W] && (|pk_rot_end_q[LINE_FILL_W-1:0]);
  wire pk_spill = pk_rot_valid_q && pk_rot_last_q && pk_overflow;

  // the walker leaves a free cycle after a spilling fragment, so a pending line never meets
  // a new fragment
  reg pk_push_r;
  reg [OUT_W-1:0] pk_push_entry;

  always @(*) begin
    pk_push_r = 1'b0;
    pk_push_entry = {pk_merged, LINE_FULL, 1'b0, pk_rot_slot_q};
    if (pk_pend_valid_q) begin
      pk_push_r = 1'b1;
      pk_push_entry = {pk_line_q, pk_pend_bytes_q, 1'b1, pk_pend_slot_q};
    end else if (pk_rot_valid_q && pk_complete) begin
      pk_push_r = 1'b1;
      if (pk_overflow) begin
        pk_push_entry = {pk_merged, LINE_FULL, 1'b0, pk_rot_slot_q};
      end else begin
        pk_push_entry = {pk_merged, pk_rot_end_q, pk_rot_last_q, pk_rot_slot_q};
      end
    end else if (pk_close) begin
      pk_push_r = 1'b1;
      pk_push_entry = {pk_line_q, {HW_LINE_BYTES_W{1'b0}}, 1'b1, pk_close_slot};
    end
  end

  assign pk_push = pk_push_r;
  assign pk_rot_busy = pk_rot_valid_q || pk_pend_valid_q;

  always @(posedge clk) begin
    if (pk_rot_valid_q) begin
      pk_line_q <= pk_complete ? {pk_rot_data_q, pk_rot_data_q} : pk_merged;
    end
    if (pk_spill) begin
      pk_pend_bytes_q <= {1'b0, pk_rot_end_q[LINE_FILL_W-1:0]};
      pk_pend_slot_q  <= pk_rot_slot_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_pend_valid_q <= 1'b0;
    end else begin
      pk_pend_valid_q <= pk_spill;
    end
  end

  // line fifo
  wire pk_out_valid;
  wire pk_pop;
  wire [OUT_W-1:0] pk_out;
  wire [OUT_DEPTH_W:0] pk_out_count;

  hw_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .DEPTH_W(OUT_DEPTH_W)
  ) u_line (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (pk_push_r),
      .in_ready  (pk_push_ready),
      .in_data   (pk_push_entry),
      .out_valid (pk_out_valid),
      .out_ready (pk_pop),
      .out_data  (pk_out),
      .fifo_count(pk_out_count)
  );

  // lines of a killed chunk still go out, staging drops them and needs the closing line
  wire [HW_SLOT_W-1:0] pk_out_slot = pk_out[HW_SLOT_W-1:0];

  assign pk_pop = pk_out_valid && bp_ready;
  assign bp_valid = pk_out_valid;
  assign bp_data = pk_out[OUT_W-1-:HW_LINE_W];
  assign bp_bytes = pk_out[HW_SLOT_W+1+:HW_LINE_BYTES_W];
  assign bp_last = pk_out[HW_SLOT_W];
  assign pk_head_valid = pk_out_valid;
  assign pk_head_slot = pk_out_slot;

  // credits: lines promised to fragments in flight plus lines queued
  reg [CREDIT_W-1:0] pk_credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_credit_q <= OUT_DEPTH[CREDIT_W-1:0];
    end else begin
      pk_credit_q <= pk_credit_q - (fr_valid ? {1'b0, fr_lines} : {CREDIT_W{1'b0}}) -
          {{(CREDIT_W - 1) {1'b0}}, pk_close} + {{(CREDIT_W - 1) {1'b0}}, pk_pop};
    end
  end

  assign pk_credit = pk_credit_q;
  assign pk_credit_ok = (pk_credit_q >= 3'd2);

  // lines owed per slot
  reg [CREDIT_W-1:0] pk_owed_q[0:HW_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        pk_owed_q[s] <= {CREDIT_W{1'b0}};
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        pk_owed_q[s] <= pk_owed_q[s] +
            ((fr_valid && (fr_slot == s[HW_SLOT_W-1:0])) ? {1'b0, fr_lines} : {CREDIT_W{1'b0}}) +
            {{(CREDIT_W - 1) {1'b0}}, (pk_close && (pk_close_slot == s[HW_SLOT_W-1:0]))} -
            {{(CREDIT_W - 1) {1'b0}}, (pk_pop && (pk_out_slot == s[HW_SLOT_W-1:0]))};
      end
    end
  end

  generate
    for (k = 0; k < HW_SLOTS; k = k + 1) begin : g_busy
      assign pk_busy[k] = (|pk_owed_q[k]) ||
          (pk_rot_valid_q && (pk_rot_slot_q == k)) ||
          (pk_pend_valid_q && (pk_pend_slot_q == k));
    end
  endgenerate

  // the credit check keeps the fifo from filling, which the checker verifies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_DEPTH_W:0] pk_out_count_unused = pk_out_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
