module hw_stg_out #(
    parameter OUT_DEPTH = 4,
    parameter OUT_W     = 2
) (
    clk,
    rst_n,
    job_kill,
    rd_issue_r0,
    rd_issue_slot_r0,
    rd_line_valid_r2,
    rd_line_data_r2,
    rd_line_slot_r2,
    rd_line_eoj_r2,
    rd_line_bytes_r2,
    rd_line_chunk_off_r2,
    rd_line_dec_off_r2,
    out_count,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    out_slot_busy
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = HW_LINE_W / 2;
  localparam ENTRY_W = HW_LINE_W + HW_SLOT_W + 1 + HW_LINE_BYTES_W + HW_SOFF_W + HW_DOFF_W;
  localparam [HW_LINE_BYTES_W-1:0] HALF_BYTES = HW_BEAT_BYTES;
  localparam [HW_DOFF_W-1:0] HALF_OFFSET = HW_BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire rd_issue_r0;
  input wire [HW_SLOT_W-1:0] rd_issue_slot_r0;
  input wire rd_line_valid_r2;
  input wire [HW_LINE_W-1:0] rd_line_data_r2;
  input wire [HW_SLOT_W-1:0] rd_line_slot_r2;
  input wire rd_line_eoj_r2;
  input wire [HW_LINE_BYTES_W-1:0] rd_line_bytes_r2;
  input wire [HW_SOFF_W-1:0] rd_line_chunk_off_r2;
  input wire [HW_DOFF_W-1:0] rd_line_dec_off_r2;
  output wire [OUT_W:0] out_count;
  output wire sb_valid;
  input wire sb_ready;
  output wire [HW_DATA_W-1:0] sb_data;
  output wire [6:0] sb_bytes;
  output wire [HW_SLOT_W-1:0] sb_slot;
  output wire sb_eoj;
  output wire [HW_SOFF_W-1:0] sb_chunk_off;
  output wire [HW_DOFF_W-1:0] sb_dec_off;
  output wire [HW_SLOTS-1:0] out_slot_busy;

  reg                           out_valid_q;
  reg     [      HW_DATA_W-1:0] out_data_q;
  reg     [                6:0] out_bytes_q;
  reg     [      HW_SLOT_W-1:0] out_slot_q;
  reg                           out_eoj_q;
  reg     [      HW_SOFF_W-1:0] out_chunk_off_q;
  reg     [      HW_DOFF_W-1:0] out_dec_off_q;
  reg                           out_half_q;
  reg     [            OUT_W:0] out_pending_q      [0:HW_SLOTS-1];

  // free-running push is safe: the reader issues only against free fifo space
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          out_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          out_fifo_valid;
  wire    [        ENTRY_W-1:0] out_fifo_data;
  wire                          out_fifo_pop;

  wire    [      HW_LINE_W-1:0] out_line;
  wire    [      HW_SLOT_W-1:0] out_line_slot;
  wire                          out_line_eoj;
  wire    [HW_LINE_BYTES_W-1:0] out_line_bytes;
  wire    [      HW_SOFF_W-1:0] out_line_chunk_off;
  wire    [      HW_DOFF_W-1:0] out_line_dec_off;
  wire                          out_line_killed;
  wire                          out_line_split;
  wire                          out_load;
  wire    [                6:0] out_second_bytes;

  integer                       s;
  genvar g;

  hw_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (OUT_DEPTH),
      .DEPTH_W(OUT_W)
  ) u_line_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_flush(1'b0),
      .in_valid(rd_line_valid_r2),
      .in_ready(out_fifo_ready),
      .in_data({
        rd_line_dec_off_r2,
        rd_line_chunk_off_r2,
        rd_line_bytes_r2,
        rd_line_eoj_r2,
        rd_line_slot_r2,
        rd_line_data_r2
      }),
      .out_valid(out_fifo_valid),
      .out_ready(out_fifo_pop),
      .out_data(out_fifo_data),
      .fifo_count(out_count)
  );

  assign {out_line_dec_off, out_line_chunk_off, out_line_bytes, out_line_eoj, out_line_slot, out_line} =
      out_fifo_data;

  // split each line into at most two beats; killed lines are dropped here
  assign out_line_killed = out_fifo_valid && job_kill[out_line_slot];
  assign out_line_split = !out_line_eoj && (out_line_bytes > HALF_BYTES);
  assign out_load = out_fifo_valid && !out_line_killed && (!out_valid_q || sb_ready);
  assign out_fifo_pop = out_line_killed || (out_load && (out_half_q || !out_line_split));
  assign out_second_bytes = out_line_bytes[6:0] - HALF_BYTES[6:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_half_q  <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (sb_ready) begin
        out_valid_q <= 1'b0;
      end
      if (out_fifo_pop) begin
        out_half_q <= 1'b0;
      end else if (out_load) begin
        out_half_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_slot_q      <= out_line_slot;
      out_eoj_q       <= out_line_eoj;
      out_chunk_off_q <= out_line_chunk_off;
      if (out_half_q) begin
        out_data_q    <= out_line[HW_LINE_W-1:HALF_W];
        out_bytes_q   <= out_second_bytes;
        out_dec_off_q <= out_line_dec_off + HALF_OFFSET;
      end else begin
        out_data_q    <= out_line[HALF_W-1:0];
        out_bytes_q   <= out_line_split ? HALF_BYTES[6:0] : out_line_bytes[6:0];
        out_dec_off_q <= out_line_dec_off;
      end
    end
  end

  // lines between issue and the output register, per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        out_pending_q[s] <= {(OUT_W + 1) {1'b0}};
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        out_pending_q[s] <= out_pending_q[s]
            + {{OUT_W{1'b0}}, (rd_issue_r0 && (rd_issue_slot_r0 == s[HW_SLOT_W-1:0]))}
            - {{OUT_W{1'b0}}, (out_fifo_pop && (out_line_slot == s[HW_SLOT_W-1:0]))};
      end
    end
  end

  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign out_slot_busy[g] = (out_pending_q[g] != {(OUT_W + 1) {1'b0}}) ||
          (out_valid_q && (out_slot_q == g));
    end
  endgenerate

  assign sb_valid     = out_valid_q;
  assign sb_data      = out_data_q;
  assign sb_bytes     = out_bytes_q;
  assign sb_slot      = out_slot_q;
  assign sb_eoj       = out_eoj_q;
  assign sb_chunk_off = out_chunk_off_q;
  assign sb_dec_off   = out_dec_off_q;

endmodule
