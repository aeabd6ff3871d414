module hw_inf_line (
    clk,
    rst_n,
    ln_close,
    ln_room,
    in_push,
    in_data,
    in_count,
    in_last,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    ln_empty,
    ln_last_pushed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = HW_LINE_W + HW_LINE_BYTES_W + 1;
  localparam [HW_LINE_BYTES_W-1:0] FULL = HW_LINE_BYTES;

  input wire clk;
  input wire rst_n;
  input wire ln_close;
  output wire ln_room;
  input wire in_push;
  input wire [63:0] in_data;
  input wire [3:0] in_count;
  input wire in_last;
  output wire pl_valid;
  input wire pl_ready;
  output wire [HW_LINE_W-1:0] pl_data;
  output wire [HW_LINE_BYTES_W-1:0] pl_bytes;
  output wire pl_last;
  output wire ln_empty;
  output wire ln_last_pushed;

  integer j;

  reg [HW_LINE_W-1:0] ln_line_q;
  reg [HW_LINE_BYTES_W-1:0] ln_fill_q;
  reg ln_close_q;
  wire ln_slice_ready;
  wire [ENTRY_W-1:0] ln_slice_out;

  wire [HW_LINE_BYTES_W:0] ln_total = {1'b0, ln_fill_q} + {{(HW_LINE_BYTES_W - 3) {1'b0}}, in_count};
  wire ln_full = (ln_fill_q == FULL);
  wire ln_spill = !ln_full && (ln_total > {1'b0, FULL});
  wire [HW_LINE_BYTES_W-1:0] ln_head_room = FULL - ln_fill_q;

  // bytes placed at the fill point, and the spill into the next line
  reg [HW_LINE_W-1:0] ln_inserted;
  reg [HW_LINE_W-1:0] ln_fresh;
  reg [HW_LINE_BYTES_W-1:0] ln_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] ln_rotate_wide = {in_data, in_data} << {ln_fill_q[2:0], 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] ln_rotated = ln_rotate_wide[127:64];
  wire [7:0] ln_count_mask = ~(8'hff << in_count);
  wire [HW_LINE_BYTES-1:0] ln_place = {{(HW_LINE_BYTES - 8) {1'b0}}, ln_count_mask} << ln_fill_q;

  always @(*) begin
    for (j = 0; j < HW_LINE_BYTES; j = j + 1) begin
      ln_inserted[j*8+:8] = ln_place[j] ? ln_rotated[(j%8)*8+:8] : ln_line_q[j*8+:8];
    end
    ln_fresh = {HW_LINE_W{1'b0}};
    for (j = 0; j < 8; j = j + 1) begin
      ln_offset = ln_full ? j[HW_LINE_BYTES_W-1:0] : j[HW_LINE_BYTES_W-1:0] + ln_head_room;
      if (ln_offset < {4'd0, in_count}) begin
        ln_fresh[j*8+:8] = in_data[ln_offset[2:0]*8+:8];
      end
    end
  end

  // a 0-byte line carries zeros, since the line register may never have been written
  wire [HW_LINE_W-1:0] ln_last_line = (ln_fill_q == {HW_LINE_BYTES_W{1'b0}}) ? {HW_LINE_W{1'b0}} :
      ln_line_q;
  wire ln_take = in_push && !ln_close_q;
  wire ln_push_data = ln_take && !in_last && (ln_full || ln_spill) && (in_count != 4'd0);
  wire ln_push_last = ln_take && in_last;
  wire ln_push_close = ln_close_q && ln_slice_ready;
  wire ln_push = ln_push_data || ln_push_last || ln_push_close;
  wire [ENTRY_W-1:0] ln_entry = ln_push_close ? {{HW_LINE_W{1'b0}}, {HW_LINE_BYTES_W{1'b0}}, 1'b1} :
      (ln_push_last ? {ln_last_line, ln_fill_q, 1'b1} :
      {(ln_full ? ln_line_q : ln_inserted), FULL, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_fill_q  <= {HW_LINE_BYTES_W{1'b0}};
      ln_close_q <= 1'b0;
    end else if (ln_close) begin
      ln_fill_q  <= {HW_LINE_BYTES_W{1'b0}};
      ln_close_q <= 1'b1;
    end else begin
      if (ln_push_close) begin
        ln_close_q <= 1'b0;
      end
      if (ln_push_last) begin
        ln_fill_q <= {HW_LINE_BYTES_W{1'b0}};
      end else if (ln_take) begin
        if (ln_full) begin
          ln_fill_q <= (in_count == 4'd0) ? ln_fill_q : {4'd0, in_count};
        end else if (ln_spill) begin
          ln_fill_q <= ln_total[HW_LINE_BYTES_W-1:0] - FULL;
        end else begin
          ln_fill_q <= ln_total[HW_LINE_BYTES_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ln_take && !in_last && (in_count != 4'd0)) begin
      ln_line_q <= (ln_full || ln_spill) ? ln_fresh : ln_inserted;
    end
  end

  // lines leave through a register slice, so the port is driven from flops
  hw_skid #(
      .WIDTH(ENTRY_W)
  ) u_out_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ln_push),
      .in_ready (ln_slice_ready),
      .in_data  (ln_entry),
      .out_valid(pl_valid),
      .out_ready(pl_ready),
      .out_data (ln_slice_out)
  );

  assign pl_data = ln_slice_out[ENTRY_W-1-:HW_LINE_W];
  assign pl_bytes = ln_slice_out[1+:HW_LINE_BYTES_W];
  assign pl_last = ln_slice_out[0];
  assign ln_room = ln_slice_ready && !ln_close_q;
  assign ln_empty = !pl_valid && !ln_close_q;
  assign ln_last_pushed = (ln_push_last || ln_push_close) && ln_slice_ready;

endmodule
