module hw_stg_wr #(
    parameter PRODUCERS = 9,
    parameter OQ_DEPTH  = 64,
    parameter OQ_W      = 6,
    parameter PAGE_W    = 8,
    parameter PAGE_CAP  = 32,
    parameter CAP_W     = 6,
    parameter RESERVE   = 2
) (
    clk,
    rst_n,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    oq_push_chunk,
    oq_push_entry,
    oq_push_producer,
    oq_head_valid,
    oq_head_entry,
    oq_entry_dead,
    stg_phase,
    pg_free_count,
    pg_alloc_page,
    wr_alloc_a,
    wr_ram_valid_b,
    wr_ram_bank_b,
    wr_ram_addr_b,
    wr_ram_data_b,
    wr_upd_valid_b,
    wr_upd_entry_b,
    wr_upd_written_b,
    wr_upd_done_b,
    wr_upd_last_bytes_b,
    wr_upd_alloc_b,
    wr_upd_first_b,
    wr_upd_page_b,
    wr_link_we_b,
    wr_link_page_b,
    wr_link_next_b
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [HW_LINE_BYTES_W-1:0] FULL_LINE = HW_LINE_BYTES;
  localparam [PAGE_W:0] RESERVE_PAGES = RESERVE;
  localparam [CAP_W-1:0] CAP_PAGES = PAGE_CAP;

  input wire clk;
  input wire rst_n;
  input wire [HW_PRODUCERS-1:0] pl_valid;
  output wire [HW_PRODUCERS-1:0] pl_ready;
  input wire [HW_PRODUCERS*HW_LINE_W-1:0] pl_data;
  input wire [HW_PRODUCERS*HW_LINE_BYTES_W-1:0] pl_bytes;
  input wire [HW_PRODUCERS-1:0] pl_last;
  input wire oq_push_chunk;
  input wire [OQ_W-1:0] oq_push_entry;
  input wire [HW_PROD_W-1:0] oq_push_producer;
  input wire oq_head_valid;
  input wire [OQ_W-1:0] oq_head_entry;
  input wire [OQ_DEPTH-1:0] oq_entry_dead;
  input wire stg_phase;
  input wire [PAGE_W:0] pg_free_count;
  input wire [PAGE_W-1:0] pg_alloc_page;
  output wire wr_alloc_a;
  output reg wr_ram_valid_b;
  output reg wr_ram_bank_b;
  output reg [PAGE_W+1:0] wr_ram_addr_b;
  output reg [HW_LINE_W-1:0] wr_ram_data_b;
  output reg wr_upd_valid_b;
  output reg [OQ_W-1:0] wr_upd_entry_b;
  output reg wr_upd_written_b;
  output reg wr_upd_done_b;
  output reg [HW_LINE_BYTES_W-1:0] wr_upd_last_bytes_b;
  output reg wr_upd_alloc_b;
  output reg wr_upd_first_b;
  output reg [PAGE_W-1:0] wr_upd_page_b;
  output reg wr_link_we_b;
  output reg [PAGE_W-1:0] wr_link_page_b;
  output reg [PAGE_W-1:0] wr_link_next_b;

  // producer state
  reg     [             OQ_W:0] wr_count_q     [0:PRODUCERS-1];
  reg     [           OQ_W-1:0] wr_entry_q     [0:PRODUCERS-1];
  reg     [           OQ_W-1:0] wr_tail_q      [0:PRODUCERS-1];
  reg     [         PAGE_W-1:0] wr_page_q      [0:PRODUCERS-1];
  reg     [                2:0] wr_line_q      [0:PRODUCERS-1];
  reg     [          CAP_W-1:0] wr_taken_q     [0:PRODUCERS-1];
  reg     [      PRODUCERS-1:0] wr_above_q;

  // per-producer entry list, linked through the order queue index
  reg     [           OQ_W-1:0] wr_next_entry_q[ 0:OQ_DEPTH-1];

  reg     [      PRODUCERS-1:0] wr_is_head_a;
  reg     [      PRODUCERS-1:0] wr_push_a;
  reg     [      PRODUCERS-1:0] wr_page_ok_a;
  reg     [      PRODUCERS-1:0] wr_dead_a;
  reg     [      PRODUCERS-1:0] wr_empty_a;
  wire                          wr_fresh_ok_a;
  reg     [      PRODUCERS-1:0] wr_wait_ok_a;
  reg     [      PRODUCERS-1:0] wr_follow_ok_a;
  wire    [      PRODUCERS-1:0] wr_eligible_a;
  wire                          wr_roomy_a;
  wire                          wr_any_page_a;
  wire    [      PRODUCERS-1:0] wr_pick_a;
  wire    [      PRODUCERS-1:0] wr_award_a;
  reg     [      PRODUCERS-1:0] wr_ready_q;
  wire    [      PRODUCERS-1:0] wr_grant_a;
  wire                          wr_fire_a;

  reg     [           OQ_W-1:0] wr_sel_entry_a;
  reg     [         PAGE_W-1:0] wr_sel_page_a;
  reg     [                2:0] wr_sel_line_a;
  reg     [          CAP_W-1:0] wr_sel_taken_a;
  reg                           wr_sel_dead_a;
  reg     [HW_LINE_BYTES_W-1:0] wr_sel_bytes_a;
  reg                           wr_sel_last_a;
  reg     [      HW_LINE_W-1:0] wr_sel_data_a;
  wire                          wr_write_a;
  wire                          wr_first_a;

  integer                       p;
  integer                       i;

  // pages left after this cycle's allocation, frees ignored
  assign wr_roomy_a = wr_alloc_a ? (pg_free_count > RESERVE_PAGES + 1'b1) :
      (pg_free_count > RESERVE_PAGES);
  assign wr_any_page_a = wr_alloc_a ? (pg_free_count > {{PAGE_W{1'b0}}, 1'b1}) :
      (pg_free_count != {(PAGE_W + 1) {1'b0}});

  // the first line of a chunk is even, so it needs a write on bank 0 and a page next cycle
  assign wr_fresh_ok_a = !stg_phase && wr_roomy_a;

  // The award for the next cycle is registered into pl_ready, so every condition here must
  // still hold then. A waiting line is awarded in the cycle before its bank takes writes. A
  // producer taken now is awarded again before its next line is seen, which keeps one producer
  // at a line per cycle, so that line must be acceptable whatever it carries.
  always @(*) begin
    for (p = 0; p < PRODUCERS; p = p + 1) begin
      wr_is_head_a[p] = (wr_count_q[p] != {(OQ_W + 1) {1'b0}}) && oq_head_valid &&
          (wr_entry_q[p] == oq_head_entry);
      wr_push_a[p] = oq_push_chunk && (oq_push_producer == p[HW_PROD_W-1:0]);
      wr_page_ok_a[p] = (wr_roomy_a || (wr_is_head_a[p] && wr_any_page_a)) &&
          (wr_is_head_a[p] || (wr_taken_q[p] != CAP_PAGES));
      wr_dead_a[p] = oq_entry_dead[wr_entry_q[p]];
      wr_empty_a[p] = (pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W] == {HW_LINE_BYTES_W{1'b0}});

      // a line held since an earlier cycle, also one whose chunk is pushed now
      if (wr_count_q[p] != {(OQ_W + 1) {1'b0}}) begin
        wr_wait_ok_a[p] = wr_dead_a[p] || wr_empty_a[p] ||
            ((wr_line_q[p][0] == stg_phase) && ((wr_line_q[p] != 3'd0) || wr_page_ok_a[p]));
      end else begin
        wr_wait_ok_a[p] = wr_push_a[p] && (wr_empty_a[p] || wr_fresh_ok_a);
      end
      wr_wait_ok_a[p] = wr_wait_ok_a[p] && pl_valid[p] && !wr_ready_q[p];

      // the line after the one taken now, in the same chunk or the first of the next one
      if (!pl_last[p]) begin
        wr_follow_ok_a[p] = wr_dead_a[p] ||
            (!wr_empty_a[p] && ((wr_line_q[p] != 3'd7) || wr_page_ok_a[p]));
      end else begin
        wr_follow_ok_a[p] = wr_fresh_ok_a &&
            ((wr_count_q[p] > {{OQ_W{1'b0}}, 1'b1}) || wr_push_a[p]);
      end
      wr_follow_ok_a[p] = wr_follow_ok_a[p] && wr_grant_a[p];
    end
  end

  assign wr_eligible_a = wr_wait_ok_a | wr_follow_ok_a;

  // round robin, starting above the last award
  assign wr_pick_a = (|(wr_eligible_a & wr_above_q)) ? (wr_eligible_a & wr_above_q) : wr_eligible_a;
  assign wr_award_a = wr_pick_a & (~wr_pick_a + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_q <= {PRODUCERS{1'b0}};
      wr_above_q <= {PRODUCERS{1'b0}};
    end else begin
      wr_ready_q <= wr_award_a;
      if (|wr_award_a) begin
        wr_above_q <= ~(wr_award_a | (wr_award_a - 1'b1));
      end
    end
  end

  assign wr_grant_a = wr_ready_q & pl_valid[PRODUCERS-1:0];
  assign wr_fire_a  = |wr_grant_a;

  generate
    if (PRODUCERS < HW_PRODUCERS) begin : g_unused
      assign pl_ready = {{(HW_PRODUCERS - PRODUCERS) {1'b0}}, wr_ready_q};
    end else begin : g_all
      assign pl_ready = wr_ready_q;
    end
  endgenerate

  // Lines are selected by the award alone, which keeps pl_valid out of the wide mux. With no
  // line offered nothing is loaded, since every use is qualified by wr_fire_a.
  always @(*) begin
    wr_sel_entry_a = {OQ_W{1'b0}};
    wr_sel_page_a  = {PAGE_W{1'b0}};
    wr_sel_line_a  = 3'd0;
    wr_sel_taken_a = {CAP_W{1'b0}};
    wr_sel_dead_a  = 1'b0;
    wr_sel_bytes_a = {HW_LINE_BYTES_W{1'b0}};
    wr_sel_last_a  = 1'b0;
    wr_sel_data_a  = {HW_LINE_W{1'b0}};
    for (p = 0; p < PRODUCERS; p = p + 1) begin
      if (wr_ready_q[p]) begin
        wr_sel_entry_a = wr_sel_entry_a | wr_entry_q[p];
        wr_sel_page_a  = wr_sel_page_a | wr_page_q[p];
        wr_sel_line_a  = wr_sel_line_a | wr_line_q[p];
        wr_sel_taken_a = wr_sel_taken_a | wr_taken_q[p];
        wr_sel_dead_a  = wr_sel_dead_a | oq_entry_dead[wr_entry_q[p]];
        wr_sel_bytes_a = wr_sel_bytes_a | pl_bytes[p*HW_LINE_BYTES_W+:HW_LINE_BYTES_W];
        wr_sel_last_a  = wr_sel_last_a | pl_last[p];
        wr_sel_data_a  = wr_sel_data_a | pl_data[p*HW_LINE_W+:HW_LINE_W];
      end
    end
  end

  assign wr_write_a = wr_fire_a && !wr_sel_dead_a && (wr_sel_bytes_a != {HW_LINE_BYTES_W{1'b0}});
  assign wr_alloc_a = wr_write_a && (wr_sel_line_a == 3'd0);
  assign wr_first_a = (wr_sel_taken_a == {CAP_W{1'b0}});

  // producer lists and page positions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PRODUCERS; p = p + 1) begin
        wr_count_q[p] <= {(OQ_W + 1) {1'b0}};
        wr_entry_q[p] <= {OQ_W{1'b0}};
        wr_tail_q[p]  <= {OQ_W{1'b0}};
        wr_page_q[p]  <= {PAGE_W{1'b0}};
        wr_line_q[p]  <= 3'd0;
        wr_taken_q[p] <= {CAP_W{1'b0}};
      end
    end else begin
      for (p = 0; p < PRODUCERS; p = p + 1) begin
        if (wr_grant_a[p] && wr_alloc_a) begin
          wr_page_q[p] <= pg_alloc_page;
          if (wr_taken_q[p] != CAP_PAGES) begin
            wr_taken_q[p] <= wr_taken_q[p] + 1'b1;
          end
        end
        if (wr_grant_a[p] && wr_write_a) begin
          wr_line_q[p] <= wr_line_q[p] + 1'b1;
        end
        if (wr_grant_a[p] && pl_last[p]) begin
          wr_line_q[p]  <= 3'd0;
          wr_taken_q[p] <= {CAP_W{1'b0}};
        end

        // list pop on the last line, push of a new chunk entry
        if (oq_push_chunk && (oq_push_producer == p[HW_PROD_W-1:0])) begin
          wr_tail_q[p] <= oq_push_entry;
        end
        if (wr_grant_a[p] && pl_last[p]) begin
          if (oq_push_chunk && (oq_push_producer == p[HW_PROD_W-1:0])) begin
            if (wr_count_q[p] == {{OQ_W{1'b0}}, 1'b1}) begin
              wr_entry_q[p] <= oq_push_entry;
            end else begin
              wr_entry_q[p] <= wr_next_entry_q[wr_entry_q[p]];
            end
          end else begin
            wr_entry_q[p] <= wr_next_entry_q[wr_entry_q[p]];
            wr_count_q[p] <= wr_count_q[p] - 1'b1;
          end
        end else if (oq_push_chunk && (oq_push_producer == p[HW_PROD_W-1:0])) begin
          if (wr_count_q[p] == {(OQ_W + 1) {1'b0}}) begin
            wr_entry_q[p] <= oq_push_entry;
          end
          wr_count_q[p] <= wr_count_q[p] + 1'b1;
        end
      end
    end
  end

  // list links
  always @(posedge clk) begin
    for (i = 0; i < PRODUCERS; i = i + 1) begin
      if (oq_push_chunk && (oq_push_producer == i[HW_PROD_W-1:0]) &&
          (wr_count_q[i] != {(OQ_W + 1) {1'b0}})) begin
        wr_next_entry_q[wr_tail_q[i]] <= oq_push_entry;
      end
    end
  end

  // write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ram_valid_b <= 1'b0;
      wr_upd_valid_b <= 1'b0;
      wr_link_we_b   <= 1'b0;
    end else begin
      wr_ram_valid_b <= wr_write_a;
      wr_upd_valid_b <= wr_fire_a;
      wr_link_we_b   <= wr_alloc_a && !wr_first_a;
    end
  end

  always @(posedge clk) begin
    if (wr_fire_a) begin
      wr_ram_bank_b <= wr_sel_line_a[0];
      wr_ram_addr_b <= {(wr_alloc_a ? pg_alloc_page : wr_sel_page_a), wr_sel_line_a[2:1]};
      wr_ram_data_b <= wr_sel_data_a;
      wr_upd_entry_b <= wr_sel_entry_a;
      wr_upd_written_b <= wr_write_a;
      wr_upd_done_b <= wr_sel_last_a;
      wr_upd_last_bytes_b <= (wr_sel_bytes_a == {HW_LINE_BYTES_W{1'b0}}) ? FULL_LINE :
          wr_sel_bytes_a;
      wr_upd_alloc_b <= wr_alloc_a;
      wr_upd_first_b <= wr_alloc_a && wr_first_a;
      wr_upd_page_b <= pg_alloc_page;
      wr_link_page_b <= wr_sel_page_a;
      wr_link_next_b <= pg_alloc_page;
    end
  end

endmodule
