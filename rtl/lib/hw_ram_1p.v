module hw_ram_1p #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  // one port, read data one cycle after the address
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        ram_mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= ram_mem[ram_addr];
      end
    end
  end

endmodule
