module hw_hdr_parse_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       head_take,
    input wire       repeat_take,
    input wire [1:0] head_type,
    input wire [4:0] head_code,
    input wire [2:0] repeat_size,
    input wire       signed_job
);

  `include "hw_tok.vh"

  wire take_direct = head_take && (head_type == RUN_DIRECT);
  wire take_patched = head_take && (head_type == RUN_PATCHED);
  wire take_delta = head_take && (head_type == RUN_DELTA);

  // run type and signedness
  cover_short_repeat_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && !signed_job);
  cover_short_repeat_signed :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && signed_job);
  cover_direct_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && !signed_job);
  cover_direct_signed :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && signed_job);
  cover_patched_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && !signed_job);
  cover_patched_signed :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && signed_job);
  cover_delta_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && !signed_job);
  cover_delta_signed :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && signed_job);

  // short-repeat value sizes
  cover_short_repeat_bytes_1 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd0));
  cover_short_repeat_bytes_2 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd1));
  cover_short_repeat_bytes_3 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd2));
  cover_short_repeat_bytes_4 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd3));
  cover_short_repeat_bytes_5 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd4));
  cover_short_repeat_bytes_6 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd5));
  cover_short_repeat_bytes_7 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd6));
  cover_short_repeat_bytes_8 :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_take && (repeat_size == 3'd7));

  // width codes, direct
  cover_direct_code_0 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd0));
  cover_direct_code_1 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd1));
  cover_direct_code_2 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd2));
  cover_direct_code_3 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd3));
  cover_direct_code_4 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd4));
  cover_direct_code_5 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd5));
  cover_direct_code_6 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd6));
  cover_direct_code_7 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd7));
  cover_direct_code_8 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd8));
  cover_direct_code_9 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd9));
  cover_direct_code_10 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd10));
  cover_direct_code_11 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd11));
  cover_direct_code_12 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd12));
  cover_direct_code_13 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd13));
  cover_direct_code_14 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd14));
  cover_direct_code_15 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd15));
  cover_direct_code_16 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd16));
  cover_direct_code_17 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd17));
  cover_direct_code_18 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd18));
  cover_direct_code_19 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd19));
  cover_direct_code_20 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd20));
  cover_direct_code_21 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd21));
  cover_direct_code_22 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd22));
  cover_direct_code_23 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd23));
  cover_direct_code_24 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd24));
  cover_direct_code_25 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd25));
  cover_direct_code_26 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd26));
  cover_direct_code_27 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd27));
  cover_direct_code_28 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd28));
  cover_direct_code_29 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd29));
  cover_direct_code_30 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd30));
  cover_direct_code_31 :
  cover property (@(posedge clk) disable iff (!rst_n) take_direct && (head_code == 5'd31));

  // width codes, delta, code 0 is a fixed delta
  cover_delta_code_0 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd0));
  cover_delta_code_1 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd1));
  cover_delta_code_2 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd2));
  cover_delta_code_3 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd3));
  cover_delta_code_4 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd4));
  cover_delta_code_5 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd5));
  cover_delta_code_6 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd6));
  cover_delta_code_7 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd7));
  cover_delta_code_8 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd8));
  cover_delta_code_9 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd9));
  cover_delta_code_10 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd10));
  cover_delta_code_11 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd11));
  cover_delta_code_12 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd12));
  cover_delta_code_13 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd13));
  cover_delta_code_14 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd14));
  cover_delta_code_15 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd15));
  cover_delta_code_16 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd16));
  cover_delta_code_17 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd17));
  cover_delta_code_18 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd18));
  cover_delta_code_19 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd19));
  cover_delta_code_20 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd20));
  cover_delta_code_21 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd21));
  cover_delta_code_22 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd22));
  cover_delta_code_23 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd23));
  cover_delta_code_24 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd24));
  cover_delta_code_25 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd25));
  cover_delta_code_26 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd26));
  cover_delta_code_27 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd27));
  cover_delta_code_28 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd28));
  cover_delta_code_29 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd29));
  cover_delta_code_30 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd30));
  cover_delta_code_31 :
  cover property (@(posedge clk) disable iff (!rst_n) take_delta && (head_code == 5'd31));

  // width codes, patched base
  cover_patched_code_0 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd0));
  cover_patched_code_1 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd1));
  cover_patched_code_2 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd2));
  cover_patched_code_3 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd3));
  cover_patched_code_4 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd4));
  cover_patched_code_5 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd5));
  cover_patched_code_6 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd6));
  cover_patched_code_7 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd7));
  cover_patched_code_8 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd8));
  cover_patched_code_9 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd9));
  cover_patched_code_10 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd10));
  cover_patched_code_11 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd11));
  cover_patched_code_12 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd12));
  cover_patched_code_13 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd13));
  cover_patched_code_14 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd14));
  cover_patched_code_15 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd15));
  cover_patched_code_16 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd16));
  cover_patched_code_17 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd17));
  cover_patched_code_18 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd18));
  cover_patched_code_19 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd19));
  cover_patched_code_20 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd20));
  cover_patched_code_21 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd21));
  cover_patched_code_22 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd22));
  cover_patched_code_23 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd23));
  cover_patched_code_24 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd24));
  cover_patched_code_25 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd25));
  cover_patched_code_26 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd26));
  cover_patched_code_27 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd27));
  cover_patched_code_28 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd28));
  cover_patched_code_29 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd29));
  cover_patched_code_30 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd30));
  cover_patched_code_31 :
  cover property (@(posedge clk) disable iff (!rst_n) take_patched && (head_code == 5'd31));

endmodule

module hw_hdr_cover (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] half_written_q,
    input wire       alloc_take,
    input wire       alloc_half,
    input wire [1:0] half_release
);

  cover_run_buffer_both_halves :
  cover property (@(posedge clk) disable iff (!rst_n) half_written_q == 2'b11);

  cover_half_taken_on_release :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_take && half_release[alloc_half]);

endmodule

bind hw_hdr_parse hw_hdr_parse_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_take  (head_take),
    .repeat_take(cmd_push && (state_q == ST_HEADER) && (win_count != 8'd0) && (head_type == RUN_SHORT_REPEAT)),
    .head_type  (head_type),
    .head_code  (head_code),
    .repeat_size(3'(repeat_need - 8'd2)),
    .signed_job (signed_job)
);

bind hw_hdr hw_hdr_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .half_written_q(half_written_q),
    .alloc_take    (alloc_take),
    .alloc_half    (alloc_half),
    .half_release  (half_release)
);

bind hw_hdr hw_error_cover u_error_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(hdr_err_valid),
    .err_code (hdr_err_code)
);
