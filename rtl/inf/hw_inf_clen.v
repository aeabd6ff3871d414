module hw_inf_clen (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cl_clear,
    input  wire        cl_wr_valid,
    input  wire [ 4:0] cl_wr_index,
    input  wire [ 2:0] cl_wr_len,
    input  wire        cl_check_start,
    output wire        cl_check_done,
    output wire        cl_bad,
    input  wire        cl_build_start,
    output wire        cl_build_done,
    input  wire [13:0] cl_bits,
    output wire [ 4:0] cl_sym,
    output wire [ 3:0] cl_total,
    output wire [ 6:0] cl_extra
);

  localparam SYMS = 19;
  localparam TABLE = 128;
  localparam MAX_LEN = 7;
  localparam [4:0] LAST_SYM = SYMS - 1;

  integer i;

  reg [2:0] cl_len_q[0:SYMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SYMS; i = i + 1) begin
        cl_len_q[i] <= 3'd0;
      end
    end else if (cl_clear) begin
      for (i = 0; i < SYMS; i = i + 1) begin
        cl_len_q[i] <= 3'd0;
      end
    end else if (cl_wr_valid) begin
      cl_len_q[cl_wr_index] <= cl_wr_len;
    end
  end

  // counts, kept as the lengths are written, then the completeness chain and first codes
  reg [4:0] cl_count_q[1:MAX_LEN];
  reg ck_stage_q;
  reg ck_done_q;
  reg ck_bad_q;
  reg [6:0] cl_next_q[1:MAX_LEN];
  reg signed [8:0] ck_left;
  reg ck_over;
  reg ck_any;
  reg [7:0] ck_code;
  reg [6:0] ck_first[1:MAX_LEN];
  integer l;

  // every index is written once after a clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 1; l <= MAX_LEN; l = l + 1) begin
        cl_count_q[l] <= 5'd0;
      end
    end else if (cl_clear) begin
      for (l = 1; l <= MAX_LEN; l = l + 1) begin
        cl_count_q[l] <= 5'd0;
      end
    end else if (cl_wr_valid && (cl_wr_len != 3'd0)) begin
      cl_count_q[cl_wr_len] <= cl_count_q[cl_wr_len] + 5'd1;
    end
  end

  always @(*) begin
    ck_left = 9'sd1;
    ck_over = 1'b0;
    ck_any  = 1'b0;
    ck_code = 8'd0;
    for (l = 1; l <= MAX_LEN; l = l + 1) begin
      ck_left = (ck_left <<< 1) - $signed({4'd0, cl_count_q[l]});
      if (ck_left < 9'sd0) begin
        ck_over = 1'b1;
      end
      if (cl_count_q[l] != 5'd0) begin
        ck_any = 1'b1;
      end
      ck_first[l] = ck_code[6:0];
      ck_code = (ck_code + {3'd0, cl_count_q[l]}) << 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_stage_q <= 1'b0;
      ck_done_q  <= 1'b0;
      ck_bad_q   <= 1'b0;
    end else if (cl_check_start) begin
      ck_stage_q <= 1'b1;
      ck_done_q  <= 1'b0;
    end else if (ck_stage_q) begin
      ck_stage_q <= 1'b0;
      ck_done_q  <= 1'b1;
      // an all-zero set is accepted and decodes every bit as a zero length
      ck_bad_q   <= ck_over || (ck_any && (ck_left != 9'sd0));
    end
  end

  assign cl_check_done = ck_done_q;
  assign cl_bad = ck_bad_q;

  // table build, one symbol per cycle with all its replicas
  reg bd_run_q;
  reg bd_done_q;
  reg [4:0] bd_sym_q;
  reg [7:0] cl_table_q[0:TABLE-1];
  wire [2:0] bd_len = cl_len_q[bd_sym_q];
  wire [6:0] bd_code = cl_next_q[bd_len];
  reg [6:0] bd_reversed;
  reg [6:0] bd_mask;

  always @(*) begin
    for (i = 0; i < MAX_LEN; i = i + 1) begin
      bd_reversed[i] = bd_code[MAX_LEN-1-i];
    end
    bd_reversed = bd_reversed >> (3'd7 - bd_len);
    bd_mask = 7'h7f >> (3'd7 - bd_len);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_run_q  <= 1'b0;
      bd_done_q <= 1'b0;
      bd_sym_q  <= 5'd0;
      for (l = 1; l <= MAX_LEN; l = l + 1) begin
        cl_next_q[l] <= 7'd0;
      end
    end else if (cl_build_start) begin
      bd_run_q  <= 1'b1;
      bd_done_q <= 1'b0;
      bd_sym_q  <= 5'd0;
      for (l = 1; l <= MAX_LEN; l = l + 1) begin
        cl_next_q[l] <= ck_first[l];
      end
    end else if (bd_run_q) begin
      if (bd_len != 3'd0) begin
        cl_next_q[bd_len] <= bd_code + 7'd1;
      end
      if (bd_sym_q == LAST_SYM) begin
        bd_run_q  <= 1'b0;
        bd_done_q <= 1'b1;
      end else begin
        bd_sym_q <= bd_sym_q + 5'd1;
      end
    end else if (cl_clear) begin
      bd_done_q <= 1'b0;
    end
  end

  assign cl_build_done = bd_done_q;

  // entry: length in [7:5], symbol in [4:0]; the reset value is the all-zero set's entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TABLE; i = i + 1) begin
        cl_table_q[i] <= {3'd1, 5'd0};
      end
    end else if (cl_build_start) begin
      for (i = 0; i < TABLE; i = i + 1) begin
        cl_table_q[i] <= {3'd1, 5'd0};
      end
    end else if (bd_run_q && (bd_len != 3'd0)) begin
      for (i = 0; i < TABLE; i = i + 1) begin
        if ((i[6:0] & bd_mask) == bd_reversed) begin
          cl_table_q[i] <= {bd_len, bd_sym_q};
        end
      end
    end
  end

  // lookup
  wire [7:0] lk_entry = cl_table_q[cl_bits[6:0]];
  wire [2:0] lk_len = lk_entry[7:5];
  wire [4:0] lk_sym = lk_entry[4:0];
  wire [2:0] lk_extra_n = (lk_sym == 5'd16) ? 3'd2 : ((lk_sym == 5'd17) ? 3'd3 :
      ((lk_sym == 5'd18) ? 3'd7 : 3'd0));
  // extra bits are at most 7 wide
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] lk_after = cl_bits >> lk_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] lk_extra_mask = 7'h7f >> (3'd7 - lk_extra_n);

  assign cl_sym   = lk_sym;
  assign cl_total = {1'b0, lk_len} + {1'b0, lk_extra_n};
  assign cl_extra = lk_after[6:0] & lk_extra_mask;

endmodule
