module hw_dec_sva (
    input wire clk,
    input wire rst_n,
    input wire rc_valid,
    input wire rc_ready,
    input wire [1:0] rc_slot,
    input wire [1:0] rc_type,
    input wire [9:0] rc_len,
    input wire rc_half,
    input wire [63:0] rc_first,
    input wire [63:0] rc_delta,
    input wire rc_fixed,
    input wire rc_eoj,
    input wire [31:0] rc_soff,
    input wire [39:0] rc_doff,
    input wire rb_rd_en,
    input wire rb_rd_half,
    input wire rb_release,
    input wire rb_release_half,
    input wire [127:0] job_count,
    input wire [3:0] job_kill,
    input wire [3:0] dec_busy,
    input wire dv_valid,
    input wire dv_ready,
    input wire [1023:0] dv_data,
    input wire [4:0] dv_count,
    input wire [31:0] dv_row,
    input wire [1:0] dv_slot,
    input wire dv_eoj,
    input wire dec_err_valid,
    input wire [1:0] dec_err_slot,
    input wire [7:0] dec_err_code,
    input wire credit_ok,
    input wire [4:0] credit_used,
    input wire issue,
    input wire push_valid,
    input wire [4:0] queue_stored,
    input wire queue_fetch,
    input wire queue_landing,
    input wire queue_hold_ready,
    input wire [3:0] err_held,
    input wire pt_wr_valid,
    input wire pt_wr_half,
    input wire pt_wr_clear,
    input wire [15:0] pt_wr_lanes,
    input wire [79:0] pt_wr_ordinal,
    input wire [143:0] pt_wr_index,
    input wire [15:0] window_valid,
    input wire [15:0] spread_valid,
    input wire op_valid_s2,
    input wire op_patched_s2,
    input wire step_valid,
    input wire step_half,
    input wire cmd_valid,
    input wire cmd_read,
    input wire cmd_half,
    input wire [1:0] cmd_slot,
    input wire op_valid_s1,
    input wire op_patched_s1,
    input wire look_half_s1,
    input wire queue_fetch_pending,
    input wire [1:0] queue_hold_count,
    input wire [19:0] credit_held,
    input wire [1:0] slice_count
);

  localparam QUEUE_DEPTH = 5'd16;
  localparam SLOTS = 4;

  wire [31:0] dv_limit = job_count[dv_slot*32+:32];

  // run commands held unless killed
  rc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && !rc_ready && !job_kill[rc_slot] |=> rc_valid && $stable(
      {rc_slot, rc_type, rc_len, rc_half, rc_first, rc_delta, rc_fixed, rc_eoj, rc_soff, rc_doff}
  ));

  rc_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && !rc_eoj |-> (rc_len >= 10'd1) && (rc_len <= 10'd512));

  // run buffer
  release_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_release |-> rb_rd_en && (rb_release_half == rb_rd_half));

  read_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rb_rd_en |-> $past(issue && credit_ok));

  // patch lists, written in ordinal order with indices that never fall
  reg [4:0] pt_step_first;
  reg [4:0] pt_step_count;
  reg pt_step_ordered;
  reg pt_step_rising;
  reg [8:0] pt_step_low;
  reg [8:0] pt_step_high;
  reg [8:0] pt_last_index_q[0:1];
  reg [4:0] pt_written_q[0:1];
  integer l;

  always @(*) begin
    pt_step_first = 5'd0;
    pt_step_low = 9'd0;
    for (l = 15; l >= 0; l = l - 1) begin
      if (pt_wr_lanes[l]) begin
        pt_step_first = pt_wr_ordinal[l*5+:5];
        pt_step_low = pt_wr_index[l*9+:9];
      end
    end
    pt_step_count = 5'd0;
    pt_step_ordered = 1'b1;
    pt_step_rising = 1'b1;
    pt_step_high = pt_step_low;
    for (l = 0; l < 16; l = l + 1) begin
      if (pt_wr_lanes[l]) begin
        pt_step_ordered = pt_step_ordered && (pt_wr_ordinal[l*5+:5] == pt_step_first + pt_step_count);
        pt_step_rising = pt_step_rising && (pt_wr_index[l*9+:9] >= pt_step_high);
        pt_step_high = pt_wr_index[l*9+:9];
        pt_step_count = pt_step_count + 5'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_written_q[0] <= 5'd0;
      pt_written_q[1] <= 5'd0;
      pt_last_index_q[0] <= 9'd0;
      pt_last_index_q[1] <= 9'd0;
    end else if (pt_wr_valid && (pt_wr_clear || (pt_wr_lanes != 16'd0))) begin
      pt_written_q[pt_wr_half] <= pt_step_first + pt_step_count;
      pt_last_index_q[pt_wr_half] <= (pt_wr_lanes != 16'd0) ? pt_step_high : 9'd0;
    end
  end

  pt_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) pt_wr_valid |-> pt_step_ordered);

  pt_follows_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_wr_valid && (pt_wr_lanes != 16'd0) |->
      (pt_step_first == (pt_wr_clear ? 5'd0 : pt_written_q[pt_wr_half])));

  pt_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_wr_valid && (pt_wr_lanes != 16'd0) |-> ({1'b0, pt_step_first} + {1'b0, pt_step_count}) <= 6'd31);

  pt_index_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_wr_valid && (pt_wr_lanes != 16'd0) |-> pt_step_rising &&
      (pt_wr_clear || (pt_step_low >= pt_last_index_q[pt_wr_half])));

  // a group's patches are the head of its window and each lands on a lane of its own
  pt_window_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_s2 && op_patched_s2 |-> ((window_valid & (window_valid + 16'd1)) == 16'd0));

  pt_spread_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_s2 && op_patched_s2 |-> $countones(spread_valid) == $countones(window_valid));

  // the patch table of a half is never written while that half is being read
  // a killed command aborts without reading, so its half may already be refilled
  pt_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_wr_valid |-> !(cmd_valid && cmd_read && !job_kill[cmd_slot] && (cmd_half == pt_wr_half)) &&
      !(op_valid_s1 && op_patched_s1 && (look_half_s1 == pt_wr_half)));

  // nor while its compacted step lands one cycle after the write
  pt_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid |-> !(op_valid_s1 && op_patched_s1 && (look_half_s1 == step_half)));

  // decoded values, a killed job's token is still offered and left for the filter to discard
  dv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && !dv_ready |=> dv_valid && $stable(
      {dv_data, dv_count, dv_row, dv_slot, dv_eoj}
  ));

  dv_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid |-> (dv_eoj ? (dv_count == 5'd0) : ((dv_count >= 5'd1) && (dv_count <= 5'd16))));

  dv_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && !dv_eoj && !job_kill[dv_slot] |->
      ({1'b0, dv_row} + {28'd0, dv_count}) <= {1'b0, dv_limit});

  dv_eoj_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && dv_eoj && !job_kill[dv_slot] |-> dv_row == dv_limit);

  dv_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dv_valid |-> dec_busy[dv_slot]);

  // rows follow on within each job
  reg [31:0] next_row_q[0:SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_row
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_row_q[s] <= 32'd0;
        end else if (job_kill[s]) begin
          next_row_q[s] <= 32'd0;
        end else if (dv_valid && dv_ready && (dv_slot == s)) begin
          next_row_q[s] <= dv_eoj ? 32'd0 : dv_row + {27'd0, dv_count};
        end
      end
    end
  endgenerate

  dv_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dv_valid && !job_kill[dv_slot] |-> dv_row == next_row_q[dv_slot]);

  // errors
  err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_err_valid |-> (dec_err_code == 8'h50) || (dec_err_code == 8'h51) || (dec_err_code == 8'h52));

  err_once :
  assert property (@(posedge clk) disable iff (!rst_n) dec_err_valid |=> err_held[$past(
      dec_err_slot
  )] || job_kill[$past(
      dec_err_slot
  )]);

  // credits and queue
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= QUEUE_DEPTH);

  queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_stored < QUEUE_DEPTH);

  queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_fetch |-> queue_stored != 5'd0);

  hold_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_landing |-> queue_hold_ready);

  queue_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_stored <= QUEUE_DEPTH);

  // every group in the queue holds a credit, and the per-slot counts also cover the output slice
  wire [4:0] queue_held = queue_stored + {4'd0, queue_fetch_pending} + {3'd0, queue_hold_count};
  wire [6:0] held_total = {2'd0, credit_held[0+:5]} + {2'd0, credit_held[5+:5]} +
      {2'd0, credit_held[10+:5]} + {2'd0, credit_held[15+:5]};

  credit_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, queue_held} <= {1'b0, credit_used});

  credit_slot_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_total == {2'd0, credit_used} + {5'd0, slice_count});

  // reset values
  hw_reset_sva #(
      .WIDTH(8)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({
        rc_ready,
        !dv_valid,
        !dec_err_valid,
        !rb_rd_en,
        !rb_release,
        dec_busy == 4'd0,
        credit_used == 5'd0,
        queue_stored == 5'd0
      })
  );

endmodule

bind hw_dec hw_dec_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rc_valid        (rc_valid),
    .rc_ready        (rc_ready),
    .rc_slot         (rc_slot),
    .rc_type         (rc_type),
    .rc_len          (rc_len),
    .rc_half         (rc_half),
    .rc_first        (rc_first),
    .rc_delta        (rc_delta),
    .rc_fixed        (rc_fixed),
    .rc_eoj          (rc_eoj),
    .rc_soff         (rc_soff),
    .rc_doff         (rc_doff),
    .rb_rd_en        (rb_rd_en),
    .rb_rd_half      (rb_rd_half),
    .rb_release      (rb_release),
    .rb_release_half (rb_release_half),
    .job_count       (job_count),
    .job_kill        (job_kill),
    .dec_busy        (dec_busy),
    .dv_valid        (dv_valid),
    .dv_ready        (dv_ready),
    .dv_data         (dv_data),
    .dv_count        (dv_count),
    .dv_row          (dv_row),
    .dv_slot         (dv_slot),
    .dv_eoj          (dv_eoj),
    .dec_err_valid   (dec_err_valid),
    .dec_err_slot    (dec_err_slot),
    .dec_err_code    (dec_err_code),
    .credit_ok       (credit_ok),
    .credit_used     (credit_used_q),
    .issue           (issue),
    .push_valid      (push_valid),
    .queue_stored    (u_queue.stored_q),
    .queue_fetch     (u_queue.fetch),
    .queue_landing   (u_queue.fetch_pending_q),
    .queue_hold_ready(u_queue.u_hold.in_ready),
    .err_held        (err_held),
    .pt_wr_valid     (pt_wr_valid),
    .pt_wr_half      (pt_wr_half),
    .pt_wr_clear     (pt_wr_clear),
    .pt_wr_lanes     (pt_wr_lanes),
    .pt_wr_ordinal   (pt_wr_ordinal),
    .pt_wr_index     (pt_wr_index),
    .window_valid    (u_merge.window_valid),
    .spread_valid    (u_merge.spread_valid),
    .op_valid_s2     (op_valid_s2),
    .op_patched_s2   (op_patched_s2),
    .step_valid      (step_valid),
    .step_half       (step_half),
    .cmd_valid       (u_seq.cmd_valid_q),
    .cmd_read        (u_seq.cmd_read_q),
    .cmd_half        (u_seq.cmd_half_q),
    .cmd_slot        (u_seq.cmd_slot_q),
    .op_valid_s1     (u_seq.op_valid_s1),
    .op_patched_s1   (u_seq.op_patched_s1),
    .look_half_s1    (u_patch.look_half_s1),
    .queue_fetch_pending(u_queue.fetch_pending_q),
    .queue_hold_count(u_queue.hold_count),
    .credit_held     ({credit_held_q[3], credit_held_q[2], credit_held_q[1], credit_held_q[0]}),
    .slice_count     ({1'b0, u_out_slice.out_valid_q} + {1'b0, !u_out_slice.spare_empty_q})
);
