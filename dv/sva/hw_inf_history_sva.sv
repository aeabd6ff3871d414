module hw_inf_history_sva (
    input wire clk,
    input wire rst_n,
    input wire cp_flush,
    input wire cp_line_done,
    input wire cp_wb_valid_q
);

  // a history write carries the line completed in the cycle before, within the current chunk
  history_write_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    cp_wb_valid_q |-> $past(cp_line_done && !cp_flush));

  history_write_cover :
  cover property (@(posedge clk) disable iff (!rst_n) cp_wb_valid_q && cp_flush);

endmodule

bind hw_inf_copy hw_inf_history_sva u_history_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cp_flush     (cp_flush),
    .cp_line_done (cp_line_done),
    .cp_wb_valid_q(cp_wb_valid_q)
);
