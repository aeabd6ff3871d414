module hw_stg_oq #(
    parameter OQ_DEPTH = 64,
    parameter OQ_W     = 6,
    parameter PAGE_W   = 8
) (
    clk,
    rst_n,
    oq_valid,
    oq_ready,
    oq_slot,
    oq_producer,
    oq_eoj,
    oq_hdr_off,
    job_kill,
    oq_push_chunk,
    oq_push_entry,
    oq_push_producer,
    wr_upd_valid_b,
    wr_upd_entry_b,
    wr_upd_written_b,
    wr_upd_done_b,
    wr_upd_last_bytes_b,
    wr_upd_alloc_b,
    wr_upd_first_b,
    wr_upd_page_b,
    rd_pop,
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
    oq_entry_dead,
    rd_hdr_re,
    rd_hdr_entry,
    oq_hdr_rdata,
    oq_slot_busy_next
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_CNT_W = PAGE_W + 4;
  localparam ALLOC_CNT_W = PAGE_W + 1;
  localparam [OQ_W:0] OQ_FULL = OQ_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire oq_valid;
  output wire oq_ready;
  input wire [HW_SLOT_W-1:0] oq_slot;
  input wire [HW_PROD_W-1:0] oq_producer;
  input wire oq_eoj;
  input wire [HW_SOFF_W-1:0] oq_hdr_off;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire oq_push_chunk;
  output wire [OQ_W-1:0] oq_push_entry;
  output wire [HW_PROD_W-1:0] oq_push_producer;
  input wire wr_upd_valid_b;
  input wire [OQ_W-1:0] wr_upd_entry_b;
  input wire wr_upd_written_b;
  input wire wr_upd_done_b;
  input wire [HW_LINE_BYTES_W-1:0] wr_upd_last_bytes_b;
  input wire wr_upd_alloc_b;
  input wire wr_upd_first_b;
  input wire [PAGE_W-1:0] wr_upd_page_b;
  input wire rd_pop;
  output wire oq_head_valid;
  output wire [OQ_W-1:0] oq_head_entry;
  output wire [HW_SLOT_W-1:0] oq_head_slot;
  output wire oq_head_eoj;
  output wire oq_head_dead;
  output wire oq_head_done;
  output wire [LINE_CNT_W-1:0] oq_head_written;
  output wire [ALLOC_CNT_W-1:0] oq_head_alloc;
  output wire [PAGE_W-1:0] oq_head_first_page;
  output wire [HW_LINE_BYTES_W-1:0] oq_head_last_bytes;
  output wire [OQ_DEPTH-1:0] oq_entry_dead;
  input wire rd_hdr_re;
  input wire [OQ_W-1:0] rd_hdr_entry;
  output wire [HW_SOFF_W-1:0] oq_hdr_rdata;
  output wire [HW_SLOTS-1:0] oq_slot_busy_next;

  reg     [           OQ_W-1:0] oq_head_q;
  reg     [           OQ_W-1:0] oq_tail_q;
  reg     [             OQ_W:0] oq_count_q;
  reg     [             OQ_W:0] oq_slot_count_q   [0:HW_SLOTS-1];
  reg     [             OQ_W:0] oq_slot_count_next[0:HW_SLOTS-1];

  reg     [      HW_SLOT_W-1:0] oq_slot_q         [0:OQ_DEPTH-1];
  reg     [       OQ_DEPTH-1:0] oq_eoj_q;
  reg     [       OQ_DEPTH-1:0] oq_dead_q;
  reg     [       OQ_DEPTH-1:0] oq_done_q;
  reg     [     LINE_CNT_W-1:0] oq_written_q      [0:OQ_DEPTH-1];
  reg     [    ALLOC_CNT_W-1:0] oq_alloc_q        [0:OQ_DEPTH-1];
  reg     [         PAGE_W-1:0] oq_first_page_q   [0:OQ_DEPTH-1];
  reg     [HW_LINE_BYTES_W-1:0] oq_last_bytes_q   [0:OQ_DEPTH-1];

  wire                          oq_push;
  wire                          oq_keep;

  integer                       e;
  integer                       s;
  genvar g;

  // push and discard
  assign oq_ready           = (oq_count_q != OQ_FULL);
  assign oq_push            = oq_valid && oq_ready;
  // an entry of a slot being killed is taken and dropped, as its producer drops the chunk
  assign oq_keep            = oq_push && !job_kill[oq_slot];
  assign oq_push_chunk      = oq_keep && !oq_eoj;
  assign oq_push_entry      = oq_tail_q;
  assign oq_push_producer   = oq_producer;

  // head view
  assign oq_head_valid      = (oq_count_q != {(OQ_W + 1) {1'b0}});
  assign oq_head_entry      = oq_head_q;
  assign oq_head_slot       = oq_slot_q[oq_head_q];
  assign oq_head_eoj        = oq_eoj_q[oq_head_q];
  assign oq_head_dead       = oq_dead_q[oq_head_q];
  assign oq_head_done       = oq_done_q[oq_head_q];
  assign oq_head_written    = oq_written_q[oq_head_q];
  assign oq_head_alloc      = oq_alloc_q[oq_head_q];
  assign oq_head_first_page = oq_first_page_q[oq_head_q];
  assign oq_head_last_bytes = oq_last_bytes_q[oq_head_q];

  generate
    for (g = 0; g < OQ_DEPTH; g = g + 1) begin : g_dead
      assign oq_entry_dead[g] = oq_dead_q[g] || job_kill[oq_slot_q[g]];
    end
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign oq_slot_busy_next[g] = (oq_slot_count_next[g] != {(OQ_W + 1) {1'b0}});
    end
  endgenerate

  // entries held per slot
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      oq_slot_count_next[s] = oq_slot_count_q[s]
          + {{OQ_W{1'b0}}, (oq_keep && (oq_slot == s[HW_SLOT_W-1:0]))}
          - {{OQ_W{1'b0}}, (rd_pop && (oq_head_slot == s[HW_SLOT_W-1:0]))};
    end
  end

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_head_q  <= {OQ_W{1'b0}};
      oq_tail_q  <= {OQ_W{1'b0}};
      oq_count_q <= {(OQ_W + 1) {1'b0}};
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        oq_slot_count_q[s] <= {(OQ_W + 1) {1'b0}};
      end
    end else begin
      if (oq_keep) begin
        oq_tail_q <= oq_tail_q + 1'b1;
      end
      if (rd_pop) begin
        oq_head_q <= oq_head_q + 1'b1;
      end
      oq_count_q <= oq_count_q + {{OQ_W{1'b0}}, oq_keep} - {{OQ_W{1'b0}}, rd_pop};
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        oq_slot_count_q[s] <= oq_slot_count_next[s];
      end
    end
  end

  // entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_eoj_q  <= {OQ_DEPTH{1'b0}};
      oq_dead_q <= {OQ_DEPTH{1'b0}};
      oq_done_q <= {OQ_DEPTH{1'b0}};
      for (e = 0; e < OQ_DEPTH; e = e + 1) begin
        oq_slot_q[e]    <= {HW_SLOT_W{1'b0}};
        oq_written_q[e] <= {LINE_CNT_W{1'b0}};
        oq_alloc_q[e]   <= {ALLOC_CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < OQ_DEPTH; e = e + 1) begin
        if (oq_keep && (oq_tail_q == e[OQ_W-1:0])) begin
          oq_slot_q[e]    <= oq_slot;
          oq_eoj_q[e]     <= oq_eoj;
          oq_dead_q[e]    <= 1'b0;
          oq_done_q[e]    <= oq_eoj;
          oq_written_q[e] <= {LINE_CNT_W{1'b0}};
          oq_alloc_q[e]   <= {ALLOC_CNT_W{1'b0}};
        end else begin
          if (job_kill[oq_slot_q[e]]) begin
            oq_dead_q[e] <= 1'b1;
          end
          if (wr_upd_valid_b && (wr_upd_entry_b == e[OQ_W-1:0])) begin
            if (wr_upd_written_b) begin
              oq_written_q[e] <= oq_written_q[e] + 1'b1;
            end
            if (wr_upd_alloc_b) begin
              oq_alloc_q[e] <= oq_alloc_q[e] + 1'b1;
            end
            if (wr_upd_done_b) begin
              oq_done_q[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // first page and last line size
  always @(posedge clk) begin
    if (wr_upd_valid_b && wr_upd_first_b) begin
      oq_first_page_q[wr_upd_entry_b] <= wr_upd_page_b;
    end
    if (wr_upd_valid_b && wr_upd_done_b) begin
      oq_last_bytes_q[wr_upd_entry_b] <= wr_upd_last_bytes_b;
    end
  end

  // header offsets, read as the reader issues
  hw_ram_1r1w #(
      .WIDTH (HW_SOFF_W),
      .DEPTH (OQ_DEPTH),
      .ADDR_W(OQ_W)
  ) u_hdr_ram (
      .clk      (clk),
      .ram_we   (oq_keep),
      .ram_waddr(oq_tail_q),
      .ram_wdata(oq_hdr_off),
      .ram_re   (rd_hdr_re),
      .ram_raddr(rd_hdr_entry),
      .ram_rdata(oq_hdr_rdata)
  );

endmodule
