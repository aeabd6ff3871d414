module hw_flt_slice #(
    parameter WIDTH = 32
) (
    clk,
    rst_n,
    job_kill,
    in_valid,
    in_ready,
    in_data,
    in_slot,
    out_valid,
    out_ready,
    out_data,
    out_slot,
    slice_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = WIDTH + HW_SLOT_W;
  localparam HELD_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  input wire [HW_SLOT_W-1:0] in_slot;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [HW_SLOT_W-1:0] out_slot;
  output wire [HW_SLOTS-1:0] slice_busy;

  wire [ENTRY_W-1:0] entry_out;
  wire entry_ready;
  wire push;
  wire pop;

  // a killed job's entries are dropped at the head
  assign entry_ready = out_ready || job_kill[out_slot];
  assign push = in_valid && in_ready;
  assign pop = out_valid && entry_ready;

  hw_skid #(
      .WIDTH(ENTRY_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_slot, in_data}),
      .out_valid(out_valid),
      .out_ready(entry_ready),
      .out_data (entry_out)
  );

  assign out_data = entry_out[WIDTH-1:0];
  assign out_slot = entry_out[WIDTH+:HW_SLOT_W];

  // entries held per slot
  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_slot
      reg [HELD_W-1:0] held_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= {HELD_W{1'b0}};
        end else begin
          held_q <= held_q + {{(HELD_W - 1) {1'b0}}, push && (in_slot == s)} -
              {{(HELD_W - 1) {1'b0}}, pop && (out_slot == s)};
        end
      end

      assign slice_busy[s] = (held_q != {HELD_W{1'b0}});
    end
  endgenerate

endmodule
