module hw_stg #(
    parameter PAGES    = 256,
    parameter PAGE_W   = 8,
    parameter ENGINES  = 8,
    parameter OQ_DEPTH = 64,
    parameter OQ_W     = 6
) (
    clk,
    rst_n,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    job_kill,
    stg_busy,
    stg_err_valid,
    stg_err_slot,
    stg_err_code,
    stg_err_soff,
    stg_err_doff,
    stg_ecc_fixed,
    stg_ecc_fixed_slot
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire oq_valid;
  output wire oq_ready;
  input wire [HW_SLOT_W-1:0] oq_slot;
  input wire [HW_PROD_W-1:0] oq_producer;
  input wire oq_eoj;
  input wire [HW_SOFF_W-1:0] oq_hdr_off;
  input wire [HW_PRODUCERS-1:0] pl_valid;
  output wire [HW_PRODUCERS-1:0] pl_ready;
  input wire [HW_PRODUCERS*HW_LINE_W-1:0] pl_data;
  input wire [HW_PRODUCERS*HW_LINE_BYTES_W-1:0] pl_bytes;
  input wire [HW_PRODUCERS-1:0] pl_last;
  output wire sb_valid;
  input wire sb_ready;
  output wire [HW_DATA_W-1:0] sb_data;
  output wire [6:0] sb_bytes;
  output wire [HW_SLOT_W-1:0] sb_slot;
  output wire sb_eoj;
  output wire [HW_SOFF_W-1:0] sb_chunk_off;
  output wire [HW_DOFF_W-1:0] sb_dec_off;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] stg_busy;
  output wire stg_err_valid;
  output wire [HW_SLOT_W-1:0] stg_err_slot;
  output wire [7:0] stg_err_code;
  output wire [HW_SOFF_W-1:0] stg_err_soff;
  output wire [HW_DOFF_W-1:0] stg_err_doff;
  output wire stg_ecc_fixed;
  output wire [HW_SLOT_W-1:0] stg_ecc_fixed_slot;

  localparam PRODUCERS = ENGINES + 1;
  localparam PAGE_CAP = 32;
  localparam CAP_W = 6;
  localparam RESERVE = 2;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = 2;
  localparam LINE_CNT_W = PAGE_W + 4;
  localparam ALLOC_CNT_W = PAGE_W + 1;
  localparam CHECK_W = HW_ECC_WORDS * HW_ECC_CHECK_W;

  // reads use bank stg_phase and writes the other one
  reg                        stg_phase;

  // order queue
  wire                       oq_push_chunk;
  wire [           OQ_W-1:0] oq_push_entry;
  wire [      HW_PROD_W-1:0] oq_push_producer;
  wire                       oq_head_valid;
  wire [           OQ_W-1:0] oq_head_entry;
  wire [      HW_SLOT_W-1:0] oq_head_slot;
  wire                       oq_head_eoj;
  wire                       oq_head_dead;
  wire                       oq_head_done;
  wire [     LINE_CNT_W-1:0] oq_head_written;
  wire [    ALLOC_CNT_W-1:0] oq_head_alloc;
  wire [         PAGE_W-1:0] oq_head_first_page;
  wire [HW_LINE_BYTES_W-1:0] oq_head_last_bytes;
  wire [       OQ_DEPTH-1:0] oq_entry_dead;
  wire [      HW_SOFF_W-1:0] oq_hdr_rdata;
  wire [       HW_SLOTS-1:0] oq_slot_busy_next;

  // pages
  wire                       wr_alloc_a;
  wire [         PAGE_W-1:0] pg_alloc_page;
  wire [           PAGE_W:0] pg_free_count;
  wire [         PAGE_W-1:0] pg_walk_next;

  // writers
  wire                       wr_ram_valid_b;
  wire                       wr_ram_bank_b;
  wire [         PAGE_W+1:0] wr_ram_addr_b;
  wire [      HW_LINE_W-1:0] wr_ram_data_b;
  wire                       wr_upd_valid_b;
  wire [           OQ_W-1:0] wr_upd_entry_b;
  wire                       wr_upd_written_b;
  wire                       wr_upd_done_b;
  wire [HW_LINE_BYTES_W-1:0] wr_upd_last_bytes_b;
  wire                       wr_upd_alloc_b;
  wire                       wr_upd_first_b;
  wire [         PAGE_W-1:0] wr_upd_page_b;
  wire                       wr_link_we_b;
  wire [         PAGE_W-1:0] wr_link_page_b;
  wire [         PAGE_W-1:0] wr_link_next_b;

  // reader
  wire                       rd_pop;
  wire                       rd_hdr_re;
  wire [           OQ_W-1:0] rd_hdr_entry;
  wire [         PAGE_W-1:0] rd_walk_page;
  wire                       rd_free;
  wire [         PAGE_W-1:0] rd_free_page;
  wire                       rd_issue_r0;
  wire [      HW_SLOT_W-1:0] rd_issue_slot_r0;
  wire                       rd_ram_valid_r1;
  wire                       rd_ram_bank_r1;
  wire [         PAGE_W+1:0] rd_ram_addr_r1;
  wire                       rd_ram_bank_r2;
  wire [      HW_LINE_W-1:0] ram_rd_line;
  wire [        CHECK_W-1:0] ram_rd_check;
  wire                       rd_line_valid_r2;
  wire [      HW_LINE_W-1:0] rd_line_data_r2;
  wire [        CHECK_W-1:0] rd_line_check_r2;
  wire [      HW_SLOT_W-1:0] rd_line_slot_r2;
  wire                       rd_line_eoj_r2;
  wire [HW_LINE_BYTES_W-1:0] rd_line_bytes_r2;
  wire [      HW_SOFF_W-1:0] rd_line_chunk_off_r2;
  wire [      HW_DOFF_W-1:0] rd_line_dec_off_r2;

  // secded decoders
  wire                       ecc_line_valid_r3;
  wire                       ecc_line_valid_r4;
  wire [      HW_LINE_W-1:0] ecc_line_data_r4;
  wire [      HW_SLOT_W-1:0] ecc_line_slot_r4;
  wire                       ecc_line_eoj_r4;
  wire [HW_LINE_BYTES_W-1:0] ecc_line_bytes_r4;
  wire [      HW_SOFF_W-1:0] ecc_line_chunk_off_r4;
  wire [      HW_DOFF_W-1:0] ecc_line_dec_off_r4;
  wire                       ecc_line_fail_r4;
  wire                       ecc_line_fail_high_r4;
  wire                       ecc_hold;
  wire [       HW_SLOTS-1:0] ecc_slot_busy;
  wire [       HW_SLOTS-1:0] ecc_slot_busy_next;

  // output
  wire [            OUT_W:0] out_count;
  wire [       HW_SLOTS-1:0] out_slot_busy_next;
  reg  [       HW_SLOTS-1:0] stg_busy_q;
  wire                       out_err_valid;
  wire [      HW_SLOT_W-1:0] out_err_slot;
  wire [      HW_SOFF_W-1:0] out_err_soff;
  wire [      HW_DOFF_W-1:0] out_err_doff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_phase <= 1'b0;
    end else begin
      stg_phase <= !stg_phase;
    end
  end

  hw_stg_oq #(
      .OQ_DEPTH(OQ_DEPTH),
      .OQ_W    (OQ_W),
      .PAGE_W  (PAGE_W)
  ) u_oq (
      .clk                (clk),
      .rst_n              (rst_n),
      .oq_valid           (oq_valid),
      .oq_ready           (oq_ready),
      .oq_slot            (oq_slot),
      .oq_producer        (oq_producer),
      .oq_eoj             (oq_eoj),
      .oq_hdr_off         (oq_hdr_off),
      .job_kill           (job_kill),
      .oq_push_chunk      (oq_push_chunk),
      .oq_push_entry      (oq_push_entry),
      .oq_push_producer   (oq_push_producer),
      .wr_upd_valid_b     (wr_upd_valid_b),
      .wr_upd_entry_b     (wr_upd_entry_b),
      .wr_upd_written_b   (wr_upd_written_b),
      .wr_upd_done_b      (wr_upd_done_b),
      .wr_upd_last_bytes_b(wr_upd_last_bytes_b),
      .wr_upd_alloc_b     (wr_upd_alloc_b),
      .wr_upd_first_b     (wr_upd_first_b),
      .wr_upd_page_b      (wr_upd_page_b),
      .rd_pop             (rd_pop),
      .oq_head_valid      (oq_head_valid),
      .oq_head_entry      (oq_head_entry),
      .oq_head_slot       (oq_head_slot),
      .oq_head_eoj        (oq_head_eoj),
      .oq_head_dead       (oq_head_dead),
      .oq_head_done       (oq_head_done),
      .oq_head_written    (oq_head_written),
      .oq_head_alloc      (oq_head_alloc),
      .oq_head_first_page (oq_head_first_page),
      .oq_head_last_bytes (oq_head_last_bytes),
      .oq_entry_dead      (oq_entry_dead),
      .rd_hdr_re          (rd_hdr_re),
      .rd_hdr_entry       (rd_hdr_entry),
      .oq_hdr_rdata       (oq_hdr_rdata),
      .oq_slot_busy_next  (oq_slot_busy_next)
  );

  hw_stg_page #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W)
  ) u_page (
      .clk          (clk),
      .rst_n        (rst_n),
      .pg_alloc     (wr_alloc_a),
      .pg_alloc_page(pg_alloc_page),
      .pg_free_count(pg_free_count),
      .pg_free      (rd_free),
      .pg_free_page (rd_free_page),
      .pg_link_we   (wr_link_we_b),
      .pg_link_page (wr_link_page_b),
      .pg_link_next (wr_link_next_b),
      .pg_walk_page (rd_walk_page),
      .pg_walk_next (pg_walk_next)
  );

  hw_stg_wr #(
      .PRODUCERS(PRODUCERS),
      .OQ_DEPTH (OQ_DEPTH),
      .OQ_W     (OQ_W),
      .PAGE_W   (PAGE_W),
      .PAGE_CAP (PAGE_CAP),
      .CAP_W    (CAP_W),
      .RESERVE  (RESERVE)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .pl_valid           (pl_valid),
      .pl_ready           (pl_ready),
      .pl_data            (pl_data),
      .pl_bytes           (pl_bytes),
      .pl_last            (pl_last),
      .oq_push_chunk      (oq_push_chunk),
      .oq_push_entry      (oq_push_entry),
      .oq_push_producer   (oq_push_producer),
      .oq_head_valid      (oq_head_valid),
      .oq_head_entry      (oq_head_entry),
      .oq_entry_dead      (oq_entry_dead),
      .stg_phase          (stg_phase),
      .pg_free_count      (pg_free_count),
      .pg_alloc_page      (pg_alloc_page),
      .wr_alloc_a         (wr_alloc_a),
      .wr_ram_valid_b     (wr_ram_valid_b),
      .wr_ram_bank_b      (wr_ram_bank_b),
      .wr_ram_addr_b      (wr_ram_addr_b),
      .wr_ram_data_b      (wr_ram_data_b),
      .wr_upd_valid_b     (wr_upd_valid_b),
      .wr_upd_entry_b     (wr_upd_entry_b),
      .wr_upd_written_b   (wr_upd_written_b),
      .wr_upd_done_b      (wr_upd_done_b),
      .wr_upd_last_bytes_b(wr_upd_last_bytes_b),
      .wr_upd_alloc_b     (wr_upd_alloc_b),
      .wr_upd_first_b     (wr_upd_first_b),
      .wr_upd_page_b      (wr_upd_page_b),
      .wr_link_we_b       (wr_link_we_b),
      .wr_link_page_b     (wr_link_page_b),
      .wr_link_next_b     (wr_link_next_b)
  );

  hw_stg_ram #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W)
  ) u_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_ram_valid_b (wr_ram_valid_b),
      .wr_ram_bank_b  (wr_ram_bank_b),
      .wr_ram_addr_b  (wr_ram_addr_b),
      .wr_ram_data_b  (wr_ram_data_b),
      .rd_ram_valid_r1(rd_ram_valid_r1),
      .rd_ram_bank_r1 (rd_ram_bank_r1),
      .rd_ram_addr_r1 (rd_ram_addr_r1),
      .rd_ram_bank_r2 (rd_ram_bank_r2),
      .ram_rd_line    (ram_rd_line),
      .ram_rd_check   (ram_rd_check)
  );

  hw_stg_rd #(
      .OQ_W     (OQ_W),
      .PAGE_W   (PAGE_W),
      .OUT_DEPTH(OUT_DEPTH),
      .OUT_W    (OUT_W)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_kill            (job_kill),
      .stg_phase           (stg_phase),
      .oq_head_valid       (oq_head_valid),
      .oq_head_entry       (oq_head_entry),
      .oq_head_slot        (oq_head_slot),
      .oq_head_eoj         (oq_head_eoj),
      .oq_head_dead        (oq_head_dead),
      .oq_head_done        (oq_head_done),
      .oq_head_written     (oq_head_written),
      .oq_head_alloc       (oq_head_alloc),
      .oq_head_first_page  (oq_head_first_page),
      .oq_head_last_bytes  (oq_head_last_bytes),
      .rd_pop              (rd_pop),
      .rd_hdr_re           (rd_hdr_re),
      .rd_hdr_entry        (rd_hdr_entry),
      .oq_hdr_rdata        (oq_hdr_rdata),
      .rd_walk_page        (rd_walk_page),
      .pg_walk_next        (pg_walk_next),
      .rd_free             (rd_free),
      .rd_free_page        (rd_free_page),
      .rd_issue_r0         (rd_issue_r0),
      .rd_issue_slot_r0    (rd_issue_slot_r0),
      .rd_ram_valid_r1     (rd_ram_valid_r1),
      .rd_ram_bank_r1      (rd_ram_bank_r1),
      .rd_ram_addr_r1      (rd_ram_addr_r1),
      .rd_ram_bank_r2      (rd_ram_bank_r2),
      .ram_rd_line         (ram_rd_line),
      .ram_rd_check        (ram_rd_check),
      .ecc_line_valid_r3   (ecc_line_valid_r3),
      .ecc_line_valid_r4   (ecc_line_valid_r4),
      .ecc_hold            (ecc_hold),
      .out_count           (out_count),
      .rd_line_valid_r2    (rd_line_valid_r2),
      .rd_line_data_r2     (rd_line_data_r2),
      .rd_line_check_r2    (rd_line_check_r2),
      .rd_line_slot_r2     (rd_line_slot_r2),
      .rd_line_eoj_r2      (rd_line_eoj_r2),
      .rd_line_bytes_r2    (rd_line_bytes_r2),
      .rd_line_chunk_off_r2(rd_line_chunk_off_r2),
      .rd_line_dec_off_r2  (rd_line_dec_off_r2)
  );

  hw_stg_ecc u_ecc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rd_line_valid_r2     (rd_line_valid_r2),
      .rd_line_data_r2      (rd_line_data_r2),
      .rd_line_check_r2     (rd_line_check_r2),
      .rd_line_slot_r2      (rd_line_slot_r2),
      .rd_line_eoj_r2       (rd_line_eoj_r2),
      .rd_line_bytes_r2     (rd_line_bytes_r2),
      .rd_line_chunk_off_r2 (rd_line_chunk_off_r2),
      .rd_line_dec_off_r2   (rd_line_dec_off_r2),
      .ecc_line_valid_r3    (ecc_line_valid_r3),
      .ecc_line_valid_r4    (ecc_line_valid_r4),
      .ecc_line_data_r4     (ecc_line_data_r4),
      .ecc_line_slot_r4     (ecc_line_slot_r4),
      .ecc_line_eoj_r4      (ecc_line_eoj_r4),
      .ecc_line_bytes_r4    (ecc_line_bytes_r4),
      .ecc_line_chunk_off_r4(ecc_line_chunk_off_r4),
      .ecc_line_dec_off_r4  (ecc_line_dec_off_r4),
      .ecc_line_fail_r4     (ecc_line_fail_r4),
      .ecc_line_fail_high_r4(ecc_line_fail_high_r4),
      .ecc_hold             (ecc_hold),
      .ecc_slot_busy        (ecc_slot_busy),
      .ecc_slot_busy_next   (ecc_slot_busy_next),
      .stg_ecc_fixed        (stg_ecc_fixed),
      .stg_ecc_fixed_slot   (stg_ecc_fixed_slot)
  );

  hw_stg_out #(
      .OUT_DEPTH(OUT_DEPTH),
      .OUT_W    (OUT_W)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_kill             (job_kill),
      .rd_issue_r0          (rd_issue_r0),
      .rd_issue_slot_r0     (rd_issue_slot_r0),
      .ecc_line_valid_r4    (ecc_line_valid_r4),
      .ecc_line_data_r4     (ecc_line_data_r4),
      .ecc_line_slot_r4     (ecc_line_slot_r4),
      .ecc_line_eoj_r4      (ecc_line_eoj_r4),
      .ecc_line_bytes_r4    (ecc_line_bytes_r4),
      .ecc_line_chunk_off_r4(ecc_line_chunk_off_r4),
      .ecc_line_dec_off_r4  (ecc_line_dec_off_r4),
      .ecc_line_fail_r4     (ecc_line_fail_r4),
      .ecc_line_fail_high_r4(ecc_line_fail_high_r4),
      .ecc_slot_busy        (ecc_slot_busy),
      .out_count            (out_count),
      .sb_valid             (sb_valid),
      .sb_ready             (sb_ready),
      .sb_data              (sb_data),
      .sb_bytes             (sb_bytes),
      .sb_slot              (sb_slot),
      .sb_eoj               (sb_eoj),
      .sb_chunk_off         (sb_chunk_off),
      .sb_dec_off           (sb_dec_off),
      .out_err_valid        (out_err_valid),
      .out_err_slot         (out_err_slot),
      .out_err_soff         (out_err_soff),
      .out_err_doff         (out_err_doff),
      .out_slot_busy_next   (out_slot_busy_next)
  );

  // Busy is loaded from the next state of the stages, not from their registers, so that it
  // rises with the clock edge that takes an entry in and the job table sees no gap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_busy_q <= {HW_SLOTS{1'b0}};
    end else begin
      stg_busy_q <= oq_slot_busy_next | ecc_slot_busy_next | out_slot_busy_next;
    end
  end

  assign stg_busy = stg_busy_q;

  assign stg_err_valid = out_err_valid;
  assign stg_err_slot = out_err_slot;
  assign stg_err_code = ERR_STG_ECC;
  assign stg_err_soff = out_err_soff;
  assign stg_err_doff = out_err_doff;

endmodule
