module hw_dec_queue #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  localparam HELD_W = 2;
  localparam HOLD_DEPTH = 2;
  localparam LAST_INDEX = DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] stored_q;
  reg fetch_pending_q;

  wire fetch;
  wire pop;
  wire [HELD_W-1:0] hold_count;
  wire [HELD_W:0] hold_after;
  wire [WIDTH-1:0] ram_rdata;

  assign pop = out_valid && out_ready;
  assign hold_after = {1'b0, hold_count} + {{HELD_W{1'b0}}, fetch_pending_q} -
      {{HELD_W{1'b0}}, pop};

  // fetch only when the word will find room in the hold registers the cycle it lands
  assign fetch = (stored_q != {(ADDR_W + 1) {1'b0}}) && (hold_after < HOLD_DEPTH);

  hw_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk      (clk),
      .ram_we   (in_valid),
      .ram_waddr(wr_ptr_q),
      .ram_wdata(in_data),
      .ram_re   (fetch),
      .ram_raddr(rd_ptr_q),
      .ram_rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      stored_q <= {(ADDR_W + 1) {1'b0}};
      fetch_pending_q <= 1'b0;
    end else begin
      if (in_valid) begin
        wr_ptr_q <= (wr_ptr_q == LAST_INDEX[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= (rd_ptr_q == LAST_INDEX[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + {{ADDR_W{1'b0}}, in_valid} - {{ADDR_W{1'b0}}, fetch};
      fetch_pending_q <= fetch;
    end
  end

  // hold registers
  // the hold ready is left open because the fetch rule already guarantees room
  /* verilator lint_off PINCONNECTEMPTY */
  hw_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (HOLD_DEPTH),
      .DEPTH_W(1)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (fetch_pending_q),
      .in_ready  (),
      .in_data   (ram_rdata),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .fifo_count(hold_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
