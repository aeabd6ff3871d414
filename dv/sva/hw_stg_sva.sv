module hw_stg_sva #(
    parameter PAGES    = 256,
    parameter PAGE_W   = 8,
    parameter ENGINES  = 8,
    parameter OQ_DEPTH = 64,
    parameter OQ_W     = 6
) (
    input logic clk,
    input logic rst_n,
    input logic oq_valid,
    input logic oq_ready,
    input logic [1:0] oq_slot,
    input logic [3:0] oq_producer,
    input logic oq_eoj,
    input logic [31:0] oq_hdr_off,
    input logic [8:0] pl_valid,
    input logic [8:0] pl_ready,
    input logic [9*8-1:0] pl_bytes,
    input logic [8:0] pl_last,
    input logic sb_valid,
    input logic sb_ready,
    input logic [511:0] sb_data,
    input logic [6:0] sb_bytes,
    input logic [1:0] sb_slot,
    input logic sb_eoj,
    input logic [31:0] sb_chunk_off,
    input logic [39:0] sb_dec_off,
    input logic stg_phase,
    input logic oq_head_valid,
    input logic [OQ_W-1:0] oq_head_entry,
    input logic oq_head_eoj,
    input logic oq_head_dead,
    input logic oq_head_done,
    input logic [PAGE_W+3:0] oq_head_written,
    input logic rd_pop,
    input logic rd_issue_r0,
    input logic wr_alloc_a,
    input logic [PAGE_W-1:0] pg_alloc_page,
    input logic [PAGE_W:0] pg_free_count,
    input logic rd_free,
    input logic [PAGE_W-1:0] rd_free_page,
    input logic wr_upd_valid_b,
    input logic [OQ_W-1:0] wr_upd_entry_b,
    input logic wr_upd_alloc_b,
    input logic wr_ram_valid_b,
    input logic wr_ram_bank_b,
    input logic rd_ram_valid_r1,
    input logic rd_ram_bank_r1,
    input logic rd_line_valid_r2,
    input logic ecc_line_valid_r4,
    input logic [2:0] out_count,
    input logic [3:0] job_kill,
    input logic [3:0] stg_busy,
    input logic [3:0] ecc_slot_busy,
    input logic stg_err_valid,
    input logic [1:0] stg_err_slot,
    input logic [7:0] stg_err_code,
    input logic stg_ecc_fixed,
    input logic [1:0] stg_ecc_fixed_slot
);

  localparam int RESERVE = 2;
  localparam int OUT_DEPTH = 4;

  logic [PAGES-1:0] page_owned;
  logic [3:0] held_busy;
  int held[OQ_DEPTH];
  int held_total;
  int owned_total;
  int head_held;

  // busy from the registers of the stages, which the busy flop must follow without delay
  always_comb begin
    for (int s = 0; s < 4; s++) begin
      held_busy[s] = (u_oq.oq_slot_count_q[s] != '0) || ecc_slot_busy[s] ||
          (u_out.out_pending_q[s] != '0) || (u_out.out_valid_q && (int'(u_out.out_slot_q) == s)) ||
          u_out.out_fail_q[s];
    end
  end

  // page ownership, counted here independently of the design
  always_comb begin
    held_total  = 0;
    owned_total = 0;
    for (int e = 0; e < OQ_DEPTH; e++) held_total += held[e];
    for (int p = 0; p < PAGES; p++) owned_total += int'(page_owned[p]);
    head_held = held[oq_head_entry] +
        int'(wr_upd_valid_b && wr_upd_alloc_b && (wr_upd_entry_b == oq_head_entry));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_owned <= '0;
      for (int e = 0; e < OQ_DEPTH; e++) held[e] <= 0;
    end else begin
      if (wr_alloc_a) begin
        assert (!page_owned[pg_alloc_page])
        else $error("page %0d allocated twice", pg_alloc_page);
        page_owned[pg_alloc_page] <= 1'b1;
      end
      if (rd_free) begin
        assert (page_owned[rd_free_page])
        else $error("page %0d freed while not held", rd_free_page);
        page_owned[rd_free_page] <= 1'b0;
      end
      for (int e = 0; e < OQ_DEPTH; e++) begin
        held[e] <= held[e]
            + int'(wr_upd_valid_b && wr_upd_alloc_b && (int'(wr_upd_entry_b) == e))
            - int'(rd_free && (int'(oq_head_entry) == e));
      end
      if (rd_pop) begin
        assert (held[oq_head_entry] == int'(rd_free))
        else $error("entry %0d popped holding %0d pages", oq_head_entry, held[oq_head_entry]);
      end
    end
  end

  // free + held = PAGES, and every held page belongs to an entry
  a_page_total :
  assert property (@(posedge clk) disable iff (!rst_n) owned_total + int'(pg_free_count) == PAGES);
  a_page_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      owned_total == held_total + int'(wr_upd_valid_b && wr_upd_alloc_b));

  // the head can always get a page, now or once the reader frees one of its own
  a_head_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      oq_head_valid && !oq_head_eoj && !oq_head_dead |-> int'(pg_free_count) + head_held >= RESERVE);

  // free list
  a_alloc_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_a |-> pg_free_count != 0);
  a_free_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free |-> int'(pg_free_count) < PAGES);

  // order queue and line fifo
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> oq_head_valid);
  a_line_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_line_valid_r4 |-> int'(out_count) < OUT_DEPTH);

  // one access per bank per cycle, reads on the phase bank; the write lands a cycle after stage b
  a_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ram_valid_r1 |-> rd_ram_bank_r1 == stg_phase);
  a_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ram_valid_b |-> wr_ram_bank_b == stg_phase);

  // sb handshake
  a_sb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) sb_valid && !sb_ready |=> sb_valid);
  a_sb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sb_valid && !sb_ready |=> $stable(
      {sb_data, sb_bytes, sb_slot, sb_eoj, sb_chunk_off, sb_dec_off}
  ));
  a_sb_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_valid |-> (sb_eoj ? sb_bytes == 7'd0 : (sb_bytes != 7'd0 && sb_bytes <= 7'd64)));

  // secded reports
  logic [3:0] stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (job_kill[s]) stopped[s] <= 1'b0;
        else if (stg_err_valid && (int'(stg_err_slot) == s)) stopped[s] <= 1'b1;
      end
    end
  end

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n) stg_err_valid |-> stg_err_code == 8'h30);
  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) stg_err_valid |-> !stopped[stg_err_slot]);
  a_err_live :
  assert property (@(posedge clk) disable iff (!rst_n) stg_err_valid |-> !job_kill[stg_err_slot]);
  a_stopped_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (stopped & ~job_kill & ~stg_busy) == '0);
  a_stopped_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) sb_valid && sb_eoj |-> !stopped[sb_slot]);
  a_fixed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stg_ecc_fixed |-> stg_busy[stg_ecc_fixed_slot]);
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) stg_busy == held_busy);

  // producers and order-queue pushes
  // a producer just taken is awarded again before its next line is seen
  a_ready_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pl_ready & ~pl_valid & ~$past(pl_valid & pl_ready)) == '0);
  a_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pl_ready));
  a_pl_absent :
  assert property (@(posedge clk) disable iff (!rst_n) (pl_ready >> (ENGINES + 1)) == '0);
  // the parser withdraws the entry of a killed job without a handshake
  a_oq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      oq_valid && !oq_ready && !job_kill[oq_slot] |=> oq_valid && $stable(
      {oq_slot, oq_producer, oq_eoj, oq_hdr_off}
  ));
  a_oq_producer :
  assert property (@(posedge clk) disable iff (!rst_n) oq_valid && !oq_eoj |-> oq_producer <= ENGINES);

  generate
    for (genvar p = 0; p < 9; p++) begin : g_pl
      a_pl_hold :
      assert property (@(posedge clk) disable iff (!rst_n) pl_valid[p] && !pl_ready[p] |=> pl_valid[p]);
      a_pl_short_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          pl_valid[p] && (pl_bytes[p*8+:8] < 8'd128) |-> pl_last[p]);
      a_pl_bytes :
      assert property (@(posedge clk) disable iff (!rst_n) pl_valid[p] |-> pl_bytes[p*8+:8] <= 8'd128);
    end
  endgenerate

  // page owners and reader progress
  localparam int READ_STALL_LIMIT = 5;

  logic [OQ_W-1:0] page_owner[PAGES];
  logic [PAGE_W+3:0] lines_issued;
  int read_stall;
  logic read_work;

  // the reader is held on purpose while corrected words wait to be reported or a job is stopped
  always_comb begin
    read_work = oq_head_valid && !oq_head_dead && (oq_head_eoj || (oq_head_written != lines_issued)) &&
        (ecc_slot_busy == '0) && (stopped == '0) && !stg_err_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PAGES; p++) page_owner[p] <= '0;
      lines_issued <= '0;
      read_stall   <= 0;
    end else begin
      if (wr_alloc_a) page_owner[pg_alloc_page] <= u_wr.wr_sel_entry_a;
      if (rd_pop) lines_issued <= '0;
      else if (rd_issue_r0) lines_issued <= lines_issued + 1'b1;
      if (rd_issue_r0 || !sb_ready || !read_work) read_stall <= 0;
      else read_stall <= read_stall + 1;
    end
  end

  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_a |-> !page_owned[pg_alloc_page]);
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free |-> page_owned[rd_free_page]);
  a_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free |-> page_owner[rd_free_page] == oq_head_entry);
  a_pop_released :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> held[oq_head_entry] == int'(rd_free));
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pg_free_count) == PAGES - int'(u_page.pg_fresh_q) + int'(u_page.pg_list_count));
  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) read_stall < READ_STALL_LIMIT);
  a_dead_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      oq_head_valid && oq_head_dead && oq_head_done |-> rd_free || rd_pop);

  // order queue occupancy, its pointers and the per-slot counts that drive busy
  int oq_slot_total;

  always_comb begin
    oq_slot_total = 0;
    for (int s = 0; s < 4; s++) oq_slot_total += int'(u_oq.oq_slot_count_q[s]);
  end

  a_oq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(u_oq.oq_count_q) <= OQ_DEPTH) && (oq_head_valid == (u_oq.oq_count_q != '0)) &&
      (oq_ready == (int'(u_oq.oq_count_q) != OQ_DEPTH)));
  a_oq_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      OQ_W'(u_oq.oq_tail_q - u_oq.oq_head_q) == OQ_W'(u_oq.oq_count_q));
  a_oq_slots :
  assert property (@(posedge clk) disable iff (!rst_n) oq_slot_total == int'(u_oq.oq_count_q));

  // reset values
  hw_reset_sva #(
      .WIDTH(9)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({
        oq_ready,
        pl_ready == '0,
        !sb_valid,
        !stg_err_valid,
        !stg_ecc_fixed,
        stg_busy == '0,
        int'(pg_free_count) == PAGES,
        out_count == '0,
        !oq_head_valid
      })
  );

endmodule

bind hw_stg hw_stg_sva #(
    .PAGES   (PAGES),
    .PAGE_W  (PAGE_W),
    .ENGINES (ENGINES),
    .OQ_DEPTH(OQ_DEPTH),
    .OQ_W    (OQ_W)
) u_sva (.*);
