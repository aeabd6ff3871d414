module hw_stg_rd #(
    parameter OQ_W      = 6,
    parameter PAGE_W    = 8,
    parameter OUT_DEPTH = 4,
    parameter OUT_W     = 2
) (
    clk,
    rst_n,
    job_kill,
    stg_phase,
    oq_head_valid,
    oq_head_entry,
    oq_head_slot,
    oq_head_eoj,
    oq_head_dead,
    oq_head_done,
    oq_head_written,
    oq_head_alloc,
    oq_head_first_page,
    oq_head_last_bytes,
    rd_pop,
    rd_hdr_re,
    rd_hdr_entry,
    oq_hdr_rdata,
    rd_walk_page,
    pg_walk_next,
    rd_free,
    rd_free_page,
    rd_issue_r0,
    rd_issue_slot_r0,
    rd_ram_valid_r1,
    rd_ram_bank_r1,
    rd_ram_addr_r1,
    rd_ram_bank_r2,
    ram_rd_line,
    ram_rd_check,
    ecc_line_valid_r3,
    ecc_line_valid_r4,
    ecc_hold,
    out_count,
    rd_line_valid_r2,
    rd_line_data_r2,
    rd_line_check_r2,
    rd_line_slot_r2,
    rd_line_eoj_r2,
    rd_line_bytes_r2,
    rd_line_chunk_off_r2,
    rd_line_dec_off_r2
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_CNT_W = PAGE_W + 4;
  localparam ALLOC_CNT_W = PAGE_W + 1;
  localparam [HW_LINE_BYTES_W-1:0] FULL_LINE = HW_LINE_BYTES;
  localparam [OUT_W+1:0] OUT_SPACE = OUT_DEPTH;
  localparam CHECK_W = HW_ECC_WORDS * HW_ECC_CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire stg_phase;
  input wire oq_head_valid;
  input wire [OQ_W-1:0] oq_head_entry;
  input wire [HW_SLOT_W-1:0] oq_head_slot;
  input wire oq_head_eoj;
  input wire oq_head_dead;
  input wire oq_head_done;
  input wire [LINE_CNT_W-1:0] oq_head_written;
  input wire [ALLOC_CNT_W-1:0] oq_head_alloc;
  input wire [PAGE_W-1:0] oq_head_first_page;
  input wire [HW_LINE_BYTES_W-1:0] oq_head_last_bytes;
  output wire rd_pop;
  output wire rd_hdr_re;
  output wire [OQ_W-1:0] rd_hdr_entry;
  input wire [HW_SOFF_W-1:0] oq_hdr_rdata;
  output wire [PAGE_W-1:0] rd_walk_page;
  input wire [PAGE_W-1:0] pg_walk_next;
  output wire rd_free;
  output wire [PAGE_W-1:0] rd_free_page;
  output wire rd_issue_r0;
  output wire [HW_SLOT_W-1:0] rd_issue_slot_r0;
  output reg rd_ram_valid_r1;
  output reg rd_ram_bank_r1;
  output reg [PAGE_W+1:0] rd_ram_addr_r1;
  output reg rd_ram_bank_r2;
  input wire [HW_LINE_W-1:0] ram_rd_line;
  input wire [CHECK_W-1:0] ram_rd_check;
  input wire ecc_line_valid_r3;
  input wire ecc_line_valid_r4;
  input wire ecc_hold;
  input wire [OUT_W:0] out_count;
  output reg rd_line_valid_r2;
  output wire [HW_LINE_W-1:0] rd_line_data_r2;
  output wire [CHECK_W-1:0] rd_line_check_r2;
  output reg [HW_SLOT_W-1:0] rd_line_slot_r2;
  output reg rd_line_eoj_r2;
  output reg [HW_LINE_BYTES_W-1:0] rd_line_bytes_r2;
  output reg [HW_SOFF_W-1:0] rd_line_chunk_off_r2;
  output reg [HW_DOFF_W-1:0] rd_line_dec_off_r2;

  // head entry progress
  reg     [     LINE_CNT_W-1:0] rd_lines_q;
  reg     [    ALLOC_CNT_W-1:0] rd_freed_q;
  reg     [         PAGE_W-1:0] rd_page_q;
  reg                           rd_have_page_q;
  reg                           rd_page_freed_q;

  // read pipeline
  reg                           rd_valid_r1;
  reg     [      HW_SLOT_W-1:0] rd_slot_r1;
  reg                           rd_eoj_r1;
  reg     [HW_LINE_BYTES_W-1:0] rd_bytes_r1;
  reg     [      HW_DOFF_W-1:0] rd_dec_off_q      [0:HW_SLOTS-1];

  wire                          rd_live_r0;
  wire                          rd_dead_r0;
  wire    [     LINE_CNT_W-1:0] rd_avail_r0;
  wire                          rd_any_r0;
  wire                          rd_only_r0;
  wire                          rd_room_r0;
  wire                          rd_line_start_r0;
  wire                          rd_issue_line_r0;
  wire                          rd_issue_eoj_r0;
  wire                          rd_pop_chunk_r0;
  wire                          rd_walk_r0;
  wire                          rd_pop_dead_r0;
  wire    [         PAGE_W-1:0] rd_line_page_r0;
  wire    [         PAGE_W-1:0] rd_walk_target_r0;
  wire    [HW_LINE_BYTES_W-1:0] rd_bytes_r0;
  wire    [      HW_DOFF_W-1:0] rd_dec_off_r1;
  wire    [          OUT_W+1:0] rd_in_flight_r0;

  integer                       s;

  // head decisions
  assign rd_live_r0 = oq_head_valid && !oq_head_dead;
  assign rd_dead_r0 = oq_head_valid && oq_head_dead;
  assign rd_avail_r0 = oq_head_written - rd_lines_q;
  assign rd_any_r0 = (rd_avail_r0 != {LINE_CNT_W{1'b0}});
  assign rd_only_r0 = (rd_avail_r0 == {{(LINE_CNT_W - 1) {1'b0}}, 1'b1});
  assign rd_in_flight_r0 = {1'b0, out_count} + {{(OUT_W + 1) {1'b0}}, rd_valid_r1} +
      {{(OUT_W + 1) {1'b0}}, rd_line_valid_r2} + {{(OUT_W + 1) {1'b0}}, ecc_line_valid_r3} +
      {{(OUT_W + 1) {1'b0}}, ecc_line_valid_r4};
  assign rd_room_r0 = (rd_in_flight_r0 < OUT_SPACE) && !ecc_hold;
  assign rd_line_start_r0 = (rd_lines_q[2:0] == 3'd0);

  // the bank read in the next cycle is the one the writers do not own then
  assign rd_issue_line_r0 = rd_live_r0 && !oq_head_eoj && rd_any_r0 &&
      (rd_lines_q[0] != stg_phase) && rd_room_r0;
  assign rd_issue_eoj_r0 = rd_live_r0 && oq_head_eoj && rd_room_r0;
  assign rd_pop_chunk_r0 = rd_live_r0 && !oq_head_eoj && oq_head_done && !rd_any_r0;
  assign rd_walk_r0 = rd_dead_r0 && (oq_head_alloc != rd_freed_q);
  assign rd_pop_dead_r0 = rd_dead_r0 && (oq_head_alloc == rd_freed_q) && oq_head_done;

  assign rd_pop = rd_issue_eoj_r0 || rd_pop_chunk_r0 || rd_pop_dead_r0;
  assign rd_issue_r0 = rd_issue_line_r0 || rd_issue_eoj_r0;
  assign rd_issue_slot_r0 = oq_head_slot;
  assign rd_hdr_re = rd_issue_r0;
  assign rd_hdr_entry = oq_head_entry;

  // page walk
  assign rd_walk_page = rd_page_q;
  assign rd_line_page_r0 = !rd_have_page_q ? oq_head_first_page :
      (rd_line_start_r0 ? pg_walk_next : rd_page_q);
  assign rd_walk_target_r0 = !rd_have_page_q ? oq_head_first_page :
      (rd_page_freed_q ? pg_walk_next : rd_page_q);

  // a page is released once the reader has moved into the next one, so its link is read first
  assign rd_free = (rd_issue_line_r0 && rd_line_start_r0 && rd_have_page_q) ||
      (rd_pop_chunk_r0 && rd_have_page_q) || rd_walk_r0;
  assign rd_free_page = rd_walk_r0 ? rd_walk_target_r0 : rd_page_q;

  assign rd_bytes_r0 = (oq_head_done && rd_only_r0) ? oq_head_last_bytes : FULL_LINE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lines_q      <= {LINE_CNT_W{1'b0}};
      rd_freed_q      <= {ALLOC_CNT_W{1'b0}};
      rd_page_q       <= {PAGE_W{1'b0}};
      rd_have_page_q  <= 1'b0;
      rd_page_freed_q <= 1'b0;
    end else if (rd_pop) begin
      rd_lines_q      <= {LINE_CNT_W{1'b0}};
      rd_freed_q      <= {ALLOC_CNT_W{1'b0}};
      rd_have_page_q  <= 1'b0;
      rd_page_freed_q <= 1'b0;
    end else begin
      if (rd_issue_line_r0) begin
        rd_lines_q <= rd_lines_q + 1'b1;
        if (rd_line_start_r0) begin
          rd_page_q      <= rd_line_page_r0;
          rd_have_page_q <= 1'b1;
        end
      end
      if (rd_walk_r0) begin
        rd_page_q       <= rd_walk_target_r0;
        rd_have_page_q  <= 1'b1;
        rd_page_freed_q <= 1'b1;
      end
      if (rd_free) begin
        rd_freed_q <= rd_freed_q + 1'b1;
      end
    end
  end

  // issue into the read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_r1      <= 1'b0;
      rd_ram_valid_r1  <= 1'b0;
      rd_line_valid_r2 <= 1'b0;
    end else begin
      rd_valid_r1      <= rd_issue_r0;
      rd_ram_valid_r1  <= rd_issue_line_r0;
      rd_line_valid_r2 <= rd_valid_r1;
    end
  end

  always @(posedge clk) begin
    if (rd_issue_r0) begin
      rd_ram_bank_r1 <= rd_lines_q[0];
      rd_ram_addr_r1 <= {rd_line_page_r0, rd_lines_q[2:1]};
      rd_slot_r1     <= oq_head_slot;
      rd_eoj_r1      <= oq_head_eoj;
      rd_bytes_r1    <= oq_head_eoj ? {HW_LINE_BYTES_W{1'b0}} : rd_bytes_r0;
    end
    if (rd_valid_r1) begin
      rd_ram_bank_r2       <= rd_ram_bank_r1;
      rd_line_slot_r2      <= rd_slot_r1;
      rd_line_eoj_r2       <= rd_eoj_r1;
      rd_line_bytes_r2     <= rd_bytes_r1;
      rd_line_chunk_off_r2 <= oq_hdr_rdata;
      rd_line_dec_off_r2   <= rd_dec_off_r1;
    end
  end

  // decoded offset per slot, restarted at the end of job and on kill
  assign rd_dec_off_r1 = rd_dec_off_q[rd_slot_r1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        rd_dec_off_q[s] <= {HW_DOFF_W{1'b0}};
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        if (job_kill[s] || (rd_valid_r1 && rd_eoj_r1 && (rd_slot_r1 == s[HW_SLOT_W-1:0]))) begin
          rd_dec_off_q[s] <= {HW_DOFF_W{1'b0}};
        end else if (rd_valid_r1 && (rd_slot_r1 == s[HW_SLOT_W-1:0])) begin
          rd_dec_off_q[s] <= rd_dec_off_q[s] + {{(HW_DOFF_W - HW_LINE_BYTES_W) {1'b0}}, rd_bytes_r1};
        end
      end
    end
  end

  // the ram output register is stale for an end-of-job token
  assign rd_line_data_r2  = rd_line_eoj_r2 ? {HW_LINE_W{1'b0}} : ram_rd_line;
  assign rd_line_check_r2 = rd_line_eoj_r2 ? {CHECK_W{1'b0}} : ram_rd_check;

endmodule
