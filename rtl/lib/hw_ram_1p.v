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

`ifdef SYNTHESIS
  // macro kinds
  localparam integer KIND_256X256 = 0;
  localparam integer KIND_128X64 = 1;
  localparam integer KIND_256X32 = 2;
  localparam integer KIND_64X28 = 3;
  localparam integer KIND_2048X39 = 4;
  localparam integer KIND_COUNT = KIND_2048X39 + 1;

  // arrays of this size and above are built from macros, smaller ones from flops
  localparam integer MACRO_MIN_BITS = 4096;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: macro_width = 256;
        KIND_128X64:  macro_width = 64;
        KIND_256X32:  macro_width = 32;
        KIND_64X28:   macro_width = 28;
        default:      macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: macro_depth = 256;
        KIND_128X64:  macro_depth = 128;
        KIND_256X32:  macro_depth = 256;
        KIND_64X28:   macro_depth = 64;
        default:      macro_depth = 2048;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um2, including the 2 um placement halo on every side. Counting
  // the halo keeps a large array from being tiled out of many small macros.
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: macro_footprint = 373 * 880;
        KIND_128X64:  macro_footprint = 207 * 256;
        KIND_256X32:  macro_footprint = 124 * 460;
        KIND_64X28:   macro_footprint = 186 * 100;
        default:      macro_footprint = 243 * 1706;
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

      wire [  ROW_ADDR_W-1:0] addr_row;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [      LINE_W-1:0] macro_wdata;
      wire [ ROWS*LINE_W-1:0] macro_rdata;
      wire [      LINE_W-1:0] read_line;
      genvar row;
      genvar column;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign addr_row   = ram_addr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_addr = ram_addr[MACRO_ADDR_W-1:0];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_whole
        assign addr_row   = 1'b0;
        assign macro_addr = ram_addr;
      end else begin : g_short
        assign addr_row   = 1'b0;
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
      end

      // the last column can hold more bits than the word
      if (LINE_W > WIDTH) begin : g_pad
        wire unused_pad = ^read_line[LINE_W-1:WIDTH];

        assign macro_wdata = {{(LINE_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_full
        assign macro_wdata = ram_wdata;
      end

      // Every macro is kept, also one whose data is not read yet, so that the netlist holds
      // the whole array.
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable = ram_en && (addr_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_W-1:0] tile_wdata = macro_wdata[column*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] tile_rdata;

          if (KIND == KIND_256X256) begin : g_256x256
            (* keep *)
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            (* keep *)
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            (* keep *)
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_64X28) begin : g_64x28
            (* keep *)
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_2048x39
            (* keep *)
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign macro_rdata[(row*LINE_W)+(column*MACRO_W)+:MACRO_W] = tile_rdata;
        end
      end

      // read row select
      if (ROWS > 1) begin : g_read_row
        reg [ROW_ADDR_W-1:0] read_row_q;

        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            read_row_q <= addr_row;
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
    end
  endgenerate

endmodule
