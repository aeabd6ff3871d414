module hw_job_table_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        fetch_alloc_valid,
    input wire [ 3:0] fetch_alloc_index,
    input wire        fetch_alloc_aborted,
    input wire        regs_abort_valid,
    input wire        regs_abort_all,
    input wire [ 3:0] regs_abort_index,
    input wire        js_valid,
    input wire        js_ready,
    input wire [ 1:0] js_slot,
    input wire [ 3:0] any_busy,
    input wire [ 3:0] job_kill,
    input wire        rec_valid,
    input wire        rec_ready,
    input wire [31:0] rec_status,
    input wire [ 1:0] rec_slot,
    input wire        rec_done_valid,
    input wire [ 1:0] rec_done_slot,
    input wire [ 3:0] table_ring_done,
    input wire [ 2:0] table_slots_used,
    input wire        table_slot_free,
    input wire        table_rec_event_valid,
    input wire [ 3:0] table_rec_event_index,
    input wire [ 7:0] state,
    input wire [ 3:0] doomed,
    input wire [ 3:0] started,
    input wire [ 3:0] torn,
    input wire [ 3:0] abort_kill
);

  localparam SLOTS = 4;
  localparam SLOT_FREE = 2'd0;
  localparam SLOT_RETIRING = 2'd3;
  localparam STATUS_DONE = 2'd0;
  localparam STATUS_ABORTED = 2'd2;
  localparam RECORD_BOUND = 6;

  // jobs numbered in submission order; a job's number is its ring index and its low bits its slot
  reg  [3:0] alloc_count_q;
  reg  [3:0] rec_count_q;
  reg  [3:0] done_count_q;
  reg  [1:0] written_slot_q [SLOTS];
  reg  [3:0] queued_abort_q;
  reg  [3:0] flight_abort_q;
  reg  [3:0] record_abort_q;
  reg  [3:0] record_stall_q;

  wire       rec_fire = rec_valid && rec_ready;
  wire [3:0] jobs_open = alloc_count_q - done_count_q;
  wire [3:0] records_open = alloc_count_q - rec_count_q;
  wire [3:0] records_out = rec_count_q - done_count_q;
  wire [1:0] head_slot = rec_count_q[1:0];
  wire [1:0] rec_state = rec_status[9:8];
  wire       rec_abort_hit = regs_abort_valid && (regs_abort_all || (regs_abort_index == rec_status[3:0]));
  reg        slots_match;

  always @(*) begin
    slots_match = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slots_match &= ((state[s*2+:2] != SLOT_FREE) == ({2'b00, 2'(s - done_count_q)} < jobs_open));
    end
  end

  // the oldest job without a record has retired and nothing holds its record back
  wire record_due = (records_open != '0) && (state[head_slot*2+:2] == SLOT_RETIRING) &&
      !any_busy[head_slot] && rec_ready && js_ready && !rec_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q  <= '0;
      rec_count_q    <= '0;
      done_count_q   <= '0;
      queued_abort_q <= '0;
      flight_abort_q <= '0;
      record_abort_q <= '0;
      record_stall_q <= '0;
      for (int s = 0; s < SLOTS; s++) written_slot_q[s] <= '0;
    end else begin
      if (fetch_alloc_valid) alloc_count_q <= alloc_count_q + 1'b1;
      if (rec_fire) begin
        rec_count_q <= rec_count_q + 1'b1;
        written_slot_q[rec_count_q[1:0]] <= rec_slot;
      end
      if (rec_done_valid) done_count_q <= done_count_q + 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (fetch_alloc_valid && (alloc_count_q[1:0] == 2'(s))) begin
          queued_abort_q[s] <= fetch_alloc_aborted;
          flight_abort_q[s] <= 1'b0;
          record_abort_q[s] <= 1'b0;
        end else begin
          if (abort_kill[s] && started[s]) flight_abort_q[s] <= 1'b1;
          if (rec_valid && (rec_slot == 2'(s)) && rec_abort_hit) record_abort_q[s] <= 1'b1;
        end
      end
      if (record_due) record_stall_q <= record_stall_q + 1'b1;
      else record_stall_q <= '0;
    end
  end

  // allocation and record completion as the fetch unit and the record writer deliver them
  alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_alloc_valid |-> table_slot_free);

  alloc_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_alloc_valid |-> fetch_alloc_index == alloc_count_q);

  done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid |-> records_out != '0);

  done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_done_valid |-> rec_done_slot == written_slot_q[done_count_q[1:0]]);

  // exactly one record per job, in submission order
  rec_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> records_open != '0);

  rec_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> rec_slot == head_slot);

  rec_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> rec_status[3:0] == rec_count_q && rec_status[31]);

  rec_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(rec_slot) && $stable(rec_status));

  jobs_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open <= SLOTS && records_out <= jobs_open);

  // slots and ring entries return only at their record
  slots_used_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) table_slots_used == jobs_open[2:0]);

  slot_taken_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) slots_match);

  ring_done_records :
  assert property (@(posedge clk) disable iff (!rst_n) table_ring_done == done_count_q);

  event_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_done_valid |=> table_rec_event_valid && table_rec_event_index == $past(done_count_q));

  // aborts and kills
  queued_abort_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire && queued_abort_q[rec_slot] |-> rec_state == STATUS_ABORTED);

  kill_doomed_only :
  assert property (@(posedge clk) disable iff (!rst_n) (job_kill & ~doomed) == '0);

  rec_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> !job_kill[rec_slot]);

  rec_after_teardown :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> !doomed[rec_slot] || !started[rec_slot] || torn[rec_slot]);

  start_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    js_valid |-> state[js_slot*2+:2] != SLOT_FREE);

  // record issue bound once the writer, the job start port and the job's units are free
  record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_stall_q < RECORD_BOUND);

  queued_abort_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && queued_abort_q[rec_slot]);

  flight_abort_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && flight_abort_q[rec_slot]);

  record_abort_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && record_abort_q[rec_slot] && rec_state == STATUS_DONE);

  abort_all_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_abort_valid && regs_abort_all && $countones(abort_kill) >= 2);

endmodule

bind hw_job_slots hw_job_table_sva u_table_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fetch_alloc_valid    (fetch_alloc_valid),
    .fetch_alloc_index    (fetch_alloc_index),
    .fetch_alloc_aborted  (fetch_alloc_aborted),
    .regs_abort_valid     (regs_abort_valid),
    .regs_abort_all       (regs_abort_all),
    .regs_abort_index     (regs_abort_index),
    .js_valid             (js_valid),
    .js_ready             (js_ready),
    .js_slot              (js_slot),
    .any_busy             (any_busy),
    .job_kill             (job_kill),
    .rec_valid            (rec_valid),
    .rec_ready            (rec_ready),
    .rec_status           (rec_data[31:0]),
    .rec_slot             (rec_slot),
    .rec_done_valid       (rec_done_valid),
    .rec_done_slot        (rec_done_slot),
    .table_ring_done      (table_ring_done),
    .table_slots_used     (table_slots_used),
    .table_slot_free      (table_slot_free),
    .table_rec_event_valid(table_rec_event_valid),
    .table_rec_event_index(table_rec_event_index),
    .state                (state_q),
    .doomed               (doomed_q),
    .started              (started_q),
    .torn                 (torn_q),
    .abort_kill           (abort_kill)
);
