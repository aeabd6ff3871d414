module hw_inf_copy_formal (
    clk,
    cp_flush,
    cmd_valid,
    cmd_data,
    ln_room
);

  input logic clk;
  input logic cp_flush;
  input logic cmd_valid;
  input logic [58:0] cmd_data;
  input logic ln_room;

  logic rst_n;
  logic reset_done_q = 1'b0;

  // one reset cycle, then run
  always_ff @(posedge clk) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  hw_inf_copy u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .cp_flush    (cp_flush),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (),
      .cmd_data    (cmd_data),
      .ln_room     (ln_room),
      .cp_out_push (),
      .cp_out_data (),
      .cp_out_count(),
      .cp_out_last ()
  );

endmodule

module hw_inf_copy_formal_check (
    input logic clk,
    input logic rst_n,
    input logic cp_flush,
    input logic cp_line_done,
    input logic cp_wb_valid_q
);

  logic line_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_done_q <= 1'b0;
    else line_done_q <= cp_line_done && !cp_flush;
  end

  // a history write carries the line completed in the cycle before, within the current chunk
  a_history_write :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_wb_valid_q || line_done_q);

  c_history_write :
  cover property (@(posedge clk) disable iff (!rst_n) cp_wb_valid_q);

endmodule

bind hw_inf_copy hw_inf_copy_formal_check u_formal_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .cp_flush     (cp_flush),
    .cp_line_done (cp_line_done),
    .cp_wb_valid_q(cp_wb_valid_q)
);
