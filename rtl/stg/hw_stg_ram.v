module hw_stg_ram #(
    parameter PAGES  = 256,
    parameter PAGE_W = 8
) (
    clk,
    rst_n,
    wr_ram_valid_b,
    wr_ram_bank_b,
    wr_ram_addr_b,
    wr_ram_data_b,
    rd_ram_valid_r1,
    rd_ram_bank_r1,
    rd_ram_addr_r1,
    rd_ram_bank_r2,
    ram_rd_line,
    ram_rd_check
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHECK_W = HW_ECC_WORDS * HW_ECC_CHECK_W;
  localparam WORD_W = HW_LINE_W + CHECK_W;
  localparam BANK_DEPTH = PAGES * 4;
  localparam BANK_ADDR_W = PAGE_W + 2;

  input wire clk;
  input wire rst_n;
  input wire wr_ram_valid_b;
  input wire wr_ram_bank_b;
  input wire [BANK_ADDR_W-1:0] wr_ram_addr_b;
  input wire [HW_LINE_W-1:0] wr_ram_data_b;
  input wire rd_ram_valid_r1;
  input wire rd_ram_bank_r1;
  input wire [BANK_ADDR_W-1:0] rd_ram_addr_r1;
  input wire rd_ram_bank_r2;
  output wire [HW_LINE_W-1:0] ram_rd_line;
  output wire [CHECK_W-1:0] ram_rd_check;

  wire [    CHECK_W-1:0] ram_wr_check_b;
  reg                    ram_wr_valid_c;
  reg                    ram_wr_bank_c;
  reg  [BANK_ADDR_W-1:0] ram_wr_addr_c;
  reg  [  HW_LINE_W-1:0] ram_wr_data_c;
  reg  [    CHECK_W-1:0] ram_wr_check_c;
  wire [     WORD_W-1:0] ram_rdata      [0:1];
  wire [     WORD_W-1:0] ram_rd_word;

  genvar w;
  genvar b;

  // secded encoders
  generate
    for (w = 0; w < HW_ECC_WORDS; w = w + 1) begin : g_encode
      hw_stg_ecc_enc u_enc (
          .enc_data (wr_ram_data_b[w*HW_ECC_DATA_W+:HW_ECC_DATA_W]),
          .enc_check(ram_wr_check_b[w*HW_ECC_CHECK_W+:HW_ECC_CHECK_W])
      );
    end
  endgenerate

  // The write lands one cycle after the writer stage, so the writers pick lines on the bank
  // that the reader will have left by then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_valid_c <= 1'b0;
    end else begin
      ram_wr_valid_c <= wr_ram_valid_b;
    end
  end

  always @(posedge clk) begin
    if (wr_ram_valid_b) begin
      ram_wr_bank_c  <= wr_ram_bank_b;
      ram_wr_addr_c  <= wr_ram_addr_b;
      ram_wr_data_c  <= wr_ram_data_b;
      ram_wr_check_c <= ram_wr_check_b;
    end
  end

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire                   bank_wr;
      wire                   bank_rd;
      wire [BANK_ADDR_W-1:0] bank_addr;

      // the phase schedule never gives one bank to a read and a write in one cycle
      assign bank_wr   = ram_wr_valid_c && (ram_wr_bank_c == b);
      assign bank_rd   = rd_ram_valid_r1 && (rd_ram_bank_r1 == b);
      assign bank_addr = bank_wr ? ram_wr_addr_c : rd_ram_addr_r1;

      hw_ram_1p #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_bank (
          .clk      (clk),
          .ram_en   (bank_wr || bank_rd),
          .ram_we   (bank_wr),
          .ram_addr (bank_addr),
          .ram_wdata({ram_wr_check_c, ram_wr_data_c}),
          .ram_rdata(ram_rdata[b])
      );
    end
  endgenerate

  assign ram_rd_word  = ram_rdata[rd_ram_bank_r2];

  assign ram_rd_line  = ram_rd_word[HW_LINE_W-1:0];
  assign ram_rd_check = ram_rd_word[WORD_W-1:HW_LINE_W];

endmodule
