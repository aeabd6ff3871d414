module hw_inf_sva (
    input logic clk,
    input logic rst_n,
    input logic tk_valid,
    input logic tk_ready,
    input logic [2:0] tk_engine,
    input logic [7:0] inf_idle,
    input logic [3:0] inf_busy,
    input logic [7:0] rd_req_valid,
    input logic [7:0] rd_req_ready,
    input logic [8*40-1:0] rd_req_addr,
    input logic [8*5-1:0] rd_req_beats,
    input logic [8*2-1:0] rd_req_slot,
    input logic [7:0] pl_valid,
    input logic [7:0] pl_ready,
    input logic [8*1024-1:0] pl_data,
    input logic [8*8-1:0] pl_bytes,
    input logic [7:0] pl_last,
    input logic [7:0] en_idle,
    input logic [8*2-1:0] en_slot,
    input logic [7:0] en_err_valid,
    input logic [7:0] err_grant,
    input logic [7:0] en_start,
    input logic tk_out_valid,
    input logic [2:0] tk_out_engine,
    input logic [7:0] tk_held_q,
    input logic [1:0] tk_held_slot_q[0:7],
    input logic inf_err_valid,
    input logic [7:0] inf_err_code
);

  localparam int ENGINES = 8;

  // tickets go to idle engines only
  a_tk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tk_valid && tk_ready |-> inf_idle[tk_engine]);

  // the idle and busy registers match the engine and slice state of the same cycle
  logic [3:0] busy_state;

  always_comb begin
    busy_state = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (!en_idle[e]) busy_state[en_slot[e*2+:2]] = 1'b1;
      if (tk_held_q[e]) busy_state[tk_held_slot_q[e]] = 1'b1;
    end
  end

  a_idle_state :
  assert property (@(posedge clk) disable iff (!rst_n) inf_idle == (en_idle & ~tk_held_q));
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) inf_busy == busy_state);

  // a ticket waits in the slice for an idle engine that no other ticket holds
  a_tk_once :
  assert property (@(posedge clk) disable iff (!rst_n) tk_valid && tk_ready |-> !tk_held_q[tk_engine]);
  a_tk_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) tk_out_valid |-> tk_held_q[tk_out_engine]);
  a_start_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(en_start));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (en_start & ~en_idle) == '0);

  // one error report per cycle, granted to a waiting engine
  a_err_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_grant));
  a_err_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (err_grant & ~en_err_valid) == '0);

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      inf_err_valid |-> inf_err_code inside {[8'h20 : 8'h2e]});

  // reset values
  hw_reset_sva #(
      .WIDTH(7)
  ) u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_state({
        tk_ready,
        inf_idle == '1,
        inf_busy == '0,
        rd_req_valid == '0,
        pl_valid == '0,
        !inf_err_valid,
        tk_held_q == '0
      })
  );

  generate
    for (genvar e = 0; e < ENGINES; e++) begin : g_engine
      // busy covers every engine and every held ticket that holds a slot
      a_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          !en_idle[e] |-> inf_busy[en_slot[e*2+:2]]);
      a_busy_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          tk_held_q[e] |-> inf_busy[tk_held_slot_q[e]] && !inf_idle[e]);
      a_held_idle :
      assert property (@(posedge clk) disable iff (!rst_n) tk_held_q[e] |-> en_idle[e]);
      a_idle_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          en_idle[e] |-> !rd_req_valid[e] && !pl_valid[e] && !en_err_valid[e]);

      // read requests, held through a kill because the fetch never withdraws one
      a_rd_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[e] && !rd_req_ready[e] |=> rd_req_valid[e] && $stable(
          {rd_req_addr[e*40+:40], rd_req_beats[e*5+:5], rd_req_slot[e*2+:2]}
      ));
      a_rd_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[e] |-> rd_req_beats[e*5+:5] inside {[5'd1 : 5'd16]});
      a_rd_aligned :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[e] |-> rd_req_addr[e*40+:6] == 6'd0);
      a_rd_page :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[e] |-> {1'b0, rd_req_addr[e*40+6+:6]} + {2'b00, rd_req_beats[e*5+:5]} <= 7'd64);

      // staging lines, held through a kill because a killed chunk still ends with a line
      a_pl_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          pl_valid[e] && !pl_ready[e] |=> pl_valid[e] && $stable(
          {pl_data[e*1024+:1024], pl_bytes[e*8+:8], pl_last[e]}
      ));
      a_pl_bytes :
      assert property (@(posedge clk) disable iff (!rst_n)
          pl_valid[e] |-> pl_bytes[e*8+:8] <= 8'd128);
      a_pl_short_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          pl_valid[e] && (pl_bytes[e*8+:8] < 8'd128) |-> pl_last[e]);
    end
  endgenerate

endmodule

module hw_inf_engine_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] en_state_q,
    input logic en_abort,
    input logic cmd_in_valid,
    input logic cmd_in_ready_unused,
    input logic [4:0] cmd_count,
    input logic cmd_out_valid,
    input logic cmd_out_ready,
    input logic ln_room,
    input logic cp_out_push,
    input logic cp_out_last,
    input logic [3:0] cp_out_count,
    input logic ln_last_pushed,
    input logic ln_empty,
    input logic en_kill,
    input logic en_err_valid,
    input logic en_err_grant,
    input logic [7:0] en_err_code,
    input logic [31:0] en_err_soff
);

  // the command fifo is never pushed full, nor popped empty
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_in_valid |-> cmd_in_ready_unused);
  a_cmd_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_out_ready |-> cmd_out_valid);
  a_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count <= 5'd10);

  // bytes reach the line assembler only when it has room
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) cp_out_push && !en_abort |-> ln_room);
  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_out_push |-> cp_out_count <= 4'd8 && !(cp_out_last && cp_out_count != 4'd0));

  // a chunk is closed once, and an idle engine holds no line
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) ln_last_pushed |-> en_state_q != 2'd3);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) en_state_q == 2'd0 |-> ln_empty);

  // an error report waits for its grant with its code and offset, unless the job is killed
  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      en_err_valid && !en_err_grant && !en_kill |=> en_err_valid && $stable(
      {en_err_code, en_err_soff}
  ));
  c_err_wait :
  cover property (@(posedge clk) disable iff (!rst_n) en_err_valid && !en_err_grant);
  a_err_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) en_err_valid |-> en_state_q == 2'd2);

endmodule

module hw_inf_fetch_sva (
    input logic clk,
    input logic rst_n,
    input logic [5:0] fe_stored_q,
    input logic [5:0] fe_outstanding_q,
    input logic fe_ram_read,
    input logic fe_req_valid_q,
    input logic [4:0] fe_req_count_q,
    input logic rd_data_valid,
    input logic fe_discard_q,
    input logic fe_start,
    input logic fe_stop,
    input logic fe_drop,
    input logic fe_word_valid,
    input logic fe_word_ready,
    input logic [31:0] fe_word,
    input logic [2:0] fe_word_bytes
);

  // the input fifo holds every beat it asked for
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fe_stored_q + fe_outstanding_q <= 6'd32);
  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ram_read |-> fe_stored_q != 6'd0);
  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && !fe_discard_q |-> fe_outstanding_q != 6'd0);
  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_start |-> !fe_req_valid_q && fe_outstanding_q == 6'd0);
  a_req_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_req_valid_q && !fe_discard_q |-> fe_outstanding_q >= {1'b0, fe_req_count_q});

  // words to the decoder hold until taken; a start, stop or drop withdraws them
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_word_valid && !fe_word_ready && !fe_start && !fe_stop && !fe_drop |=>
      fe_word_valid && $stable(
      {fe_word, fe_word_bytes}
  ));
  c_word_stall :
  cover property (@(posedge clk) disable iff (!rst_n) fe_word_valid && !fe_word_ready);
  a_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_word_valid |-> fe_word_bytes inside {[3'd1 : 3'd4]});

endmodule

module hw_inf_copy_sva (
    input logic clk,
    input logic rst_n,
    input logic cp_emit,
    input logic [3:0] cp_emit_count,
    input logic [63:0] cp_place
);

  // the ring takes exactly the emitted bytes, at most eight
  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) cp_emit_count <= 4'd8);
  a_ring_place :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cp_place) == cp_emit_count);
  a_ring_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_emit |-> cp_place == '0);

endmodule

module hw_inf_line_sva (
    input logic clk,
    input logic rst_n,
    input logic ln_take,
    input logic [3:0] in_count,
    input logic [127:0] ln_place
);

  // the bytes placed in the line never outnumber the bytes offered
  a_line_place :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ln_place) <= in_count);
  a_line_offer :
  assert property (@(posedge clk) disable iff (!rst_n) ln_take |-> in_count <= 4'd8);

endmodule

module hw_inf_tables_sva (
    input logic clk,
    input logic rst_n,
    input logic cw_valid_q,
    input logic [9:0] cw_end
);

  // a code length run ends within the 286 literal/length and 30 distance lengths
  a_cw_run :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid_q |-> cw_end <= 10'd316);

endmodule

module hw_inf_symbol_sva (
    input logic clk,
    input logic rst_n,
    input logic sy_take,
    input logic sy_flush,
    input logic s1_valid_q,
    input logic s2_valid_q,
    input logic sy_push,
    input logic sy_err
);

  // one symbol per stage, in order, and no command from a failing symbol
  a_stage_one :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> $past(sy_take && !sy_flush));
  a_stage_two :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> $past(s1_valid_q && !sy_flush));
  a_push_clean :
  assert property (@(posedge clk) disable iff (!rst_n) sy_push |-> !sy_err);

endmodule

module hw_inf_decode_sva (
    input logic clk,
    input logic rst_n,
    input logic dc_start,
    input logic dc_abort,
    input logic sy_push,
    input logic fsm_push,
    input logic sy_err,
    input logic fsm_err,
    input logic cmd_valid,
    input logic dc_err_valid
);

  // a command and an error never share a cycle, and no command follows a start, an abort
  // or an error
  a_push_or_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((sy_push || fsm_push) && (sy_err || fsm_err)));
  a_cmd_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dc_start || dc_abort |=> !cmd_valid);
  a_cmd_with_error :
  assert property (@(posedge clk) disable iff (!rst_n) dc_err_valid |-> !cmd_valid);

endmodule

bind hw_inf hw_inf_sva u_sva (.*);
bind hw_inf_decode hw_inf_decode_sva u_sva (.*);
bind hw_inf_engine hw_inf_engine_sva u_sva (.*);
bind hw_inf_fetch hw_inf_fetch_sva u_sva (.*);
bind hw_inf_copy hw_inf_copy_sva u_sva (.*);
bind hw_inf_line hw_inf_line_sva u_sva (.*);
bind hw_inf_tables hw_inf_tables_sva u_sva (.*);
bind hw_inf_symbol hw_inf_symbol_sva u_sva (.*);
