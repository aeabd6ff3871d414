module hw_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire              ram_re,
    input  wire [ADDR_W-1:0] ram_raddr,
    output reg  [ WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) begin
      ram_mem[ram_waddr] <= ram_wdata;
    end
  end

  // a read of the address written in the same cycle returns the old word
  always @(posedge clk) begin
    if (ram_re) begin
      ram_rdata <= ram_mem[ram_raddr];
    end
  end

endmodule
