module hw_stg_wr_cover #(
    parameter PRODUCERS = 9,
    parameter PAGE_W    = 8,
    parameter PAGE_CAP  = 32,
    parameter CAP_W     = 6,
    parameter RESERVE   = 2
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [PRODUCERS-1:0] pl_valid,
    input wire [PRODUCERS-1:0] head,
    input wire [    CAP_W-1:0] taken    [PRODUCERS],
    input wire [     PAGE_W:0] pg_free_count,
    input wire                 wr_alloc_a
);

  logic [PRODUCERS-1:0] at_cap;

  always_comb begin
    for (int p = 0; p < PRODUCERS; p++) begin
      at_cap[p] = pl_valid[p] && !head[p] && (int'(taken[p]) == PAGE_CAP);
    end
  end

  cover_head_reserve_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) wr_alloc_a && (int'(pg_free_count) <= RESERVE));

  cover_producer_at_page_cap :
  cover property (@(posedge clk) disable iff (!rst_n) |at_cap);

endmodule

module hw_stg_ecc_cover (
    input wire          clk,
    input wire          rst_n,
    input wire          rd_line_valid_r2,
    input wire [1023:0] rd_line_data_r2,
    input wire [ 127:0] rd_line_check_r2,
    input wire [   7:0] rd_line_bytes_r2
);

  `include "hw_ecc.vh"

  logic [HW_ECC_WORDS-1:0] single_data;
  logic [HW_ECC_WORDS-1:0] single_check;
  logic [HW_ECC_WORDS-1:0] double;

  // syndromes recomputed from the table, over the words that hold a byte of the line
  always_comb begin
    for (int w = 0; w < HW_ECC_WORDS; w++) begin
      logic [HW_ECC_CHECK_W-1:0] syndrome;
      int weight;
      for (int r = 0; r < HW_ECC_CHECK_W; r++) begin
        syndrome[r] = rd_line_check_r2[w*HW_ECC_CHECK_W+r] ^
            (^(rd_line_data_r2[w*HW_ECC_DATA_W+:HW_ECC_DATA_W] & HW_ECC_ROWS[r*HW_ECC_DATA_W+:HW_ECC_DATA_W]));
      end
      weight = $countones(syndrome);
      single_check[w] = rd_line_valid_r2 && (int'(rd_line_bytes_r2) > 8 * w) && (weight == 1);
      single_data[w] = rd_line_valid_r2 && (int'(rd_line_bytes_r2) > 8 * w) && (weight >= 3) && weight[0];
      double[w] = rd_line_valid_r2 && (int'(rd_line_bytes_r2) > 8 * w) && (weight != 0) && !weight[0];
    end
  end

  // word 0
  cover_ecc_word_0_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[0]);
  cover_ecc_word_0_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[0]);
  cover_ecc_word_0_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[0]);

  // word 1
  cover_ecc_word_1_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[1]);
  cover_ecc_word_1_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[1]);
  cover_ecc_word_1_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[1]);

  // word 2
  cover_ecc_word_2_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[2]);
  cover_ecc_word_2_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[2]);
  cover_ecc_word_2_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[2]);

  // word 3
  cover_ecc_word_3_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[3]);
  cover_ecc_word_3_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[3]);
  cover_ecc_word_3_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[3]);

  // word 4
  cover_ecc_word_4_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[4]);
  cover_ecc_word_4_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[4]);
  cover_ecc_word_4_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[4]);

  // word 5
  cover_ecc_word_5_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[5]);
  cover_ecc_word_5_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[5]);
  cover_ecc_word_5_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[5]);

  // word 6
  cover_ecc_word_6_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[6]);
  cover_ecc_word_6_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[6]);
  cover_ecc_word_6_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[6]);

  // word 7
  cover_ecc_word_7_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[7]);
  cover_ecc_word_7_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[7]);
  cover_ecc_word_7_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[7]);

  // word 8
  cover_ecc_word_8_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[8]);
  cover_ecc_word_8_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[8]);
  cover_ecc_word_8_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[8]);

  // word 9
  cover_ecc_word_9_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[9]);
  cover_ecc_word_9_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[9]);
  cover_ecc_word_9_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[9]);

  // word 10
  cover_ecc_word_10_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[10]);
  cover_ecc_word_10_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[10]);
  cover_ecc_word_10_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[10]);

  // word 11
  cover_ecc_word_11_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[11]);
  cover_ecc_word_11_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[11]);
  cover_ecc_word_11_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[11]);

  // word 12
  cover_ecc_word_12_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[12]);
  cover_ecc_word_12_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[12]);
  cover_ecc_word_12_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[12]);

  // word 13
  cover_ecc_word_13_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[13]);
  cover_ecc_word_13_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[13]);
  cover_ecc_word_13_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[13]);

  // word 14
  cover_ecc_word_14_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[14]);
  cover_ecc_word_14_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[14]);
  cover_ecc_word_14_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[14]);

  // word 15
  cover_ecc_word_15_single_data :
  cover property (@(posedge clk) disable iff (!rst_n) single_data[15]);
  cover_ecc_word_15_single_check :
  cover property (@(posedge clk) disable iff (!rst_n) single_check[15]);
  cover_ecc_word_15_double :
  cover property (@(posedge clk) disable iff (!rst_n) double[15]);

endmodule

bind hw_stg_wr hw_stg_wr_cover #(
    .PRODUCERS(PRODUCERS),
    .PAGE_W   (PAGE_W),
    .PAGE_CAP (PAGE_CAP),
    .CAP_W    (CAP_W),
    .RESERVE  (RESERVE)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .pl_valid     (pl_valid),
    .head         (wr_is_head_a),
    .taken        (wr_taken_q),
    .pg_free_count(pg_free_count),
    .wr_alloc_a   (wr_alloc_a)
);

bind hw_stg_ecc hw_stg_ecc_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_line_valid_r2(rd_line_valid_r2),
    .rd_line_data_r2 (rd_line_data_r2),
    .rd_line_check_r2(rd_line_check_r2),
    .rd_line_bytes_r2(rd_line_bytes_r2)
);

bind hw_stg hw_error_cover u_error_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(stg_err_valid),
    .err_code (stg_err_code)
);
