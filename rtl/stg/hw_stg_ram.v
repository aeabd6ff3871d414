module hw_stg_ram #(
    parameter PAGES  = 256,
    parameter PAGE_W = 8
) (
    clk,
    wr_ram_valid_b,
    wr_ram_bank_b,
    wr_ram_addr_b,
    wr_ram_data_b,
    rd_ram_valid_r1,
    rd_ram_bank_r1,
    rd_ram_addr_r1,
    rd_ram_bank_r2,
    ram_rd_line
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHECK_W = 128;
  localparam WORD_W = HW_LINE_W + CHECK_W;
  localparam BANK_DEPTH = PAGES * 4;
  localparam BANK_ADDR_W = PAGE_W + 2;

  input wire clk;
  input wire wr_ram_valid_b;
  input wire wr_ram_bank_b;
  input wire [BANK_ADDR_W-1:0] wr_ram_addr_b;
  input wire [HW_LINE_W-1:0] wr_ram_data_b;
  input wire rd_ram_valid_r1;
  input wire rd_ram_bank_r1;
  input wire [BANK_ADDR_W-1:0] rd_ram_addr_r1;
  input wire rd_ram_bank_r2;
  output wire [HW_LINE_W-1:0] ram_rd_line;

  wire [CHECK_W-1:0] ram_wr_check;
  wire [ WORD_W-1:0] ram_rdata    [0:1];
  // check bits are not read until the decoder is placed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ WORD_W-1:0] ram_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // check bits are written as zero until the secded encoder is placed here
  assign ram_wr_check = {CHECK_W{1'b0}};

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire                   bank_wr;
      wire                   bank_rd;
      wire [BANK_ADDR_W-1:0] bank_addr;

      // the phase schedule never gives one bank to a read and a write in one cycle
      assign bank_wr   = wr_ram_valid_b && (wr_ram_bank_b == b);
      assign bank_rd   = rd_ram_valid_r1 && (rd_ram_bank_r1 == b);
      assign bank_addr = bank_wr ? wr_ram_addr_b : rd_ram_addr_r1;

      hw_ram_1p #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_bank (
          .clk      (clk),
          .ram_en   (bank_wr || bank_rd),
          .ram_we   (bank_wr),
          .ram_addr (bank_addr),
          .ram_wdata({ram_wr_check, wr_ram_data_b}),
          .ram_rdata(ram_rdata[b])
      );
    end
  endgenerate

  assign ram_rd_word = ram_rdata[rd_ram_bank_r2];

  // secded decoder
  assign ram_rd_line = ram_rd_word[HW_LINE_W-1:0];

endmodule
