module hw_job_rr #(
    parameter WIDTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] rr_request,
    input  wire             rr_advance,
    output wire [WIDTH-1:0] rr_grant
);

  // requests at or above the last winner plus one
  reg  [WIDTH-1:0] rr_mask_q;
  wire [WIDTH-1:0] rr_masked;
  wire [WIDTH-1:0] rr_masked_low;
  wire [WIDTH-1:0] rr_any_low;

  assign rr_masked     = rr_request & rr_mask_q;
  assign rr_masked_low = rr_masked & (~rr_masked + 1'b1);
  assign rr_any_low    = rr_request & (~rr_request + 1'b1);
  assign rr_grant      = (|rr_masked) ? rr_masked_low : rr_any_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {WIDTH{1'b1}};
    end else if (rr_advance && (|rr_grant)) begin
      rr_mask_q <= ~((rr_grant << 1) - 1'b1);
    end
  end

endmodule
