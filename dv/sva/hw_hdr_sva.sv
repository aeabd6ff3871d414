module hw_hdr_sva (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] job_kill,
    input wire [ 3:0] hdr_busy,
    input wire        rc_valid,
    input wire        rc_ready,
    input wire [ 1:0] rc_slot,
    input wire [ 1:0] rc_type,
    input wire [ 9:0] rc_len,
    input wire        rc_half,
    input wire [63:0] rc_first,
    input wire [63:0] rc_delta,
    input wire        rc_fixed,
    input wire        rc_eoj,
    input wire [31:0] rc_soff,
    input wire [39:0] rc_doff,
    input wire        rb_rd_en,
    input wire        rb_rd_half,
    input wire        rb_release,
    input wire        rb_release_half,
    input wire [15:0] wr_en,
    input wire [95:0] wr_addr,
    input wire        hdr_err_valid,
    input wire [ 7:0] hdr_err_code,

    input wire       cmd_push,
    input wire       cmd_in_ready,
    input wire       cmd_pop,
    input wire       cmd_out_valid,
    input wire [2:0] cmd_count,
    input wire       head_uses_half,
    input wire       head_half,
    input wire       last_write,
    input wire       rc_push,
    input wire       rc_uses_half,
    input wire       alloc_take,
    input wire       alloc_half,
    input wire [1:0] half_owned_q,
    input wire [1:0] half_written_q,
    input wire [1:0] half_issued_q,
    input wire       wr_ending,
    input wire       wr_ending_half,
    input wire [7:0] win_count,
    input wire [6:0] win_consume,
    input wire       step_valid,
    input wire [9:0] step_index,
    input wire       pt_wr_valid,
    input wire       pt_wr_half,
    input wire       patch_ending,
    input wire       patch_ending_half,
    input wire       patch_idle,
    input wire       win_eoj_pop,
    input wire       sb_ready,
    input wire [4:0] slot_cmds_total
);

  `include "hw_err.vh"
  `include "hw_tok.vh"

  localparam SVA_WIN_BYTES = 8'd192;
  localparam SVA_CMD_DEPTH = 3'd4;

  // run commands hold until accepted, and the slice drops one whose slot is killed
  a_rc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && !rc_ready && !job_kill[rc_slot] |=> rc_valid && $stable(
      {rc_slot, rc_type, rc_len, rc_half, rc_first, rc_delta, rc_fixed, rc_eoj, rc_soff, rc_doff}
  ));

  a_rc_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && !rc_eoj |-> (rc_len != 10'd0) && (rc_len <= 10'd512));

  a_rc_repeat_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && !rc_eoj && (rc_type == RUN_SHORT_REPEAT) |-> (rc_len >= 10'd3) &&
      (rc_len <= 10'd10));

  a_rc_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> hdr_busy[rc_slot]);

  // command queue
  a_cmd_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_in_ready);

  a_cmd_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> cmd_out_valid);

  a_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count <= SVA_CMD_DEPTH);

  // buffer halves
  // a half may be taken again in the cycle of its release
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take |-> !half_owned_q[alloc_half] ||
      (rb_release && (rb_release_half == alloc_half) && half_issued_q[alloc_half]));

  // the unpacker never writes the half that hw_dec reads in the same cycle
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_rd_en && (|wr_en) |-> (wr_addr[5] != rb_rd_half));

  a_written_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ending |-> half_owned_q[wr_ending_half]);

  // a command enters the slice in the cycle before the last write to its half at the earliest
  a_push_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_push && head_uses_half |-> half_owned_q[head_half] &&
      (half_written_q[head_half] || last_write));

  a_issue_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid && rc_uses_half && !job_kill[rc_slot] |-> half_owned_q[rc_half] &&
      half_written_q[rc_half]);

  a_release_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_release && !(|job_kill) |-> half_issued_q[rb_release_half]);

  // patch lists go to a half that is held and not yet issued
  a_pt_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    pt_wr_valid |-> half_owned_q[pt_wr_half] && !half_issued_q[pt_wr_half]);

  a_patch_ending_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_ending |-> half_owned_q[patch_ending_half] && !half_written_q[patch_ending_half]);

  a_ending_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_ending && wr_ending |-> (patch_ending_half != wr_ending_half));

  a_eoj_after_lists :
  assert property (@(posedge clk) disable iff (!rst_n) win_eoj_pop |-> patch_idle);

  // the unpacker rotates its lanes by 8 and by 2 only
  a_step_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid |-> !step_index[0] && !step_index[2]);

  // byte window
  a_win_count :
  assert property (@(posedge clk) disable iff (!rst_n) win_count <= SVA_WIN_BYTES);

  a_win_consume :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, win_consume} <= win_count);

  // a half is issued only once written, and the per-slot command counts add up to the queue
  a_issued_written :
  assert property (@(posedge clk) disable iff (!rst_n) (half_issued_q & ~half_written_q) == 2'b00);

  a_cmd_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slot_cmds_total == {2'b00, cmd_count});

  // reset values
  hw_reset_sva #(
      .WIDTH(8)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_state({
        sb_ready,
        !rc_valid,
        !hdr_err_valid,
        !pt_wr_valid,
        hdr_busy == 4'd0,
        cmd_count == 3'd0,
        win_count == 8'd0,
        half_owned_q == 2'b00
      })
  );

  // errors
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_err_valid |-> (hdr_err_code == ERR_HDR_TRUNCATED) || (hdr_err_code == ERR_HDR_VARINT) ||
      (hdr_err_code == ERR_HDR_PB_WIDTH) || (hdr_err_code == ERR_HDR_PB_INDEX) ||
      (hdr_err_code == ERR_HDR_PB_FILLER));

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_err_valid |=> !hdr_err_valid);

endmodule

bind hw_hdr hw_hdr_sva u_sva (
    .*,
    .slot_cmds_total({2'b00, slot_cmds_q[0]} + {2'b00, slot_cmds_q[1]} + {2'b00, slot_cmds_q[2]} +
                     {2'b00, slot_cmds_q[3]})
);
