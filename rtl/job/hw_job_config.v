module hw_job_config (
    clk,
    rst_n,
    fetch_alloc_valid,
    fetch_alloc_aborted,
    fetch_alloc_code,
    fetch_alloc_desc,
    table_alloc_slot,
    job_stream_addr,
    job_stream_len,
    job_zlib,
    job_chunk_limit,
    job_width,
    job_signed,
    job_count,
    job_mode,
    job_op_a,
    job_op_b,
    job_bound_a,
    job_bound_b,
    job_bmi_addr,
    job_out_addr,
    job_out_cap,
    job_bmo_addr,
    job_bmo_en
);

  // shared include files define more names than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_W = DESC_WORDS * 32;

  input wire clk;
  input wire rst_n;
  input wire fetch_alloc_valid;
  input wire fetch_alloc_aborted;
  input wire [ERR_CODE_W-1:0] fetch_alloc_code;
  // reserved descriptor bits and the ignored low address bits are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DESC_W-1:0] fetch_alloc_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HW_SLOT_W-1:0] table_alloc_slot;
  output wire [HW_SLOTS*HW_ADDR_W-1:0] job_stream_addr;
  output wire [HW_SLOTS*HW_SOFF_W-1:0] job_stream_len;
  output wire [HW_SLOTS-1:0] job_zlib;
  output wire [HW_SLOTS*HW_CHUNK_LEN_W-1:0] job_chunk_limit;
  output wire [HW_SLOTS*2-1:0] job_width;
  output wire [HW_SLOTS-1:0] job_signed;
  output wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  output wire [HW_SLOTS*3-1:0] job_mode;
  output wire [HW_SLOTS*3-1:0] job_op_a;
  output wire [HW_SLOTS*3-1:0] job_op_b;
  output wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_a;
  output wire [HW_SLOTS*HW_VALUE_W-1:0] job_bound_b;
  output wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmi_addr;
  output wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_out_addr;
  output wire [HW_SLOTS*HW_COUNT_W-1:0] job_out_cap;
  output wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmo_addr;
  output wire [HW_SLOTS-1:0] job_bmo_en;

  // per-slot descriptor fields, fixed from allocation until the slot is freed
  reg [HW_SLOTS*HW_ADDR_W-1:0] stream_addr_q;
  reg [HW_SLOTS*HW_SOFF_W-1:0] stream_len_q;
  reg [HW_SLOTS-1:0] zlib_q;
  reg [HW_SLOTS*HW_CHUNK_LEN_W-1:0] chunk_limit_q;
  reg [HW_SLOTS*2-1:0] width_q;
  reg [HW_SLOTS-1:0] signed_q;
  reg [HW_SLOTS*HW_COUNT_W-1:0] count_q;
  reg [HW_SLOTS*3-1:0] mode_q;
  reg [HW_SLOTS*3-1:0] op_a_q;
  reg [HW_SLOTS*3-1:0] op_b_q;
  reg [HW_SLOTS*HW_VALUE_W-1:0] bound_a_q;
  reg [HW_SLOTS*HW_VALUE_W-1:0] bound_b_q;
  reg [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] bmi_addr_q;
  reg [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] out_addr_q;
  reg [HW_SLOTS*HW_COUNT_W-1:0] out_cap_q;
  reg [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] bmo_addr_q;
  reg [HW_SLOTS-1:0] bmo_en_q;

  wire [31:0] alloc_control;
  // the record address byte is stored by hw_job_slots
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] alloc_addr_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] alloc_mode;
  wire alloc_doomed;

  // configuration buses
  assign job_stream_addr = stream_addr_q;
  assign job_stream_len = stream_len_q;
  assign job_zlib = zlib_q;
  assign job_chunk_limit = chunk_limit_q;
  assign job_width = width_q;
  assign job_signed = signed_q;
  assign job_count = count_q;
  assign job_mode = mode_q;
  assign job_op_a = op_a_q;
  assign job_op_b = op_b_q;
  assign job_bound_a = bound_a_q;
  assign job_bound_b = bound_b_q;
  assign job_bmi_addr = bmi_addr_q;
  assign job_out_addr = out_addr_q;
  assign job_out_cap = out_cap_q;
  assign job_bmo_addr = bmo_addr_q;
  assign job_bmo_en = bmo_en_q;

  // descriptor fields at allocation
  assign alloc_control = fetch_alloc_desc[DESC_W_CONTROL*32+:32];
  assign alloc_addr_hi = fetch_alloc_desc[DESC_W_ADDR_HI*32+:32];
  assign alloc_mode = alloc_control[DESC_CTL_MODE_LSB+:DESC_CTL_MODE_W];
  assign alloc_doomed = (fetch_alloc_code != ERR_NONE) || fetch_alloc_aborted;

  // mode and format fields, reset because the packer and filter decode every slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zlib_q   <= {HW_SLOTS{1'b0}};
      width_q  <= {(HW_SLOTS * 2) {1'b0}};
      signed_q <= {HW_SLOTS{1'b0}};
      mode_q   <= {(HW_SLOTS * 3) {1'b0}};
      op_a_q   <= {(HW_SLOTS * 3) {1'b0}};
      op_b_q   <= {(HW_SLOTS * 3) {1'b0}};
      bmo_en_q <= {HW_SLOTS{1'b0}};
    end else if (fetch_alloc_valid) begin
      zlib_q[table_alloc_slot] <=
          (alloc_control[DESC_CTL_CODEC_LSB+:DESC_CTL_CODEC_W] == CODEC_ZLIB);
      width_q[table_alloc_slot*2+:2] <= alloc_control[DESC_CTL_WIDTH_LSB+:DESC_CTL_WIDTH_W];
      signed_q[table_alloc_slot] <= alloc_control[DESC_CTL_SIGNED_BIT];
      mode_q[table_alloc_slot*3+:3] <= alloc_mode;
      op_a_q[table_alloc_slot*3+:3] <= alloc_control[DESC_CTL_OP_A_LSB+:DESC_CTL_OP_W];
      op_b_q[table_alloc_slot*3+:3] <= alloc_control[DESC_CTL_OP_B_LSB+:DESC_CTL_OP_W];
      bmo_en_q[table_alloc_slot] <=
          !alloc_doomed && ((alloc_mode == MODE_PRED_BITMAP) ||
                            ((alloc_mode == MODE_PRED) && alloc_control[DESC_CTL_BMO_EN_BIT]));
    end
  end

  // addresses, lengths and bounds
  always @(posedge clk) begin
    if (fetch_alloc_valid) begin
      stream_addr_q[table_alloc_slot*HW_ADDR_W+:HW_ADDR_W] <= {
        alloc_control[DESC_CTL_STREAM_HI_LSB+:DESC_CTL_STREAM_HI_W],
        fetch_alloc_desc[DESC_W_STREAM_LO*32+:32]
      };
      stream_len_q[table_alloc_slot*HW_SOFF_W+:HW_SOFF_W] <=
          fetch_alloc_desc[DESC_W_STREAM_LEN*32+:32];
      chunk_limit_q[table_alloc_slot*HW_CHUNK_LEN_W+:HW_CHUNK_LEN_W] <=
          fetch_alloc_desc[DESC_W_CHUNK_LIMIT*32+:HW_CHUNK_LEN_W];
      count_q[table_alloc_slot*HW_COUNT_W+:HW_COUNT_W] <= fetch_alloc_desc[DESC_W_COUNT*32+:32];
      bound_a_q[table_alloc_slot*HW_VALUE_W+:HW_VALUE_W] <= {
        fetch_alloc_desc[DESC_W_BOUND_A_HI*32+:32], fetch_alloc_desc[DESC_W_BOUND_A_LO*32+:32]
      };
      bound_b_q[table_alloc_slot*HW_VALUE_W+:HW_VALUE_W] <= {
        fetch_alloc_desc[DESC_W_BOUND_B_HI*32+:32], fetch_alloc_desc[DESC_W_BOUND_B_LO*32+:32]
      };
      bmi_addr_q[table_alloc_slot*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] <= {
        alloc_addr_hi[DESC_HI_BMI_LSB+:8], fetch_alloc_desc[DESC_W_BMI_LO*32+6+:26]
      };
      out_addr_q[table_alloc_slot*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] <= {
        alloc_addr_hi[DESC_HI_OUT_LSB+:8], fetch_alloc_desc[DESC_W_OUT_LO*32+6+:26]
      };
      out_cap_q[table_alloc_slot*HW_COUNT_W+:HW_COUNT_W] <= fetch_alloc_desc[DESC_W_OUT_CAP*32+:32];
      bmo_addr_q[table_alloc_slot*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] <= {
        alloc_addr_hi[DESC_HI_BMO_LSB+:8], fetch_alloc_desc[DESC_W_BMO_LO*32+6+:26]
      };
    end
  end

endmodule
