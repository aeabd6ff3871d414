module hw_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_flush,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [DEPTH_W:0] fifo_count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;

  reg  [  WIDTH-1:0] fifo_mem [0:DEPTH-1];
  reg  [DEPTH_W-1:0] wr_ptr_q;
  reg  [DEPTH_W-1:0] rd_ptr_q;
  reg  [  DEPTH_W:0] count_q;

  wire               push;
  wire               pop;

  assign in_ready   = (count_q != FULL_COUNT[DEPTH_W:0]);
  assign out_valid  = |count_q;
  assign out_data   = fifo_mem[rd_ptr_q];
  assign fifo_count = count_q;
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;

  // storage is not reset; only entries below count are ever read
  always @(posedge clk) begin
    if (push) begin
      fifo_mem[wr_ptr_q] <= in_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {DEPTH_W{1'b0}};
      rd_ptr_q <= {DEPTH_W{1'b0}};
      count_q  <= {(DEPTH_W + 1) {1'b0}};
    end else if (fifo_flush) begin
      wr_ptr_q <= {DEPTH_W{1'b0}};
      rd_ptr_q <= {DEPTH_W{1'b0}};
      count_q  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_INDEX[DEPTH_W-1:0]) ? {DEPTH_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_INDEX[DEPTH_W-1:0]) ? {DEPTH_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{DEPTH_W{1'b0}}, push} - {{DEPTH_W{1'b0}}, pop};
    end
  end

endmodule
