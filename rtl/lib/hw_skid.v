module hw_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              spare_empty_q;
  reg  [WIDTH-1:0] spare_data_q;

  wire             spare_valid;

  wire             push;
  wire             pop;
  wire             out_load;
  wire             spare_load;

  // the spare is held as empty so that in_ready is a flop
  assign in_ready    = spare_empty_q;
  assign out_valid   = out_valid_q;
  assign out_data    = out_data_q;

  assign spare_valid = !spare_empty_q;
  assign push        = in_valid && spare_empty_q;
  assign pop         = out_valid_q && out_ready;
  assign out_load    = !out_valid_q || pop;
  assign spare_load  = push && !out_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      spare_empty_q <= 1'b1;
    end else begin
      if (out_load) begin
        out_valid_q <= spare_valid || push;
      end
      if (spare_load) begin
        spare_empty_q <= 1'b0;
      end else if (out_load) begin
        spare_empty_q <= 1'b1;
      end
    end
  end

  // data registers are not reset; a valid flag guards each one
  always @(posedge clk) begin
    if (out_load) begin
      out_data_q <= spare_valid ? spare_data_q : in_data;
    end
    if (spare_load) begin
      spare_data_q <= in_data;
    end
  end

endmodule
