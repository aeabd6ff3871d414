module hw_inf_tables (
    clk,
    rst_n,
    tb_hold,
    tb_nlen,
    cd_clear,
    cd_fixed,
    cd_nlen,
    cd_ndist,
    cd_check_start,
    cd_check_done,
    cd_lit_bad,
    cd_dist_bad,
    cd_has_eob,
    cd_build_start,
    cd_build_done,
    cl_clear,
    cl_wr_valid,
    cl_wr_index,
    cl_check_start,
    cl_check_done,
    cl_bad,
    cl_build_start,
    cl_build_done,
    cl_step,
    cl_bits,
    cl_sym,
    cl_total,
    cl_first,
    cl_have_end,
    lp_re,
    lp_raddr,
    lp_dist_mode,
    lp_long_start,
    lp_long_ready,
    lp_long_bits,
    lp_entry
);

  localparam ENTRY_W = 20;
  localparam CL_INDEX_W = 5;

  input wire clk;
  input wire rst_n;
  input wire tb_hold;
  input wire [8:0] tb_nlen;
  input wire cd_clear;
  input wire cd_fixed;
  input wire [8:0] cd_nlen;
  input wire [8:0] cd_ndist;
  input wire cd_check_start;
  output wire cd_check_done;
  output wire cd_lit_bad;
  output wire cd_dist_bad;
  output wire cd_has_eob;
  input wire cd_build_start;
  output wire cd_build_done;
  input wire cl_clear;
  input wire cl_wr_valid;
  input wire [CL_INDEX_W-1:0] cl_wr_index;
  input wire cl_check_start;
  output wire cl_check_done;
  output wire cl_bad;
  input wire cl_build_start;
  output wire cl_build_done;
  input wire cl_step;
  input wire [13:0] cl_bits;
  output wire [4:0] cl_sym;
  output wire [3:0] cl_total;
  output wire cl_first;
  output wire [9:0] cl_have_end;
  input wire lp_re;
  input wire [8:0] lp_raddr;
  input wire lp_dist_mode;
  input wire lp_long_start;
  input wire lp_long_ready;
  input wire [14:0] lp_long_bits;
  output wire [ENTRY_W-1:0] lp_entry;

  function [4:0] cl_order;
    input [4:0] index;
    begin
      case (index)
        5'd0: cl_order = 5'd16;
        5'd1: cl_order = 5'd17;
        5'd2: cl_order = 5'd18;
        5'd3: cl_order = 5'd0;
        5'd4: cl_order = 5'd8;
        5'd5: cl_order = 5'd7;
        5'd6: cl_order = 5'd9;
        5'd7: cl_order = 5'd6;
        5'd8: cl_order = 5'd10;
        5'd9: cl_order = 5'd5;
        5'd10: cl_order = 5'd11;
        5'd11: cl_order = 5'd4;
        5'd12: cl_order = 5'd12;
        5'd13: cl_order = 5'd3;
        5'd14: cl_order = 5'd13;
        5'd15: cl_order = 5'd2;
        5'd16: cl_order = 5'd14;
        5'd17: cl_order = 5'd1;
        default: cl_order = 5'd15;
      endcase
    end
  endfunction

  // code length code
  wire [6:0] cl_extra;

  hw_inf_clen u_clen (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_clear      (cl_clear),
      .cl_wr_valid   (cl_wr_valid),
      .cl_wr_index   (cl_order(cl_wr_index)),
      .cl_wr_len     (cl_bits[2:0]),
      .cl_check_start(cl_check_start),
      .cl_check_done (cl_check_done),
      .cl_bad        (cl_bad),
      .cl_build_start(cl_build_start),
      .cl_build_done (cl_build_done),
      .cl_bits       (cl_bits),
      .cl_sym        (cl_sym),
      .cl_total      (cl_total),
      .cl_extra      (cl_extra)
  );

  // code length symbols, each written one cycle after it is decoded
  reg [8:0] cl_have_q;
  reg [3:0] cl_prev_q;
  reg cw_valid_q;
  reg [8:0] cw_start_q;
  reg [7:0] cw_copy_q;
  reg [3:0] cw_len_q;
  wire [8:0] cl_copy = (cl_sym == 5'd18) ? 9'd11 + {2'd0, cl_extra} :
      ((cl_sym[4]) ? 9'd3 + {2'd0, cl_extra} : 9'd1);
  wire [9:0] cw_end = {1'b0, cw_start_q} + {2'b00, cw_copy_q};
  wire [9:0] cw_lit_hi = (cw_end < {1'b0, tb_nlen}) ? cw_end : {1'b0, tb_nlen};
  wire [9:0] cw_dist_lo = (cw_start_q > tb_nlen) ? {1'b0, cw_start_q - tb_nlen} : 10'd0;
  wire [9:0] cw_dist_hi = (cw_end > {1'b0, tb_nlen}) ? cw_end - {1'b0, tb_nlen} : 10'd0;

  assign cl_have_end = {1'b0, cl_have_q} + {1'b0, cl_copy};
  assign cl_first = (cl_have_q == 9'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_have_q  <= 9'd0;
      cl_prev_q  <= 4'd0;
      cw_valid_q <= 1'b0;
      cw_start_q <= 9'd0;
      cw_copy_q  <= 8'd0;
      cw_len_q   <= 4'd0;
    end else begin
      cw_valid_q <= 1'b0;
      if (!tb_hold) begin
        if (cl_build_start) begin
          cl_have_q <= 9'd0;
          cl_prev_q <= 4'd0;
        end
        if (cl_step) begin
          cl_have_q  <= cl_have_end[8:0];
          cw_valid_q <= 1'b1;
          cw_start_q <= cl_have_q;
          cw_copy_q  <= cl_copy[7:0];
          if (cl_sym[4]) begin
            cw_len_q  <= (cl_sym == 5'd16) ? cl_prev_q : 4'd0;
            cl_prev_q <= (cl_sym == 5'd16) ? cl_prev_q : 4'd0;
          end else begin
            cw_len_q  <= cl_sym[3:0];
            cl_prev_q <= cl_sym[3:0];
          end
        end
      end
    end
  end

  // literal/length and distance codes
  wire [ENTRY_W-1:0] lit_entry;
  wire [ENTRY_W-1:0] dist_entry;
  wire [ENTRY_W-1:0] lit_long_entry;
  wire [ENTRY_W-1:0] dist_long_entry;
  wire lit_check_done;
  wire dist_check_done;
  wire dist_has_eob_unused;
  wire lit_build_done;
  wire dist_build_done;

  hw_inf_code #(
      .DIST  (0),
      .SYMS  (288),
      .ROOT  (9),
      .LONG_W(9)
  ) u_lit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_clear      (cd_clear),
      .cd_fixed      (cd_fixed),
      .cd_syms       (cd_nlen),
      .cd_wr_valid   (cw_valid_q),
      .cd_wr_lo      ({1'b0, cw_start_q}),
      .cd_wr_hi      (cw_lit_hi),
      .cd_wr_len     (cw_len_q),
      .cd_check_start(cd_check_start),
      .cd_check_done (lit_check_done),
      .cd_bad        (cd_lit_bad),
      .cd_has_eob    (cd_has_eob),
      .cd_build_start(cd_build_start),
      .cd_build_done (lit_build_done),
      .cd_re         (lp_re),
      .cd_raddr      (lp_raddr),
      .cd_entry      (lit_entry),
      .cd_long_start (lp_long_start && !lp_dist_mode),
      .cd_long_bits  (lp_long_bits),
      .cd_long_entry (lit_long_entry)
  );

  hw_inf_code #(
      .DIST  (1),
      .SYMS  (32),
      .ROOT  (8),
      .LONG_W(5)
  ) u_dist (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_clear      (cd_clear),
      .cd_fixed      (cd_fixed),
      .cd_syms       (cd_ndist),
      .cd_wr_valid   (cw_valid_q),
      .cd_wr_lo      (cw_dist_lo),
      .cd_wr_hi      (cw_dist_hi),
      .cd_wr_len     (cw_len_q),
      .cd_check_start(cd_check_start),
      .cd_check_done (dist_check_done),
      .cd_bad        (cd_dist_bad),
      .cd_has_eob    (dist_has_eob_unused),
      .cd_build_start(cd_build_start),
      .cd_build_done (dist_build_done),
      .cd_re         (lp_re),
      .cd_raddr      (lp_raddr[7:0]),
      .cd_entry      (dist_entry),
      .cd_long_start (lp_long_start && lp_dist_mode),
      .cd_long_bits  (lp_long_bits),
      .cd_long_entry (dist_long_entry)
  );

  assign cd_check_done = lit_check_done && dist_check_done;
  assign cd_build_done = lit_build_done && dist_build_done;
  assign lp_entry = lp_long_ready ? (lp_dist_mode ? dist_long_entry : lit_long_entry) :
      (lp_dist_mode ? dist_entry : lit_entry);

endmodule
