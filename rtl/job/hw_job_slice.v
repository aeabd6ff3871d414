module hw_job_slice #(
    parameter WIDTH = 8
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    slice_busy
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNT_W = 2;

  input wire clk;
  input wire rst_n;

  // the job slot is in the low bits of the data
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  output wire [HW_SLOTS-1:0] slice_busy;

  genvar s;

  hw_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // entries held per job slot
  wire [HW_SLOT_W-1:0] in_slot = in_data[HW_SLOT_W-1:0];
  wire [HW_SLOT_W-1:0] out_slot = out_data[HW_SLOT_W-1:0];
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_count
      reg [COUNT_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
        end else begin
          count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, (push && (in_slot == s))}
              - {{(COUNT_W - 1) {1'b0}}, (pop && (out_slot == s))};
        end
      end

      assign slice_busy[s] = (count_q != {COUNT_W{1'b0}});
    end
  endgenerate

endmodule
