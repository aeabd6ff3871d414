module hw_stg_formal_check #(
    parameter PAGES    = 4,
    parameter PAGE_W   = 2,
    parameter ENGINES  = 2,
    parameter OQ_DEPTH = 4,
    parameter OQ_W     = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sb_ready,
    input logic [                3:0] job_kill,
    input logic                       stg_err_valid,
    input logic [                1:0] stg_err_slot,
    input logic [                3:0] ecc_slot_busy,
    input logic                       wr_alloc_a,
    input logic [         PAGE_W-1:0] pg_alloc_page,
    input logic [           PAGE_W:0] pg_free_count,
    input logic                       rd_free,
    input logic [         PAGE_W-1:0] rd_free_page,
    input logic                       rd_pop,
    input logic                       rd_issue_r0,
    input logic                       oq_head_valid,
    input logic [           OQ_W-1:0] oq_head_entry,
    input logic                       oq_head_eoj,
    input logic                       oq_head_dead,
    input logic                       oq_head_done,
    input logic [         PAGE_W+3:0] oq_head_written,
    input logic                       wr_upd_valid_b,
    input logic [           OQ_W-1:0] wr_upd_entry_b,
    input logic                       wr_upd_written_b,
    input logic                       wr_upd_done_b,
    input logic                       wr_upd_alloc_b,
    input logic                       wr_upd_first_b,
    input logic [         PAGE_W-1:0] wr_upd_page_b,
    input logic                       wr_link_we_b,
    input logic [         PAGE_W-1:0] wr_link_page_b,
    input logic [         PAGE_W-1:0] wr_link_next_b,
    // left open here and joined to the mapped memory flops by the proof script
    input logic [   PAGES*PAGE_W-1:0] link_words,
    input logic [   PAGES*PAGE_W-1:0] free_words,
    input logic [OQ_DEPTH*PAGE_W-1:0] first_words
);

  localparam SLOTS = 4;
  localparam RESERVE = 2;
  localparam PAGE_CAP = 32;
  localparam OUT_DEPTH = 4;
  localparam PRODUCERS = ENGINES + 1;
  localparam LINE_CNT_W = PAGE_W + 4;
  localparam INDEX_W = PAGE_W + 1;
  localparam READ_STALL_LIMIT = 5;

  logic [     PAGES-1:0] page_owned;
  logic [      OQ_W-1:0] page_owner    [   PAGES];
  logic [   INDEX_W-1:0] page_index    [   PAGES];
  logic [   INDEX_W-1:0] held          [OQ_DEPTH];
  logic [   INDEX_W-1:0] entry_taken   [OQ_DEPTH];
  logic [  OQ_DEPTH-1:0] entry_started;
  logic [  OQ_DEPTH-1:0] entry_landed;
  logic [LINE_CNT_W-1:0] lines_issued;
  logic [           3:0] read_stall;
  logic [           3:0] stopped;

  int                    owned_total;
  int                    held_total;
  int                    head_held;
  logic                  upd_alloc;
  logic                  read_work;
  logic [      OQ_W-1:0] alloc_entry;

  // shadow ownership totals
  always_comb begin
    owned_total = 0;
    held_total  = 0;
    for (int p = 0; p < PAGES; p++) owned_total += int'(page_owned[p]);
    for (int e = 0; e < OQ_DEPTH; e++) held_total += int'(held[e]);
    upd_alloc = wr_upd_valid_b && wr_upd_alloc_b;
    head_held = int'(held[oq_head_entry]) + int'(upd_alloc && (wr_upd_entry_b == oq_head_entry));
    read_work = oq_head_valid && !oq_head_dead && (oq_head_eoj || (oq_head_written != lines_issued)) &&
        (ecc_slot_busy == '0) && (stopped == '0) && !stg_err_valid;
    alloc_entry = u_wr.wr_sel_entry_a;
  end

  // page owners, taken when the writer allocates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_owned    <= '0;
      entry_started <= '0;
      entry_landed  <= '0;
      for (int p = 0; p < PAGES; p++) begin
        page_owner[p] <= '0;
        page_index[p] <= '0;
      end
      for (int e = 0; e < OQ_DEPTH; e++) begin
        held[e]        <= '0;
        entry_taken[e] <= '0;
      end
    end else begin
      for (int p = 0; p < PAGES; p++) begin
        if (wr_alloc_a && (pg_alloc_page == PAGE_W'(p))) begin
          page_owned[p] <= 1'b1;
          page_owner[p] <= alloc_entry;
          page_index[p] <= entry_taken[alloc_entry];
        end else if (rd_free && (rd_free_page == PAGE_W'(p))) begin
          page_owned[p] <= 1'b0;
        end
      end
      for (int e = 0; e < OQ_DEPTH; e++) begin
        held[e] <= held[e] + INDEX_W'(upd_alloc && (wr_upd_entry_b == OQ_W'(e)))
            - INDEX_W'(rd_free && (oq_head_entry == OQ_W'(e)));
        if (u_oq.oq_keep && (u_oq.oq_tail_q == OQ_W'(e))) begin
          entry_taken[e]   <= '0;
          entry_started[e] <= 1'b0;
          entry_landed[e]  <= 1'b0;
        end else begin
          if (wr_alloc_a && (alloc_entry == OQ_W'(e))) begin
            entry_taken[e]   <= entry_taken[e] + 1'b1;
            entry_started[e] <= 1'b1;
          end
          if (upd_alloc && (wr_upd_entry_b == OQ_W'(e))) entry_landed[e] <= 1'b1;
        end
      end
    end
  end

  // Reader progress is counted only while no corrected word waits to be reported and no job
  // is stopped by an uncorrectable one, because both hold the reader on purpose.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_issued <= '0;
      read_stall   <= '0;
      stopped      <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (job_kill[s]) stopped[s] <= 1'b0;
        else if (stg_err_valid && (stg_err_slot == 2'(s))) stopped[s] <= 1'b1;
      end
      if (rd_pop) lines_issued <= '0;
      else if (rd_issue_r0) lines_issued <= lines_issued + 1'b1;
      if (rd_issue_r0 || !sb_ready || !read_work) read_stall <= '0;
      else if (read_stall != 4'hf) read_stall <= read_stall + 1'b1;
    end
  end

  // neither shared nor lost
  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_alloc_a || !page_owned[pg_alloc_page]);
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_free || page_owned[rd_free_page]);
  a_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_free || (page_owner[rd_free_page] == oq_head_entry));
  a_pop_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_pop || (held[oq_head_entry] == INDEX_W'(rd_free)));
  a_page_total :
  assert property (@(posedge clk) disable iff (!rst_n) owned_total + int'(pg_free_count) == PAGES);
  a_page_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owned_total == held_total + int'(upd_alloc));
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pg_free_count) == PAGES - int'(u_page.pg_fresh_q) + int'(u_page.pg_list_count));
  a_alloc_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_alloc_a || (pg_free_count != '0));
  a_free_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_free || (int'(pg_free_count) < PAGES));

  // head reserve
  a_head_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      !oq_head_valid || oq_head_eoj || oq_head_dead || (int'(pg_free_count) + head_held >= RESERVE));

  // progress
  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) read_stall < READ_STALL_LIMIT);
  a_dead_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(oq_head_valid && oq_head_dead && oq_head_done) || rd_free || rd_pop);

  // The lemmas below make the ownership properties inductive. They describe every page as
  // fresh, on the free list once, or at one position of one entry's page chain.

  logic [  OQ_DEPTH-1:0] entry_valid;
  logic [  OQ_DEPTH-1:0] entry_chunk;
  logic [  OQ_DEPTH-1:0] entry_open;
  logic [   INDEX_W-1:0] entry_low       [OQ_DEPTH];
  logic [   INDEX_W-1:0] entry_span      [OQ_DEPTH];
  logic [LINE_CNT_W-1:0] entry_lines     [OQ_DEPTH];
  logic [  OQ_DEPTH-1:0] inflight_alloc;
  logic [  OQ_DEPTH-1:0] inflight_write;
  logic [  OQ_DEPTH-1:0] inflight_done;
  logic [    PAGE_W-1:0] link_of         [   PAGES];
  logic [    PAGE_W-1:0] free_slot       [   PAGES];
  logic [    PAGE_W-1:0] first_of        [OQ_DEPTH];

  logic                  lemma_queue;
  logic                  lemma_entry;
  logic                  lemma_owned;
  logic                  lemma_chain;
  logic                  lemma_stage_b;
  logic                  lemma_writer;
  logic                  lemma_reader;
  logic                  lemma_free_list;
  logic                  lemma_reserve;

  // memory words
  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      link_of[p]   = link_words[p*PAGE_W+:PAGE_W];
      free_slot[p] = free_words[p*PAGE_W+:PAGE_W];
    end
    for (int e = 0; e < OQ_DEPTH; e++) first_of[e] = first_words[e*PAGE_W+:PAGE_W];
  end

  // entry view
  always_comb begin
    for (int e = 0; e < OQ_DEPTH; e++) begin
      entry_valid[e] = ({1'b0, OQ_W'(OQ_W'(e) - oq_head_entry)} < u_oq.oq_count_q);
      entry_chunk[e] = entry_valid[e] && !u_oq.oq_eoj_q[e];
      entry_low[e] = (oq_head_valid && (oq_head_entry == OQ_W'(e))) ? u_rd.rd_freed_q : '0;
      entry_span[e] = entry_taken[e] - entry_low[e];
      inflight_alloc[e] = upd_alloc && (wr_upd_entry_b == OQ_W'(e));
      inflight_write[e] = wr_upd_valid_b && wr_upd_written_b && (wr_upd_entry_b == OQ_W'(e));
      inflight_done[e] = wr_upd_valid_b && wr_upd_done_b && (wr_upd_entry_b == OQ_W'(e));
      entry_lines[e] = u_oq.oq_written_q[e] + LINE_CNT_W'(inflight_write[e]);
      entry_open[e] = 1'b0;
      for (int p = 0; p < PRODUCERS; p++) begin
        if ((u_wr.wr_count_q[p] != '0) && (u_wr.wr_entry_q[p] == OQ_W'(e))) entry_open[e] = 1'b1;
      end
    end
  end

  // queue pointers
  always_comb begin
    lemma_queue = (u_oq.oq_count_q <= OQ_DEPTH) &&
        (u_oq.oq_tail_q == OQ_W'(oq_head_entry + u_oq.oq_count_q[OQ_W-1:0])) &&
        (oq_head_valid == (u_oq.oq_count_q != '0));
  end

  // entries
  always_comb begin
    lemma_entry = 1'b1;
    for (int e = 0; e < OQ_DEPTH; e++) begin
      if (!entry_chunk[e]) begin
        lemma_entry &= (held[e] == '0) && !inflight_alloc[e] && !inflight_write[e] &&
            !inflight_done[e] && !entry_open[e];
        if (entry_valid[e]) begin
          lemma_entry &= u_oq.oq_done_q[e] && !entry_started[e] && !entry_landed[e] &&
              (u_oq.oq_alloc_q[e] == '0) && (u_oq.oq_written_q[e] == '0);
        end
      end else begin
        lemma_entry &= (entry_taken[e] == u_oq.oq_alloc_q[e] + INDEX_W'(inflight_alloc[e]));
        lemma_entry &= (entry_started[e] == (entry_landed[e] || inflight_alloc[e]));
        lemma_entry &= (u_oq.oq_alloc_q[e] == INDEX_W'((u_oq.oq_written_q[e] + 7) >> 3));
        lemma_entry &= (entry_taken[e] == INDEX_W'((entry_lines[e] + 7) >> 3));
        lemma_entry &= (entry_started[e] || (entry_lines[e] == '0));
        lemma_entry &= (entry_landed[e] || ((u_oq.oq_alloc_q[e] == '0) && (u_oq.oq_written_q[e] == '0) &&
                                            (held[e] == '0) && (entry_low[e] == '0)));
        if (oq_head_valid && (oq_head_entry == OQ_W'(e)) && u_rd.rd_have_page_q)
          lemma_entry &= entry_landed[e];
        lemma_entry &= (held[e] == u_oq.oq_alloc_q[e] - entry_low[e]);
        lemma_entry &= (entry_open[e] == !(u_oq.oq_done_q[e] || inflight_done[e]));
        if (u_oq.oq_dead_q[e]) lemma_entry &= !inflight_alloc[e] && !inflight_write[e];
      end
    end
  end

  // owned pages sit inside their entry's window, once per position
  always_comb begin
    lemma_owned = 1'b1;
    for (int e = 0; e < OQ_DEPTH; e++) begin
      automatic int count = 0;
      for (int p = 0; p < PAGES; p++) begin
        if (page_owned[p] && (page_owner[p] == OQ_W'(e))) count++;
      end
      lemma_owned &= (INDEX_W'(count) == (entry_chunk[e] ? entry_span[e] : '0));
    end
    for (int p = 0; p < PAGES; p++) begin
      if (page_owned[p]) begin
        lemma_owned &= entry_chunk[page_owner[p]] &&
            (INDEX_W'(page_index[p] - entry_low[page_owner[p]]) < entry_span[page_owner[p]]);
        for (int q = 0; q < PAGES; q++) begin
          if ((q != p) && page_owned[q] && (page_owner[q] == page_owner[p])) begin
            lemma_owned &= (page_index[q] != page_index[p]);
          end
        end
      end
    end
  end

  // first pages and next-page links
  always_comb begin
    lemma_chain = 1'b1;
    for (int e = 0; e < OQ_DEPTH; e++) begin
      if (entry_chunk[e] && entry_landed[e] &&
          !(oq_head_valid && (oq_head_entry == OQ_W'(e)) && u_rd.rd_have_page_q)) begin
        lemma_chain &= page_owned[first_of[e]] && (page_owner[first_of[e]] == OQ_W'(e)) &&
            (page_index[first_of[e]] == '0);
      end
    end
    for (int p = 0; p < PAGES; p++) begin
      if (page_owned[p] && (INDEX_W'(page_index[p] + 1'b1 - entry_low[page_owner[p]]) <
                            INDEX_W'(u_oq.oq_alloc_q[page_owner[p]] - entry_low[page_owner[p]]))) begin
        lemma_chain &= page_owned[link_of[p]] && (page_owner[link_of[p]] == page_owner[p]) &&
            (page_index[link_of[p]] == INDEX_W'(page_index[p] + 1'b1));
      end
    end
  end

  // writer stage b
  always_comb begin
    lemma_stage_b = 1'b1;
    if (wr_upd_valid_b)
      lemma_stage_b &= entry_chunk[wr_upd_entry_b] && !u_oq.oq_done_q[wr_upd_entry_b];
    if (wr_link_we_b || (wr_upd_valid_b && wr_upd_first_b)) lemma_stage_b &= upd_alloc;
    if (upd_alloc) begin
      lemma_stage_b &= wr_upd_written_b && page_owned[wr_upd_page_b] &&
          (page_owner[wr_upd_page_b] == wr_upd_entry_b) &&
          (page_index[wr_upd_page_b] == u_oq.oq_alloc_q[wr_upd_entry_b]) &&
          (wr_upd_first_b == !entry_landed[wr_upd_entry_b]) &&
          (wr_link_we_b == entry_landed[wr_upd_entry_b]);
    end
    if (wr_link_we_b) begin
      lemma_stage_b &= (wr_link_next_b == wr_upd_page_b) && page_owned[wr_link_page_b] &&
          (page_owner[wr_link_page_b] == wr_upd_entry_b) &&
          (page_index[wr_link_page_b] == INDEX_W'(u_oq.oq_alloc_q[wr_upd_entry_b] - 1'b1));
    end
  end

  // writer per producer
  always_comb begin
    lemma_writer = 1'b1;
    for (int p = 0; p < PRODUCERS; p++) begin
      automatic logic [OQ_W-1:0] entry = u_wr.wr_entry_q[p];
      lemma_writer &= (u_wr.wr_taken_q[p] <= PAGE_CAP);
      if (u_wr.wr_count_q[p] == '0) begin
        lemma_writer &= (u_wr.wr_line_q[p] == '0) && (u_wr.wr_taken_q[p] == '0);
      end else begin
        lemma_writer &= (u_wr.wr_count_q[p] == 1) && entry_chunk[entry];
        lemma_writer &= (u_wr.wr_line_q[p] == entry_lines[entry][2:0]);
        lemma_writer &= ((u_wr.wr_taken_q[p] == '0) == !entry_started[entry]);
        if (entry_started[entry] && (entry_span[entry] != '0)) begin
          lemma_writer &= page_owned[u_wr.wr_page_q[p]] &&
              (page_owner[u_wr.wr_page_q[p]] == entry) &&
              (page_index[u_wr.wr_page_q[p]] == INDEX_W'(entry_taken[entry] - 1'b1));
        end
        for (int q = 0; q < PRODUCERS; q++) begin
          if ((q != p) && (u_wr.wr_count_q[q] != '0)) lemma_writer &= (u_wr.wr_entry_q[q] != entry);
        end
      end
    end
  end

  // reader on the head entry
  always_comb begin
    automatic logic [LINE_CNT_W-1:0] unread = u_oq.oq_written_q[oq_head_entry] - u_rd.rd_lines_q;
    automatic logic [LINE_CNT_W-1:0] last_read = u_rd.rd_lines_q - 1'b1;
    lemma_reader = (lines_issued == u_rd.rd_lines_q);
    if (!oq_head_valid || oq_head_eoj || !u_rd.rd_have_page_q) begin
      lemma_reader &= (u_rd.rd_lines_q == '0) && (u_rd.rd_freed_q == '0) && !u_rd.rd_page_freed_q &&
          !u_rd.rd_have_page_q;
    end
    if (oq_head_valid && !oq_head_eoj) begin
      lemma_reader &= (unread <= 8 * PAGES);
      if (u_rd.rd_have_page_q && !u_rd.rd_page_freed_q) begin
        lemma_reader &= (u_rd.rd_freed_q == INDEX_W'(last_read >> 3)) &&
            page_owned[u_rd.rd_page_q] && (page_owner[u_rd.rd_page_q] == oq_head_entry) &&
            (page_index[u_rd.rd_page_q] == u_rd.rd_freed_q);
      end
      if (u_rd.rd_page_freed_q) begin
        lemma_reader &= oq_head_dead;
        if (u_oq.oq_alloc_q[oq_head_entry] != u_rd.rd_freed_q) begin
          lemma_reader &= page_owned[link_of[u_rd.rd_page_q]] &&
              (page_owner[link_of[u_rd.rd_page_q]] == oq_head_entry) &&
              (page_index[link_of[u_rd.rd_page_q]] == u_rd.rd_freed_q);
        end
      end
    end
  end

  // free list and fresh pages
  always_comb begin
    lemma_free_list = (u_page.pg_fresh_q <= PAGES) && (u_page.pg_list_count <= PAGES) &&
        (u_page.u_free_list.wr_ptr_q ==
         PAGE_W'(u_page.u_free_list.rd_ptr_q + u_page.pg_list_count[PAGE_W-1:0])) &&
        (owned_total + int'(u_page.pg_list_count) + PAGES - int'(u_page.pg_fresh_q) == PAGES);
    for (int p = 0; p < PAGES; p++) begin
      if (p >= u_page.pg_fresh_q) lemma_free_list &= !page_owned[p];
    end
    for (int i = 0; i < PAGES; i++) begin
      if (i < u_page.pg_list_count) begin
        automatic logic [PAGE_W-1:0] page = free_slot[PAGE_W'(u_page.u_free_list.rd_ptr_q+i)];
        lemma_free_list &= !page_owned[page] && ({1'b0, page} < u_page.pg_fresh_q);
        for (int j = 0; j < PAGES; j++) begin
          if ((j > i) && (j < u_page.pg_list_count)) begin
            lemma_free_list &= (free_slot[PAGE_W'(u_page.u_free_list.rd_ptr_q+j)] != page);
          end
        end
      end
    end
  end

  // reserve for whichever entry is at the head
  always_comb begin
    lemma_reserve = oq_head_valid ? (int'(pg_free_count) + head_held >= RESERVE) :
        (int'(pg_free_count) == PAGES);
  end

  l_queue :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_queue);
  l_out :
  assert property (@(posedge clk) disable iff (!rst_n) u_rd.rd_in_flight_r0 <= OUT_DEPTH);
  l_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_out.out_fail_q == (stopped | (stg_err_valid ? (4'b0001 << stg_err_slot) : 4'b0000)));
  l_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_entry);
  l_owned :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_owned);
  l_chain :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_chain);
  l_stage_b :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_stage_b);
  l_writer :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_writer);
  l_reader :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_reader);
  l_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_free_list);
  l_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) lemma_reserve);

  // reachability
  c_reserve_taken :
  cover property (@(posedge clk) disable iff (!rst_n) wr_alloc_a && (pg_free_count <= RESERVE));
  c_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) pg_free_count == '0);
  c_page_reused :
  cover property (@(posedge clk) disable iff (!rst_n) wr_alloc_a && (u_page.pg_fresh_q == PAGES));
  c_teardown :
  cover property (@(posedge clk) disable iff (!rst_n) rd_free && oq_head_dead);
  c_read_stall :
  cover property (@(posedge clk) disable iff (!rst_n) read_stall == READ_STALL_LIMIT - 1);

endmodule

bind hw_stg hw_stg_formal_check #(
    .PAGES   (PAGES),
    .PAGE_W  (PAGE_W),
    .ENGINES (ENGINES),
    .OQ_DEPTH(OQ_DEPTH),
    .OQ_W    (OQ_W)
) u_formal_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .sb_ready        (sb_ready),
    .job_kill        (job_kill),
    .stg_err_valid   (stg_err_valid),
    .stg_err_slot    (stg_err_slot),
    .ecc_slot_busy   (ecc_slot_busy),
    .wr_alloc_a      (wr_alloc_a),
    .pg_alloc_page   (pg_alloc_page),
    .pg_free_count   (pg_free_count),
    .rd_free         (rd_free),
    .rd_free_page    (rd_free_page),
    .rd_pop          (rd_pop),
    .rd_issue_r0     (rd_issue_r0),
    .oq_head_valid   (oq_head_valid),
    .oq_head_entry   (oq_head_entry),
    .oq_head_eoj     (oq_head_eoj),
    .oq_head_dead    (oq_head_dead),
    .oq_head_done    (oq_head_done),
    .oq_head_written (oq_head_written),
    .wr_upd_valid_b  (wr_upd_valid_b),
    .wr_upd_entry_b  (wr_upd_entry_b),
    .wr_upd_written_b(wr_upd_written_b),
    .wr_upd_done_b   (wr_upd_done_b),
    .wr_upd_alloc_b  (wr_upd_alloc_b),
    .wr_upd_first_b  (wr_upd_first_b),
    .wr_upd_page_b   (wr_upd_page_b),
    .wr_link_we_b    (wr_link_we_b),
    .wr_link_page_b  (wr_link_page_b),
    .wr_link_next_b  (wr_link_next_b),
    .link_words      (),
    .free_words      (),
    .first_words     ()
);
