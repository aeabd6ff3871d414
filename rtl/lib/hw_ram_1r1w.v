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

`ifdef SYNTHESIS
  // register file kinds
  localparam integer KIND_64X64 = 0;
  localparam integer KIND_32X46 = 1;
  localparam integer KIND_128X64 = 2;
  localparam integer KIND_COUNT = KIND_128X64 + 1;

  // arrays of this size and above are built from macros, smaller ones from flops
  localparam integer MACRO_MIN_BITS = 4096;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: macro_width = 46;
        default:    macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: macro_depth = 64;
        KIND_32X46: macro_depth = 32;
        default:    macro_depth = 128;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um2, including the 2 um placement halo on every side. Counting
  // the halo keeps a large array from being tiled out of many small macros.
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: macro_footprint = 124 * 320;
        KIND_32X46: macro_footprint = 101 * 208;
        default:    macro_footprint = 124 * 376;
      endcase
    end
  endfunction

  function integer tiling_cost;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tiling_cost = ((width + macro_width(kind) - 1) / macro_width(kind)) *
          ((depth + macro_depth(kind) - 1) / macro_depth(kind)) * macro_footprint(kind);
    end
  endfunction

  function integer cheapest_kind;
    input integer width;
    input integer depth;
    integer kind;
    begin
      cheapest_kind = 0;
      for (kind = 1; kind < KIND_COUNT; kind = kind + 1) begin
        if (tiling_cost(kind, width, depth) < tiling_cost(cheapest_kind, width, depth)) begin
          cheapest_kind = kind;
        end
      end
    end
  endfunction

  localparam integer MACRO_ENABLE = (WIDTH * DEPTH >= MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer MACRO_ENABLE = 0;
`endif

  generate
    if (MACRO_ENABLE != 0) begin : g_macro
`ifdef SYNTHESIS
      localparam integer KIND = cheapest_kind(WIDTH, DEPTH);
      localparam integer MACRO_W = macro_width(KIND);
      localparam integer MACRO_D = macro_depth(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_D);
      localparam integer COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer ROW_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? (ADDR_W - MACRO_ADDR_W) : 1;
      localparam integer LINE_W = COLUMNS * MACRO_W;

      wire [  ROW_ADDR_W-1:0] write_row;
      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [  ROW_ADDR_W-1:0] read_row;
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [      LINE_W-1:0] macro_wdata;
      wire [      LINE_W-1:0] macro_wmask;
      wire [ ROWS*LINE_W-1:0] macro_rdata;
      wire [      LINE_W-1:0] read_line;
      genvar row;
      genvar column;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign write_row   = ram_waddr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_waddr = ram_waddr[MACRO_ADDR_W-1:0];
        assign read_row    = ram_raddr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_raddr = ram_raddr[MACRO_ADDR_W-1:0];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_whole
        assign write_row   = 1'b0;
        assign macro_waddr = ram_waddr;
        assign read_row    = 1'b0;
        assign macro_raddr = ram_raddr;
      end else begin : g_short
        assign write_row   = 1'b0;
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
        assign read_row    = 1'b0;
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
      end

      // the last column can hold more bits than the word
      if (LINE_W > WIDTH) begin : g_pad
        wire unused_pad = ^read_line[LINE_W-1:WIDTH];

        assign macro_wdata = {{(LINE_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_full
        assign macro_wdata = ram_wdata;
      end

      // whole words are written
      assign macro_wmask = {LINE_W{1'b1}};

      // Every macro is kept, also one whose data is not read yet, so that the netlist holds
      // the whole array.
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire write_enable = ram_we && (write_row == row);
        wire read_enable = ram_re && (read_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_W-1:0] tile_wdata = macro_wdata[column*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] tile_wmask = macro_wmask[column*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] tile_rdata;

          if (KIND == KIND_64X64) begin : g_64x64
            (* keep *)
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end else if (KIND == KIND_32X46) begin : g_32x46
            (* keep *)
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end else begin : g_128x64
            (* keep *)
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end

          assign macro_rdata[(row*LINE_W)+(column*MACRO_W)+:MACRO_W] = tile_rdata;
        end
      end

      // read row select
      if (ROWS > 1) begin : g_read_row
        reg [ROW_ADDR_W-1:0] read_row_q;

        always @(posedge clk) begin
          if (ram_re) begin
            read_row_q <= read_row;
          end
        end

        assign read_line = macro_rdata[read_row_q*LINE_W+:LINE_W];
      end else begin : g_single_row
        assign read_line = macro_rdata;
      end

      always @(*) begin
        ram_rdata = read_line[WIDTH-1:0];
      end
`endif
    end else begin : g_array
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
    end
  endgenerate

endmodule
