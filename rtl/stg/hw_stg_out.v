module hw_stg_out #(
    parameter OUT_DEPTH = 4,
    parameter OUT_W     = 2
) (
    clk,
    rst_n,
    job_kill,
    rd_issue_r0,
    rd_issue_slot_r0,
    ecc_line_valid_r4,
    ecc_line_data_r4,
    ecc_line_slot_r4,
    ecc_line_eoj_r4,
    ecc_line_bytes_r4,
    ecc_line_chunk_off_r4,
    ecc_line_dec_off_r4,
    ecc_line_fail_r4,
    ecc_line_fail_high_r4,
    ecc_slot_busy,
    out_count,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    out_err_valid,
    out_err_slot,
    out_err_soff,
    out_err_doff,
    out_slot_busy_next
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = HW_LINE_W / 2;
  localparam ENTRY_W = HW_LINE_W + HW_SLOT_W + 1 + HW_LINE_BYTES_W + HW_SOFF_W + HW_DOFF_W + 2;
  localparam [HW_LINE_BYTES_W-1:0] HALF_BYTES = HW_BEAT_BYTES;
  localparam [HW_DOFF_W-1:0] HALF_OFFSET = HW_BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire rd_issue_r0;
  input wire [HW_SLOT_W-1:0] rd_issue_slot_r0;
  input wire ecc_line_valid_r4;
  input wire [HW_LINE_W-1:0] ecc_line_data_r4;
  input wire [HW_SLOT_W-1:0] ecc_line_slot_r4;
  input wire ecc_line_eoj_r4;
  input wire [HW_LINE_BYTES_W-1:0] ecc_line_bytes_r4;
  input wire [HW_SOFF_W-1:0] ecc_line_chunk_off_r4;
  input wire [HW_DOFF_W-1:0] ecc_line_dec_off_r4;
  input wire ecc_line_fail_r4;
  input wire ecc_line_fail_high_r4;
  input wire [HW_SLOTS-1:0] ecc_slot_busy;
  output wire [OUT_W:0] out_count;
  output wire sb_valid;
  input wire sb_ready;
  output wire [HW_DATA_W-1:0] sb_data;
  output wire [6:0] sb_bytes;
  output wire [HW_SLOT_W-1:0] sb_slot;
  output wire sb_eoj;
  output wire [HW_SOFF_W-1:0] sb_chunk_off;
  output wire [HW_DOFF_W-1:0] sb_dec_off;
  output reg out_err_valid;
  output reg [HW_SLOT_W-1:0] out_err_slot;
  output reg [HW_SOFF_W-1:0] out_err_soff;
  output reg [HW_DOFF_W-1:0] out_err_doff;
  output wire [HW_SLOTS-1:0] out_slot_busy_next;

  reg                           out_valid_q;
  reg     [      HW_DATA_W-1:0] out_data_q;
  reg     [                6:0] out_bytes_q;
  reg     [      HW_SLOT_W-1:0] out_slot_q;
  reg                           out_eoj_q;
  reg     [      HW_SOFF_W-1:0] out_chunk_off_q;
  reg     [      HW_DOFF_W-1:0] out_dec_off_q;
  reg                           out_half_q;
  reg     [            OUT_W:0] out_pending_q      [0:HW_SLOTS-1];
  reg     [       HW_SLOTS-1:0] out_fail_q;
  wire                          out_valid_next;
  wire    [      HW_SLOT_W-1:0] out_slot_next;
  reg     [            OUT_W:0] out_pending_next   [0:HW_SLOTS-1];
  reg     [       HW_SLOTS-1:0] out_fail_next;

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
  wire                          out_line_fail;
  wire                          out_line_fail_high;
  wire                          out_line_killed;
  wire                          out_line_stopped;
  wire                          out_line_bad;
  wire                          out_line_drop;
  wire                          out_line_wait;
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
      .in_valid(ecc_line_valid_r4),
      .in_ready(out_fifo_ready),
      .in_data({
        ecc_line_fail_high_r4,
        ecc_line_fail_r4,
        ecc_line_dec_off_r4,
        ecc_line_chunk_off_r4,
        ecc_line_bytes_r4,
        ecc_line_eoj_r4,
        ecc_line_slot_r4,
        ecc_line_data_r4
      }),
      .out_valid(out_fifo_valid),
      .out_ready(out_fifo_pop),
      .out_data(out_fifo_data),
      .fifo_count(out_count)
  );

  assign {out_line_fail_high, out_line_fail, out_line_dec_off, out_line_chunk_off, out_line_bytes,
          out_line_eoj, out_line_slot, out_line} = out_fifo_data;

  // lines of a killed job, and of a job stopped by an uncorrectable word, are dropped here
  assign out_line_killed = out_fifo_valid && job_kill[out_line_slot];
  assign out_line_stopped = out_fifo_valid && !out_line_killed && out_fail_q[out_line_slot];
  assign out_line_bad = out_fifo_valid && !out_line_killed && !out_line_stopped && out_line_fail;
  assign out_line_drop = out_line_killed || out_line_stopped || out_line_bad;

  // Nothing is loaded while a stopped job waits for its kill, because the next job must not
  // reach the parser ahead of it. An end of job waits until its corrected words are reported.
  assign out_line_wait = (|out_fail_q) || (out_line_eoj && ecc_slot_busy[out_line_slot]);

  // split each line into at most two beats
  assign out_line_split = !out_line_eoj && (out_line_bytes > HALF_BYTES);
  assign out_load = out_fifo_valid && !out_line_drop && !out_line_wait && (!out_valid_q || sb_ready);
  assign out_fifo_pop = out_line_drop || (out_load && (out_half_q || !out_line_split));
  assign out_second_bytes = out_line_bytes[6:0] - HALF_BYTES[6:0];

  assign out_valid_next = out_load || (out_valid_q && !sb_ready);
  assign out_slot_next = out_load ? out_line_slot : out_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_half_q  <= 1'b0;
    end else begin
      out_valid_q <= out_valid_next;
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

  // uncorrectable word report, held until the kill
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      out_fail_next[s] = !job_kill[s] &&
          (out_fail_q[s] || (out_line_bad && (out_line_slot == s[HW_SLOT_W-1:0])));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_err_valid <= 1'b0;
      out_fail_q    <= {HW_SLOTS{1'b0}};
    end else begin
      out_err_valid <= out_line_bad;
      out_fail_q    <= out_fail_next;
    end
  end

  always @(posedge clk) begin
    if (out_line_bad) begin
      out_err_slot <= out_line_slot;
      out_err_soff <= out_line_chunk_off;
      out_err_doff <= out_line_fail_high ? (out_line_dec_off + HALF_OFFSET) : out_line_dec_off;
    end
  end

  // lines between issue and the output register, per slot
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      out_pending_next[s] = out_pending_q[s]
          + {{OUT_W{1'b0}}, (rd_issue_r0 && (rd_issue_slot_r0 == s[HW_SLOT_W-1:0]))}
          - {{OUT_W{1'b0}}, (out_fifo_pop && (out_line_slot == s[HW_SLOT_W-1:0]))};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        out_pending_q[s] <= {(OUT_W + 1) {1'b0}};
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        out_pending_q[s] <= out_pending_next[s];
      end
    end
  end

  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign out_slot_busy_next[g] = (out_pending_next[g] != {(OUT_W + 1) {1'b0}}) ||
          (out_valid_next && (out_slot_next == g)) || out_fail_next[g];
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
