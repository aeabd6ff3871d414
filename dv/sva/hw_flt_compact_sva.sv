module hw_flt_compact_sva (
    input wire clk,
    input wire rst_n,
    input wire [3:0] job_kill,
    input wire sl_valid,
    input wire sl_ready,
    input wire [1:0] sl_slot,
    input wire [15:0] sl_select,
    input wire [1023:0] sl_data,
    input wire [31:0] sl_row,
    input wire sl_eoj,
    input wire [4:0] selected,
    input wire lo_valid,
    input wire [4:0] lo_count,
    input wire [15:0] hi_live,
    input wire pk_valid,
    input wire pk_ready,
    input wire [1023:0] pk_data,
    input wire [4:0] pk_count,
    input wire [31:0] pk_values,
    input wire [1:0] pk_slot,
    input wire pk_eoj
);

  // the selected lanes end up as a prefix of exactly their number
  select_count :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid |-> selected == $countones(
      sl_select
  ));

  compact_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    lo_valid |-> {1'b0, hi_live} == ((17'd1 << lo_count) - 17'd1));

  // both valids are masked with the kill of the entry's slot in the same cycle
  sl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid && !sl_ready |=> job_kill[$past(
      sl_slot
  )] || (sl_valid && $stable(
      {sl_slot, sl_select, sl_data, sl_row, sl_eoj}
  )));

  pk_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid && !pk_ready |=> job_kill[$past(
      pk_slot
  )] || (pk_valid && $stable(
      {pk_data, pk_count, pk_values, pk_slot, pk_eoj}
  )));

  pk_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid |-> pk_count <= 5'd16);

endmodule

bind hw_flt_compact hw_flt_compact_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_kill (job_kill),
    .sl_valid (sl_valid),
    .sl_ready (sl_ready),
    .sl_slot  (sl_slot),
    .sl_select(sl_select),
    .sl_data  (sl_data),
    .sl_row   (sl_row),
    .sl_eoj   (sl_eoj),
    .selected (selected),
    .lo_valid (lo_valid_s1),
    .lo_count (lo_count_s1),
    .hi_live  (hi_live_l4),
    .pk_valid (pk_valid),
    .pk_ready (pk_ready),
    .pk_data  (pk_data),
    .pk_count (pk_count),
    .pk_values(pk_values),
    .pk_slot  (pk_slot),
    .pk_eoj   (pk_eoj)
);
