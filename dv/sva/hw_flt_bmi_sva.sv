module hw_flt_bmi_sva (
    input wire clk,
    input wire rst_n,
    input wire [3:0] job_kill,
    input wire [2:0] state,
    input wire [1:0] slot,
    input wire request,
    input wire rd_req_ready,
    input wire [4:0] beats,
    input wire [23:0] left,
    input wire [5:0] pending,
    input wire [5:0] held,
    input wire [6:0] room,
    input wire rd_data_valid,
    input wire keep,
    input wire buf_read,
    input wire fetch,
    input wire cur_valid,
    input wire next_valid,
    input wire bmi_hit,
    input wire bmi_take,
    input wire bmi_straddle
);

  localparam DEPTH = 32;

  // a granted burst always fits the buffer
  room_for_burst :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> room >= {2'd0, beats});

  buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending + held <= DEPTH);

  // requests stay inside the job's bitmap-in window
  burst_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> (beats != 5'd0) && ({19'd0, beats} <= left));

  request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    request && !rd_req_ready && !job_kill[slot] |=> request);

  // beats only arrive for reads in flight
  no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> pending != 6'd0);

  buffer_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read |-> held != 6'd0);

  buffer_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> held < DEPTH);

  // window order and size
  window_order :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> cur_valid);

  window_size :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, cur_valid} + {1'b0, next_valid} + {1'b0, fetch} <= 2'd2);

  hit_needs_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    bmi_hit |-> cur_valid && (!bmi_straddle || next_valid) && (state != 3'd0));

  take_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) bmi_take |-> bmi_hit);

endmodule

bind hw_flt_bmi hw_flt_bmi_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_kill     (job_kill),
    .state        (state_q),
    .slot         (slot_q),
    .request      (request_q),
    .rd_req_ready (rd_req_ready),
    .beats        (beats_q),
    .left         (left_q),
    .pending      (pending_q),
    .held         (held_q),
    .room         (room),
    .rd_data_valid(rd_data_valid),
    .keep         (keep),
    .buf_read     (buf_read),
    .fetch        (fetch_q),
    .cur_valid    (cur_valid_q),
    .next_valid   (next_valid_q),
    .bmi_hit      (bmi_hit),
    .bmi_take     (bmi_take),
    .bmi_straddle (bmi_straddle)
);
