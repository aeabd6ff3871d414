module hw_dec_check (
    clk,
    rst_n,
    chk_valid_s8,
    chk_data_s8,
    chk_slot_s8,
    chk_eoj_s8,
    chk_count_s8,
    chk_row_s8,
    chk_over_s8,
    chk_short_s8,
    chk_count_mask_s8,
    chk_allow_mask_s8,
    chk_soff_s8,
    chk_doff_s8,
    job_width,
    job_signed,
    job_kill,
    push_valid,
    push_data,
    push_count,
    push_row,
    push_slot,
    push_eoj,
    drop,
    drop_slot,
    err_held,
    dec_err_valid,
    dec_err_slot,
    dec_err_code,
    dec_err_soff,
    dec_err_doff
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_W = HW_LANES * HW_VALUE_W;

  input wire clk;
  input wire rst_n;
  input wire chk_valid_s8;
  input wire [LANES_W-1:0] chk_data_s8;
  input wire [HW_SLOT_W-1:0] chk_slot_s8;
  input wire chk_eoj_s8;
  input wire [HW_LANE_CNT_W-1:0] chk_count_s8;
  input wire [HW_COUNT_W-1:0] chk_row_s8;
  input wire chk_over_s8;
  input wire chk_short_s8;
  input wire [HW_LANES-1:0] chk_count_mask_s8;
  input wire [HW_LANES-1:0] chk_allow_mask_s8;
  input wire [HW_SOFF_W-1:0] chk_soff_s8;
  input wire [HW_DOFF_W-1:0] chk_doff_s8;
  input wire [HW_SLOTS*2-1:0] job_width;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire push_valid;
  output wire [LANES_W-1:0] push_data;
  output wire [HW_LANE_CNT_W-1:0] push_count;
  output wire [HW_COUNT_W-1:0] push_row;
  output wire [HW_SLOT_W-1:0] push_slot;
  output wire push_eoj;
  output wire drop;
  output wire [HW_SLOT_W-1:0] drop_slot;
  output wire [HW_SLOTS-1:0] err_held;
  output reg dec_err_valid;
  output reg [HW_SLOT_W-1:0] dec_err_slot;
  output reg [7:0] dec_err_code;
  output reg [HW_SOFF_W-1:0] dec_err_soff;
  output reg [HW_DOFF_W-1:0] dec_err_doff;

  reg [HW_SLOTS-1:0] err_q;

  wire [1:0] width_code;
  wire width_signed;
  reg [HW_VALUE_W-1:0] high_mask;
  wire [HW_LANES-1:0] lane_width_fail;
  wire width_fail;
  wire job_live;
  wire fault;
  wire [7:0] fault_code;

  assign width_code   = job_width[chk_slot_s8*2+:2];
  assign width_signed = job_signed[chk_slot_s8];

  // high bits that must be all clear, or all set for a signed value
  always @(*) begin
    case (width_code)
      WIDTH_8:  high_mask = width_signed ? {{57{1'b1}}, 7'd0} : {{56{1'b1}}, 8'd0};
      WIDTH_16: high_mask = width_signed ? {{49{1'b1}}, 15'd0} : {{48{1'b1}}, 16'd0};
      WIDTH_32: high_mask = width_signed ? {{33{1'b1}}, 31'd0} : {{32{1'b1}}, 32'd0};
      default:  high_mask = {HW_VALUE_W{1'b0}};
    endcase
  end

  genvar i;
  generate
    for (i = 0; i < HW_LANES; i = i + 1) begin : g_lane
      wire [HW_VALUE_W-1:0] lane_high;

      assign lane_high = chk_data_s8[i*HW_VALUE_W+:HW_VALUE_W] & high_mask;
      assign lane_width_fail[i] = chk_allow_mask_s8[i] && (lane_high != {HW_VALUE_W{1'b0}}) &&
          !(width_signed && (lane_high == high_mask));
      assign push_data[i*HW_VALUE_W+:HW_VALUE_W] =
          chk_data_s8[i*HW_VALUE_W+:HW_VALUE_W] & {HW_VALUE_W{chk_count_mask_s8[i]}};
    end
  endgenerate

  // first fault in value order wins
  assign width_fail = |lane_width_fail;
  assign fault = width_fail || chk_over_s8 || chk_short_s8;
  assign fault_code = width_fail ? ERR_DEC_WIDTH : chk_over_s8 ? ERR_DEC_COUNT_OVER :
      ERR_DEC_COUNT_SHORT;

  // values of a killed or failed job are dropped
  assign job_live = chk_valid_s8 && !job_kill[chk_slot_s8] && !err_q[chk_slot_s8];
  assign push_valid = job_live && !fault;
  assign push_count = chk_count_s8;
  assign push_row = chk_row_s8;
  assign push_slot = chk_slot_s8;
  assign push_eoj = chk_eoj_s8;
  assign drop = chk_valid_s8 && !push_valid;
  assign drop_slot = chk_slot_s8;
  assign err_held = err_q;

  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_err
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_q[s] <= 1'b0;
        end else if (job_kill[s]) begin
          err_q[s] <= 1'b0;
        end else if (job_live && fault && (chk_slot_s8 == s)) begin
          err_q[s] <= 1'b1;
        end
      end
    end
  endgenerate

  // error report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_err_valid <= 1'b0;
      dec_err_slot  <= {HW_SLOT_W{1'b0}};
      dec_err_code  <= ERR_NONE;
      dec_err_soff  <= {HW_SOFF_W{1'b0}};
      dec_err_doff  <= {HW_DOFF_W{1'b0}};
    end else begin
      dec_err_valid <= job_live && fault;
      if (job_live && fault) begin
        dec_err_slot <= chk_slot_s8;
        dec_err_code <= fault_code;
        dec_err_soff <= chk_soff_s8;
        dec_err_doff <= chk_doff_s8;
      end
    end
  end

endmodule
