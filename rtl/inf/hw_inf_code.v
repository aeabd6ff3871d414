module hw_inf_code #(
    parameter DIST   = 0,
    parameter SYMS   = 288,
    parameter ROOT   = 9,
    parameter LONG_W = 9
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            cd_clear,
    input  wire            cd_fixed,
    input  wire [     8:0] cd_syms,
    input  wire            cd_wr_valid,
    input  wire [     9:0] cd_wr_lo,
    input  wire [     9:0] cd_wr_hi,
    input  wire [     3:0] cd_wr_len,
    input  wire            cd_check_start,
    output wire            cd_check_done,
    output wire            cd_bad,
    output wire            cd_has_eob,
    input  wire            cd_build_start,
    output wire            cd_build_done,
    input  wire            cd_re,
    input  wire [ROOT-1:0] cd_raddr,
    output wire [    19:0] cd_entry,
    input  wire            cd_long_start,
    input  wire [    14:0] cd_long_bits,
    output wire [    19:0] cd_long_entry
);

  localparam ENTRY_W = 20;
  localparam SYM_W = 9;
  localparam SYM_INDEX_W = $clog2(SYMS);
  localparam COUNT_W = SYM_W + 1;
  localparam MAX_LEN = 15;

  localparam [2:0] KIND_LIT = 3'd0;
  localparam [2:0] KIND_LEN = 3'd1;
  localparam [2:0] KIND_EOB = 3'd2;
  localparam [2:0] KIND_LONG = 3'd3;
  localparam [2:0] KIND_BAD = 3'd4;
  localparam [2:0] KIND_DIST = 3'd5;

  localparam [3:0] ROOT_LEN = ROOT;
  localparam [ROOT-1:0] ROOT_ALL = {ROOT{1'b1}};

  integer i;

  // length extra bits by length symbol minus 257
  function [2:0] len_extra;
    input [4:0] code;
    begin
      if (code < 5'd8 || code == 5'd28) begin
        len_extra = 3'd0;
      end else begin
        len_extra = code[4:2] - 3'd1;
      end
    end
  endfunction

  function [3:0] dist_extra;
    input [4:0] code;
    begin
      if (code < 5'd4) begin
        dist_extra = 4'd0;
      end else begin
        dist_extra = code[4:1] - 4'd1;
      end
    end
  endfunction

  function [ENTRY_W-1:0] make_entry;
    input [SYM_W-1:0] sym;
    input [3:0] len;
    reg [8:0] wide;
    begin
      wide = sym;
      if (DIST != 0) begin
        if (wide < 9'd30) begin
          make_entry = {
            KIND_DIST, {1'b0, len} + {1'b0, dist_extra(wide[4:0])}, len, 3'd0, wide[4:0]
          };
        end else begin
          make_entry = {KIND_BAD, {1'b0, len}, len, 8'd0};
        end
      end else if (wide < 9'd256) begin
        make_entry = {KIND_LIT, {1'b0, len}, len, wide[7:0]};
      end else if (wide == 9'd256) begin
        make_entry = {KIND_EOB, {1'b0, len}, len, 8'd0};
      end else if (wide < 9'd286) begin
        make_entry = {
          KIND_LEN, {1'b0, len} + {2'b00, len_extra(wide[4:0] - 5'd1)}, len, 3'd0, wide[4:0] - 5'd1
        };
      end else begin
        make_entry = {KIND_BAD, {1'b0, len}, len, 8'd0};
      end
    end
  endfunction

  function [3:0] fixed_len;
    input [8:0] sym;
    begin
      if (DIST != 0) begin
        fixed_len = 4'd5;
      end else if (sym < 9'd144) begin
        fixed_len = 4'd8;
      end else if (sym < 9'd256) begin
        fixed_len = 4'd9;
      end else if (sym < 9'd280) begin
        fixed_len = 4'd7;
      end else begin
        fixed_len = 4'd8;
      end
    end
  endfunction

  function [14:0] reverse15;
    input [14:0] value;
    integer k;
    begin
      for (k = 0; k < 15; k = k + 1) begin
        reverse15[k] = value[14-k];
      end
    end
  endfunction

  // code lengths and counts
  reg [3:0] cd_len_q[0:SYMS-1];
  reg [COUNT_W-1:0] cd_count_q[1:MAX_LEN];
  reg [SYM_W-1:0] cd_syms_q;
  wire [COUNT_W-1:0] cd_wr_count = (cd_wr_hi > cd_wr_lo) ? cd_wr_hi - cd_wr_lo : {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_syms_q <= {SYM_W{1'b0}};
      for (i = 1; i <= MAX_LEN; i = i + 1) begin
        cd_count_q[i] <= {COUNT_W{1'b0}};
      end
    end else if (cd_clear) begin
      cd_syms_q <= cd_syms;
      for (i = 1; i <= MAX_LEN; i = i + 1) begin
        cd_count_q[i] <= {COUNT_W{1'b0}};
      end
    end else if (cd_fixed) begin
      cd_syms_q <= cd_syms;
      for (i = 1; i <= MAX_LEN; i = i + 1) begin
        cd_count_q[i] <= {COUNT_W{1'b0}};
      end
      if (DIST != 0) begin
        cd_count_q[5] <= SYMS[COUNT_W-1:0];
      end else begin
        cd_count_q[7] <= 10'd24;
        cd_count_q[8] <= 10'd152;
        cd_count_q[9] <= 10'd112;
      end
    end else if (cd_wr_valid && (cd_wr_len != 4'd0)) begin
      cd_count_q[cd_wr_len] <= cd_count_q[cd_wr_len] + cd_wr_count;
    end
  end

  // code length runs, as two decoded masks
  wire [SYMS-1:0] cd_wr_from = {SYMS{1'b1}} << cd_wr_lo;
  wire [SYMS-1:0] cd_wr_below = ~({SYMS{1'b1}} << cd_wr_hi);
  wire [SYMS-1:0] cd_wr_run = cd_wr_from & cd_wr_below;

  // lengths are only read for symbols below cd_syms, all written after a clear
  always @(posedge clk) begin
    for (i = 0; i < SYMS; i = i + 1) begin
      if (cd_clear) begin
        cd_len_q[i] <= 4'd0;
      end else if (cd_fixed) begin
        cd_len_q[i] <= fixed_len(i[8:0]);
      end else if (cd_wr_valid && cd_wr_run[i]) begin
        cd_len_q[i] <= cd_wr_len;
      end
    end
  end

  generate
    if (DIST == 0) begin : g_eob
      assign cd_has_eob = (cd_len_q[256] != 4'd0);
    end else begin : g_no_eob
      assign cd_has_eob = 1'b1;
    end
  endgenerate

  // completeness check and first codes, one length per cycle
  reg ck_run_q;
  reg ck_done_q;
  reg [3:0] ck_step_q;
  reg signed [17:0] ck_left_q;
  reg [15:0] ck_code_q;
  reg ck_over_q;
  reg [3:0] ck_max_q;
  reg [LONG_W:0] ck_rank_q;
  reg [15:0] cd_next_q[1:MAX_LEN];
  reg [15:0] cd_limit_q[1:MAX_LEN];
  reg [LONG_W-1:0] cd_rank_base_q[1:MAX_LEN];
  reg [LONG_W-1:0] cd_rank_q[1:MAX_LEN];

  wire [COUNT_W-1:0] ck_count = cd_count_q[ck_step_q];
  wire signed [17:0] ck_left_next = (ck_left_q <<< 1) - $signed(
      {{(18 - COUNT_W) {1'b0}}, ck_count}
  );
  wire [15:0] ck_code_end = ck_code_q + {{(16 - COUNT_W) {1'b0}}, ck_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_run_q  <= 1'b0;
      ck_done_q <= 1'b0;
      ck_step_q <= 4'd1;
      ck_left_q <= 18'sd1;
      ck_code_q <= 16'd0;
      ck_over_q <= 1'b0;
      ck_max_q  <= 4'd0;
      ck_rank_q <= {(LONG_W + 1) {1'b0}};
    end else if (cd_check_start) begin
      ck_run_q  <= 1'b1;
      ck_done_q <= 1'b0;
      ck_step_q <= 4'd1;
      ck_left_q <= 18'sd1;
      ck_code_q <= 16'd0;
      ck_over_q <= 1'b0;
      ck_max_q  <= 4'd0;
      ck_rank_q <= {(LONG_W + 1) {1'b0}};
    end else if (cd_clear || cd_fixed) begin
      ck_run_q  <= 1'b0;
      ck_done_q <= 1'b0;
    end else if (ck_run_q) begin
      if (!ck_over_q) begin
        ck_left_q <= ck_left_next;
      end
      if (ck_left_next < 18'sd0) begin
        ck_over_q <= 1'b1;
      end
      ck_code_q <= {ck_code_end[14:0], 1'b0};
      if (ck_count != {COUNT_W{1'b0}}) begin
        ck_max_q <= ck_step_q;
      end
      if (ck_step_q > ROOT_LEN) begin
        ck_rank_q <= ck_rank_q + ck_count[LONG_W:0];
      end
      ck_step_q <= ck_step_q + 4'd1;
      if (ck_step_q == MAX_LEN[3:0]) begin
        ck_run_q  <= 1'b0;
        ck_done_q <= 1'b1;
      end
    end else if (cd_build_start) begin
      ck_done_q <= 1'b0;
    end
  end

  assign cd_check_done = ck_done_q;
  assign cd_bad = ck_over_q || ((ck_left_q > 18'sd0) && (ck_max_q > 4'd1));

  // sweep, one table write per cycle
  reg sw_run_q;
  reg sw_done_q;
  reg sw_pseudo_q;
  reg [SYM_W-1:0] sw_sym_q;
  reg [ROOT-1:0] sw_rep_q;

  wire [3:0] sw_len = sw_pseudo_q ? 4'd1 : cd_len_q[sw_sym_q[SYM_INDEX_W-1:0]];
  wire [15:0] sw_code = cd_next_q[sw_len];
  // only the root part of the reversed code indexes the table
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] sw_reversed = reverse15(sw_code[14:0]) >> (4'd15 - sw_len);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROOT-1:0] sw_root_index = sw_reversed[ROOT-1:0];
  wire sw_short = (sw_len <= ROOT_LEN);
  wire [ROOT-1:0] sw_rep_mask = ROOT_ALL >> sw_len;
  wire sw_rep_last = sw_short && (sw_rep_q == sw_rep_mask);
  wire [ROOT-1:0] sw_index = sw_root_index | (sw_short ? (sw_rep_q << sw_len) : {ROOT{1'b0}});
  wire sw_last_sym = (sw_sym_q == cd_syms_q - 1'b1);
  wire sw_pseudo_go = sw_pseudo_q && (ck_left_q > 18'sd0) && (cd_next_q[1] < 16'd2);
  wire sw_active = sw_run_q && (sw_pseudo_q ? sw_pseudo_go : (sw_len != 4'd0));
  wire [ENTRY_W-1:0] sw_entry = sw_pseudo_q ? {KIND_BAD, 5'd1, 4'd1, 8'd0} : make_entry(
      sw_sym_q, sw_len
  );
  wire sw_advance = sw_run_q && (sw_len == 4'd0 || !sw_short || sw_rep_last);
  wire sw_code_step = sw_active && (!sw_short || sw_rep_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_run_q    <= 1'b0;
      sw_done_q   <= 1'b0;
      sw_pseudo_q <= 1'b0;
      sw_sym_q    <= {SYM_W{1'b0}};
      sw_rep_q    <= {ROOT{1'b0}};
    end else if (cd_build_start) begin
      sw_run_q    <= 1'b1;
      sw_done_q   <= 1'b0;
      sw_pseudo_q <= 1'b0;
      sw_sym_q    <= {SYM_W{1'b0}};
      sw_rep_q    <= {ROOT{1'b0}};
    end else if (cd_clear || cd_fixed || cd_check_start) begin
      sw_run_q  <= 1'b0;
      sw_done_q <= 1'b0;
    end else if (sw_run_q) begin
      if (sw_active && sw_short && !sw_rep_last) begin
        sw_rep_q <= sw_rep_q + 1'b1;
      end else begin
        sw_rep_q <= {ROOT{1'b0}};
      end
      if (sw_pseudo_q) begin
        if (!sw_pseudo_go) begin
          sw_run_q  <= 1'b0;
          sw_done_q <= 1'b1;
        end
      end else if (sw_advance) begin
        if (sw_last_sym) begin
          sw_pseudo_q <= 1'b1;
        end else begin
          sw_sym_q <= sw_sym_q + 1'b1;
        end
      end
    end
  end

  assign cd_build_done = sw_done_q;

  // per-length codes, limits and long-code ranks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= MAX_LEN; i = i + 1) begin
        cd_next_q[i]      <= 16'd0;
        cd_limit_q[i]     <= 16'd0;
        cd_rank_base_q[i] <= {LONG_W{1'b0}};
        cd_rank_q[i]      <= {LONG_W{1'b0}};
      end
    end else if (ck_run_q) begin
      cd_next_q[ck_step_q]      <= ck_code_q;
      cd_limit_q[ck_step_q]     <= ck_code_end;
      cd_rank_base_q[ck_step_q] <= ck_rank_q[LONG_W-1:0] - ck_code_q[LONG_W-1:0];
      cd_rank_q[ck_step_q]      <= ck_rank_q[LONG_W-1:0];
    end else if (sw_code_step) begin
      cd_next_q[sw_len] <= sw_code + 16'd1;
      if (!sw_short) begin
        cd_rank_q[sw_len] <= cd_rank_q[sw_len] + 1'b1;
      end
    end
  end

  // root table
  hw_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (1 << ROOT),
      .ADDR_W(ROOT)
  ) u_root_ram (
      .clk      (clk),
      .ram_we   (sw_active),
      .ram_waddr(sw_index),
      .ram_wdata(sw_short ? sw_entry : {KIND_LONG, 17'd0}),
      .ram_re   (cd_re),
      .ram_raddr(cd_raddr),
      .ram_rdata(cd_entry)
  );

  // second lookup: canonical compare over the lengths past the root
  reg lg_pend_q;
  reg [14:0] lg_bits_q;
  reg [LONG_W-1:0] lg_index;
  reg lg_found;
  reg [14:0] lg_value;
  wire [14:0] lg_reversed = reverse15(lg_bits_q);

  always @(*) begin
    lg_index = {LONG_W{1'b0}};
    lg_found = 1'b0;
    lg_value = 15'd0;
    for (i = MAX_LEN; i > ROOT; i = i - 1) begin
      lg_value = lg_reversed >> (15 - i);
      if ({1'b0, lg_value} < cd_limit_q[i]) begin
        lg_found = 1'b1;
        lg_index = lg_value[LONG_W-1:0] + cd_rank_base_q[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lg_pend_q <= 1'b0;
    end else begin
      lg_pend_q <= cd_long_start;
    end
  end

  always @(posedge clk) begin
    if (cd_long_start) begin
      lg_bits_q <= cd_long_bits;
    end
  end

  hw_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (SYMS),
      .ADDR_W(LONG_W)
  ) u_long_ram (
      .clk      (clk),
      .ram_we   (sw_active && !sw_short),
      .ram_waddr(cd_rank_q[sw_len]),
      .ram_wdata(sw_entry),
      .ram_re   (lg_pend_q && lg_found),
      .ram_raddr(lg_index),
      .ram_rdata(cd_long_entry)
  );

endmodule
