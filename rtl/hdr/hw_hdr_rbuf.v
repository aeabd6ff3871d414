module hw_hdr_rbuf (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rb_rd_en,
    rb_rd_half,
    rb_rd_group,
    rb_rd_data
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [RB_BANKS-1:0] wr_en;
  input wire [RB_BANKS*RB_ADDR_W-1:0] wr_addr;
  input wire [RB_BANKS*HW_VALUE_W-1:0] wr_data;
  input wire rb_rd_en;
  input wire rb_rd_half;
  input wire [RB_GROUP_W-1:0] rb_rd_group;
  output wire [RB_BANKS*HW_VALUE_W-1:0] rb_rd_data;

  wire [RB_ADDR_W-1:0] read_addr = {rb_rd_half, rb_rd_group};

  genvar gi;
  generate
    for (gi = 0; gi < RB_BANKS; gi = gi + 1) begin : g_bank
      hw_ram_1r1w #(
          .WIDTH (HW_VALUE_W),
          .DEPTH (RB_DEPTH),
          .ADDR_W(RB_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_we   (wr_en[gi]),
          .ram_waddr(wr_addr[gi*RB_ADDR_W+:RB_ADDR_W]),
          .ram_wdata(wr_data[gi*HW_VALUE_W+:HW_VALUE_W]),
          .ram_re   (rb_rd_en),
          .ram_raddr(read_addr),
          .ram_rdata(rb_rd_data[gi*HW_VALUE_W+:HW_VALUE_W])
      );
    end
  endgenerate

endmodule
