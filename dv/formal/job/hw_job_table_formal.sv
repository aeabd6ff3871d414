module hw_job_table_formal (
    clk,
    fetch_alloc_valid,
    fetch_alloc_index,
    fetch_alloc_aborted,
    fetch_alloc_code,
    fetch_alloc_desc,
    fetch_abort_marked,
    fetch_busy,
    fetch_marked_any,
    regs_abort_valid,
    regs_abort_all,
    regs_abort_index,
    js_ready,
    chk_busy,
    inf_busy,
    stg_busy,
    hdr_busy,
    dec_busy,
    flt_busy,
    rd_busy,
    wr_busy,
    err_valid,
    err_slot,
    err_code,
    wr_eoj_valid,
    wr_eoj_slot,
    rec_ready,
    rec_done_valid,
    rec_done_slot,
    rec_done_err
);

  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  `include "hw_rec.vh"

  localparam DESC_W = DESC_WORDS * 32;
  localparam SOURCES = 8;
  localparam SLOT_FREE = 2'd0;
  localparam SLOT_RETIRING = 2'd3;
  localparam RECORD_BOUND = 6;

  input logic clk;
  input logic fetch_alloc_valid;
  input logic [HW_RING_W-1:0] fetch_alloc_index;
  input logic fetch_alloc_aborted;
  input logic [ERR_CODE_W-1:0] fetch_alloc_code;
  input logic [DESC_W-1:0] fetch_alloc_desc;
  input logic fetch_abort_marked;
  input logic fetch_busy;
  input logic fetch_marked_any;
  input logic regs_abort_valid;
  input logic regs_abort_all;
  input logic [HW_RING_W-1:0] regs_abort_index;
  input logic js_ready;
  input logic [HW_SLOTS-1:0] chk_busy;
  input logic [HW_SLOTS-1:0] inf_busy;
  input logic [HW_SLOTS-1:0] stg_busy;
  input logic [HW_SLOTS-1:0] hdr_busy;
  input logic [HW_SLOTS-1:0] dec_busy;
  input logic [HW_SLOTS-1:0] flt_busy;
  input logic [HW_SLOTS-1:0] rd_busy;
  input logic [HW_SLOTS-1:0] wr_busy;
  input logic [SOURCES-1:0] err_valid;
  input logic [SOURCES*HW_SLOT_W-1:0] err_slot;
  input logic [ERR_CODE_W-1:0] err_code;
  input logic wr_eoj_valid;
  input logic [HW_SLOT_W-1:0] wr_eoj_slot;
  input logic rec_ready;
  input logic rec_done_valid;
  input logic [HW_SLOT_W-1:0] rec_done_slot;
  input logic rec_done_err;

  logic                   rst_n;
  logic                   reset_done_q = 1'b0;
  logic [   HW_SLOTS-1:0] job_kill;
  logic                   js_valid;
  logic [  HW_SLOT_W-1:0] js_slot;
  logic                   rec_valid;
  logic [  HW_DATA_W-1:0] rec_data;
  logic [  HW_SLOT_W-1:0] rec_slot;
  logic [  HW_RING_W-1:0] table_ring_done;
  logic [    HW_SLOT_W:0] table_slots_used;
  logic                   table_slot_free;
  logic                   table_rec_event_valid;
  logic [  HW_RING_W-1:0] table_rec_event_index;
  logic [   HW_SLOTS-1:0] job_zlib;
  logic [  HW_SLOT_W-1:0] table_alloc_slot;

  // one reset cycle, then run
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  hw_job_config u_config (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_alloc_valid  (fetch_alloc_valid),
      .fetch_alloc_aborted(fetch_alloc_aborted),
      .fetch_alloc_code   (fetch_alloc_code),
      .fetch_alloc_desc   (fetch_alloc_desc),
      .table_alloc_slot   (table_alloc_slot),
      .job_stream_addr    (),
      .job_stream_len     (),
      .job_zlib           (job_zlib),
      .job_chunk_limit    (),
      .job_width          (),
      .job_signed         (),
      .job_count          (),
      .job_mode           (),
      .job_op_a           (),
      .job_op_b           (),
      .job_bound_a        (),
      .job_bound_b        (),
      .job_bmi_addr       (),
      .job_out_addr       (),
      .job_out_cap        (),
      .job_bmo_addr       (),
      .job_bmo_en         ()
  );

  // Every error source reports on its own slot port with a shared code, because the codes and
  // offsets of a failing job only reach the record and never steer the slot sequence.
  hw_job_slots u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fetch_alloc_valid        (fetch_alloc_valid),
      .fetch_alloc_index        (fetch_alloc_index),
      .fetch_alloc_aborted      (fetch_alloc_aborted),
      .fetch_alloc_code         (fetch_alloc_code),
      .fetch_alloc_desc         (fetch_alloc_desc),
      .fetch_abort_marked       (fetch_abort_marked),
      .fetch_busy               (fetch_busy),
      .fetch_marked_any         (fetch_marked_any),
      .regs_abort_valid         (regs_abort_valid),
      .regs_abort_all           (regs_abort_all),
      .regs_abort_index         (regs_abort_index),
      .table_alloc_slot         (table_alloc_slot),
      .job_zlib                 (job_zlib),
      .job_kill                 (job_kill),
      .job_kill_next            (),
      .js_valid                 (js_valid),
      .js_ready                 (js_ready),
      .js_slot                  (js_slot),
      .chk_busy                 (chk_busy),
      .inf_busy                 (inf_busy),
      .stg_busy                 (stg_busy),
      .hdr_busy                 (hdr_busy),
      .dec_busy                 (dec_busy),
      .flt_busy                 (flt_busy),
      .rd_busy                  (rd_busy),
      .wr_busy                  (wr_busy),
      .chk_err_valid            (err_valid[0]),
      .chk_err_slot             (err_slot[0*HW_SLOT_W+:HW_SLOT_W]),
      .chk_err_code             (err_code),
      .chk_err_soff             ('0),
      .inf_err_valid            (err_valid[1]),
      .inf_err_slot             (err_slot[1*HW_SLOT_W+:HW_SLOT_W]),
      .inf_err_code             (err_code),
      .inf_err_soff             ('0),
      .stg_err_valid            (err_valid[2]),
      .stg_err_slot             (err_slot[2*HW_SLOT_W+:HW_SLOT_W]),
      .stg_err_code             (err_code),
      .stg_err_soff             ('0),
      .stg_err_doff             ('0),
      .hdr_err_valid            (err_valid[3]),
      .hdr_err_slot             (err_slot[3*HW_SLOT_W+:HW_SLOT_W]),
      .hdr_err_code             (err_code),
      .hdr_err_soff             ('0),
      .hdr_err_doff             ('0),
      .dec_err_valid            (err_valid[4]),
      .dec_err_slot             (err_slot[4*HW_SLOT_W+:HW_SLOT_W]),
      .dec_err_code             (err_code),
      .dec_err_soff             ('0),
      .dec_err_doff             ('0),
      .rd_err_valid             (err_valid[5]),
      .rd_err_slot              (err_slot[5*HW_SLOT_W+:HW_SLOT_W]),
      .wr_err_valid             (err_valid[6]),
      .wr_err_slot              (err_slot[6*HW_SLOT_W+:HW_SLOT_W]),
      .wr_err_code              (err_code),
      .stg_ecc_fixed            (err_valid[7]),
      .stg_ecc_fixed_slot       (err_slot[7*HW_SLOT_W+:HW_SLOT_W]),
      .wr_eoj_valid             (wr_eoj_valid),
      .wr_eoj_slot              (wr_eoj_slot),
      .wr_eoj_values            ('0),
      .wr_eoj_rows              ('0),
      .wr_eoj_out_bytes         ('0),
      .wr_eoj_bmo_bytes         ('0),
      .rec_valid                (rec_valid),
      .rec_ready                (rec_ready),
      .rec_addr                 (),
      .rec_data                 (rec_data),
      .rec_slot                 (rec_slot),
      .rec_done_valid           (rec_done_valid),
      .rec_done_slot            (rec_done_slot),
      .rec_done_err             (rec_done_err),
      .rd_bmi_open              (),
      .table_ring_done          (table_ring_done),
      .table_slots_used         (table_slots_used),
      .table_slot_free          (table_slot_free),
      .table_idle               (),
      .table_rec_event_valid    (table_rec_event_valid),
      .table_rec_event_err      (),
      .table_rec_event_fail     (),
      .table_rec_event_index    (table_rec_event_index),
      .table_abort_ignored_valid(),
      .table_abort_ignored_index()
  );

  // Jobs are numbered in submission order by three counters of the ring size. A job's number
  // is its ring index and its low bits are its table slot.
  logic [HW_RING_W-1:0] alloc_count_q;
  logic [HW_RING_W-1:0] rec_count_q;
  logic [HW_RING_W-1:0] done_count_q;
  logic [HW_RING_W-1:0] event_expect_q;
  logic [HW_SLOT_W-1:0] written_slot_q [HW_SLOTS];
  logic [ HW_SLOTS-1:0] queued_abort_q;
  logic [ HW_SLOTS-1:0] flight_abort_q;
  logic [ HW_SLOTS-1:0] record_abort_q;
  logic                 rec_waiting_q;
  logic [         33:0] rec_held_q;
  logic [          3:0] record_stall_q;

  logic                 rec_fire;
  logic [HW_RING_W-1:0] jobs_open;
  logic [HW_RING_W-1:0] records_open;
  logic [HW_RING_W-1:0] records_out;
  logic [HW_SLOT_W-1:0] head_slot;
  logic [         31:0] rec_status;
  logic [ HW_SLOTS-1:0] any_busy;
  logic [ HW_SLOTS-1:0] abort_hit;
  logic                 slots_match;
  logic                 record_due;

  assign rec_fire = rec_valid && rec_ready;
  assign jobs_open = alloc_count_q - done_count_q;
  assign records_open = alloc_count_q - rec_count_q;
  assign records_out = rec_count_q - done_count_q;
  assign head_slot = rec_count_q[HW_SLOT_W-1:0];
  assign rec_status = rec_data[REC_W_STATUS*32+:32];
  assign any_busy = chk_busy | inf_busy | stg_busy | hdr_busy | dec_busy | flt_busy | rd_busy | wr_busy;

  always_comb begin
    for (int s = 0; s < HW_SLOTS; s++) begin
      abort_hit[s] = regs_abort_valid &&
          (regs_abort_all || (u_slots.ring_index_q[s] == regs_abort_index));
    end
  end

  // a slot is taken exactly while its job has no finished record
  always_comb begin
    slots_match = 1'b1;
    for (int s = 0; s < HW_SLOTS; s++) begin
      slots_match &= ((u_slots.state_q[s*2+:2] != SLOT_FREE) ==
                      (HW_RING_W'(HW_SLOT_W'(s - done_count_q)) < jobs_open));
    end
  end

  // the oldest job without a record has retired and nothing holds its record back
  assign record_due = (records_open != '0) &&
      (u_slots.state_q[head_slot*2+:2] == SLOT_RETIRING) && !any_busy[head_slot] && rec_ready &&
      js_ready && !rec_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q  <= '0;
      rec_count_q    <= '0;
      done_count_q   <= '0;
      event_expect_q <= '0;
      queued_abort_q <= '0;
      flight_abort_q <= '0;
      record_abort_q <= '0;
      record_stall_q <= '0;
      for (int s = 0; s < HW_SLOTS; s++) written_slot_q[s] <= '0;
    end else begin
      if (fetch_alloc_valid) alloc_count_q <= alloc_count_q + 1'b1;
      if (rec_fire) begin
        rec_count_q <= rec_count_q + 1'b1;
        written_slot_q[rec_count_q[HW_SLOT_W-1:0]] <= rec_slot;
      end
      if (rec_done_valid) begin
        done_count_q   <= done_count_q + 1'b1;
        event_expect_q <= done_count_q;
      end
      for (int s = 0; s < HW_SLOTS; s++) begin
        if (fetch_alloc_valid && (alloc_count_q[HW_SLOT_W-1:0] == HW_SLOT_W'(s))) begin
          queued_abort_q[s] <= fetch_alloc_aborted;
          flight_abort_q[s] <= 1'b0;
          record_abort_q[s] <= 1'b0;
        end else begin
          if (abort_hit[s] && u_slots.started_q[s] && !u_slots.doomed_q[s]) flight_abort_q[s] <= 1'b1;
          if (abort_hit[s] && rec_valid && (rec_slot == HW_SLOT_W'(s))) record_abort_q[s] <= 1'b1;
        end
      end
      if (record_due) record_stall_q <= record_stall_q + 1'b1;
      else record_stall_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    rec_waiting_q <= rst_n && rec_valid && !rec_ready;
    rec_held_q    <= {rec_slot, rec_status};
  end

  // Allocation follows the fetch unit, which starts a descriptor only while a table slot is
  // free and hands over ring entries in ring order, one entry per allocation.
  m_alloc_room :
  assume property (@(posedge clk) disable iff (!rst_n) !fetch_alloc_valid || table_slot_free);
  m_alloc_index :
  assume property (@(posedge clk) disable iff (!rst_n)
      !fetch_alloc_valid || (fetch_alloc_index == alloc_count_q));

  // The record writer reports each record it took once, in the order taken, because every
  // record write carries the same AXI id.
  m_done_taken :
  assume property (@(posedge clk) disable iff (!rst_n) !rec_done_valid || (records_out != '0));
  m_done_order :
  assume property (@(posedge clk) disable iff (!rst_n)
      !rec_done_valid || (rec_done_slot == written_slot_q[done_count_q[HW_SLOT_W-1:0]]));

  // exactly one record per job, in submission order
  a_rec_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_fire || (records_open != '0));
  a_rec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_fire || (rec_slot == head_slot));
  a_rec_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_fire || (rec_status[REC_ST_INDEX_LSB+:REC_ST_INDEX_W] == rec_count_q));
  a_rec_valid_bit :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_fire || rec_status[REC_ST_VALID_BIT]);
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_waiting_q || (rec_valid && ({rec_slot, rec_status} == rec_held_q)));
  a_jobs_open :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open <= HW_SLOTS);
  a_records_order :
  assert property (@(posedge clk) disable iff (!rst_n) records_out <= jobs_open);

  // slots and ring entries return only at their record
  a_slots_used :
  assert property (@(posedge clk) disable iff (!rst_n) table_slots_used == jobs_open[HW_SLOT_W:0]);
  a_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n) slots_match);
  a_ring_done :
  assert property (@(posedge clk) disable iff (!rst_n) table_ring_done == done_count_q);
  a_event_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      !table_rec_event_valid || (table_rec_event_index == event_expect_q));

  // aborts and kills
  a_queued_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_fire || !queued_abort_q[rec_slot] ||
      (rec_status[REC_ST_STATUS_LSB+:REC_ST_STATUS_W] == STATUS_ABORTED));
  a_kill_doomed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_kill & ~u_slots.doomed_q) == '0);
  a_rec_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_valid || !job_kill[rec_slot]);
  a_rec_after_teardown :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_valid || !u_slots.doomed_q[rec_slot] || !u_slots.started_q[rec_slot] ||
      u_slots.torn_q[rec_slot]);
  a_start_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !js_valid || (u_slots.state_q[js_slot*2+:2] != SLOT_FREE));

  // record issue bound once the writer, the job start port and the job's units are free
  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_stall_q < RECORD_BOUND);

  // reachability
  c_queued_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && queued_abort_q[rec_slot]);
  c_flight_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_fire && flight_abort_q[rec_slot] && u_slots.torn_q[rec_slot]);
  c_record_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && record_abort_q[rec_slot] &&
      (rec_status[REC_ST_STATUS_LSB+:REC_ST_STATUS_W] == STATUS_DONE));
  c_abort_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort_valid && regs_abort_all && ($countones(u_slots.abort_kill) >= 2));
  c_full_table :
  cover property (@(posedge clk) disable iff (!rst_n) (jobs_open == HW_SLOTS) && rec_done_valid);
  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) (done_count_q == 4'hf) && rec_done_valid);

endmodule
