module hw_stg_ecc (
    clk,
    rst_n,
    rd_line_valid_r2,
    rd_line_data_r2,
    rd_line_check_r2,
    rd_line_slot_r2,
    rd_line_eoj_r2,
    rd_line_bytes_r2,
    rd_line_chunk_off_r2,
    rd_line_dec_off_r2,
    ecc_line_valid_r3,
    ecc_line_valid_r4,
    ecc_line_data_r4,
    ecc_line_slot_r4,
    ecc_line_eoj_r4,
    ecc_line_bytes_r4,
    ecc_line_chunk_off_r4,
    ecc_line_dec_off_r4,
    ecc_line_fail_r4,
    ecc_line_fail_high_r4,
    ecc_hold,
    ecc_slot_busy,
    ecc_slot_busy_next,
    stg_ecc_fixed,
    stg_ecc_fixed_slot
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHECK_W = HW_ECC_WORDS * HW_ECC_CHECK_W;
  localparam HALF_WORDS = HW_ECC_WORDS / 2;
  localparam COUNT_W = 5;
  localparam PENDING_W = 8;

  input wire clk;
  input wire rst_n;
  input wire rd_line_valid_r2;
  input wire [HW_LINE_W-1:0] rd_line_data_r2;
  input wire [CHECK_W-1:0] rd_line_check_r2;
  input wire [HW_SLOT_W-1:0] rd_line_slot_r2;
  input wire rd_line_eoj_r2;
  input wire [HW_LINE_BYTES_W-1:0] rd_line_bytes_r2;
  input wire [HW_SOFF_W-1:0] rd_line_chunk_off_r2;
  input wire [HW_DOFF_W-1:0] rd_line_dec_off_r2;
  output reg ecc_line_valid_r3;
  output reg ecc_line_valid_r4;
  output wire [HW_LINE_W-1:0] ecc_line_data_r4;
  output reg [HW_SLOT_W-1:0] ecc_line_slot_r4;
  output reg ecc_line_eoj_r4;
  output reg [HW_LINE_BYTES_W-1:0] ecc_line_bytes_r4;
  output reg [HW_SOFF_W-1:0] ecc_line_chunk_off_r4;
  output reg [HW_DOFF_W-1:0] ecc_line_dec_off_r4;
  output wire ecc_line_fail_r4;
  output wire ecc_line_fail_high_r4;
  output wire ecc_hold;
  output wire [HW_SLOTS-1:0] ecc_slot_busy;
  output wire [HW_SLOTS-1:0] ecc_slot_busy_next;
  output wire stg_ecc_fixed;
  output wire [HW_SLOT_W-1:0] stg_ecc_fixed_slot;

  // line pipeline
  reg     [      HW_SLOT_W-1:0] ecc_slot_r3;
  reg                           ecc_eoj_r3;
  reg     [HW_LINE_BYTES_W-1:0] ecc_bytes_r3;
  reg     [      HW_SOFF_W-1:0] ecc_chunk_off_r3;
  reg     [      HW_DOFF_W-1:0] ecc_dec_off_r3;
  wire    [   HW_ECC_WORDS-1:0] ecc_used_r2;
  reg     [   HW_ECC_WORDS-1:0] ecc_used_r3;
  reg     [   HW_ECC_WORDS-1:0] ecc_used_r4;
  wire    [   HW_ECC_WORDS-1:0] ecc_fixed_r4;
  wire    [   HW_ECC_WORDS-1:0] ecc_double_r4;
  wire    [   HW_ECC_WORDS-1:0] ecc_fixed_used_r4;
  wire    [   HW_ECC_WORDS-1:0] ecc_double_used_r4;
  reg     [        COUNT_W-1:0] ecc_fixed_count_r4;

  // corrected word counts
  wire                          ecc_count_valid_r4;
  reg                           ecc_count_valid_r5;
  reg     [      HW_SLOT_W-1:0] ecc_count_slot_r5;
  reg     [        COUNT_W-1:0] ecc_count_r5;
  reg     [      PENDING_W-1:0] ecc_pending_q      [0:HW_SLOTS-1];
  reg     [      PENDING_W-1:0] ecc_pending_next   [0:HW_SLOTS-1];
  reg     [       HW_SLOTS-1:0] ecc_pending_any;
  reg     [       HW_SLOTS-1:0] ecc_pending_top;
  reg     [       HW_SLOTS-1:0] ecc_take;
  reg                           ecc_fixed_q;
  reg     [      HW_SLOT_W-1:0] ecc_fixed_slot_q;

  integer                       w;
  integer                       s;
  genvar g;

  // words that hold bytes of the line; the padding of a short line is never delivered
  generate
    for (g = 0; g < HW_ECC_WORDS; g = g + 1) begin : g_word
      localparam [HW_LINE_BYTES_W-1:0] WORD_START = g * (HW_ECC_DATA_W / 8);

      assign ecc_used_r2[g] = (rd_line_bytes_r2 > WORD_START);

      hw_stg_ecc_dec u_dec (
          .clk          (clk),
          .dec_load_r2  (rd_line_valid_r2),
          .dec_data_r2  (rd_line_data_r2[g*HW_ECC_DATA_W+:HW_ECC_DATA_W]),
          .dec_check_r2 (rd_line_check_r2[g*HW_ECC_CHECK_W+:HW_ECC_CHECK_W]),
          .dec_load_r3  (ecc_line_valid_r3),
          .dec_data_r4  (ecc_line_data_r4[g*HW_ECC_DATA_W+:HW_ECC_DATA_W]),
          .dec_fixed_r4 (ecc_fixed_r4[g]),
          .dec_double_r4(ecc_double_r4[g])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_line_valid_r3 <= 1'b0;
      ecc_line_valid_r4 <= 1'b0;
    end else begin
      ecc_line_valid_r3 <= rd_line_valid_r2;
      ecc_line_valid_r4 <= ecc_line_valid_r3;
    end
  end

  always @(posedge clk) begin
    if (rd_line_valid_r2) begin
      ecc_slot_r3      <= rd_line_slot_r2;
      ecc_eoj_r3       <= rd_line_eoj_r2;
      ecc_bytes_r3     <= rd_line_bytes_r2;
      ecc_chunk_off_r3 <= rd_line_chunk_off_r2;
      ecc_dec_off_r3   <= rd_line_dec_off_r2;
      ecc_used_r3      <= ecc_used_r2;
    end
    if (ecc_line_valid_r3) begin
      ecc_line_slot_r4      <= ecc_slot_r3;
      ecc_line_eoj_r4       <= ecc_eoj_r3;
      ecc_line_bytes_r4     <= ecc_bytes_r3;
      ecc_line_chunk_off_r4 <= ecc_chunk_off_r3;
      ecc_line_dec_off_r4   <= ecc_dec_off_r3;
      ecc_used_r4           <= ecc_used_r3;
    end
  end

  // uncorrectable words
  assign ecc_fixed_used_r4 = ecc_fixed_r4 & ecc_used_r4;
  assign ecc_double_used_r4 = ecc_double_r4 & ecc_used_r4;
  assign ecc_line_fail_r4 = |ecc_double_used_r4;
  assign ecc_line_fail_high_r4 = !(|ecc_double_used_r4[HALF_WORDS-1:0]);

  always @(*) begin
    ecc_fixed_count_r4 = {COUNT_W{1'b0}};
    for (w = 0; w < HW_ECC_WORDS; w = w + 1) begin
      ecc_fixed_count_r4 = ecc_fixed_count_r4 + {{(COUNT_W - 1) {1'b0}}, ecc_fixed_used_r4[w]};
    end
  end

  assign ecc_count_valid_r4 = ecc_line_valid_r4 && (|ecc_fixed_used_r4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_count_valid_r5 <= 1'b0;
      ecc_count_slot_r5  <= {HW_SLOT_W{1'b0}};
      ecc_count_r5       <= {COUNT_W{1'b0}};
    end else begin
      ecc_count_valid_r5 <= ecc_count_valid_r4;
      if (ecc_line_valid_r4) begin
        ecc_count_slot_r5 <= ecc_line_slot_r4;
        ecc_count_r5      <= ecc_fixed_count_r4;
      end
    end
  end

  // one fixed pulse per cycle, lowest slot first
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      ecc_pending_any[s] = (ecc_pending_q[s] != {PENDING_W{1'b0}});
      ecc_pending_top[s] = ecc_pending_q[s][PENDING_W-1];
    end
    ecc_take = ecc_pending_any & (~ecc_pending_any + 1'b1);
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      ecc_pending_next[s] = ecc_pending_q[s]
          + ((ecc_count_valid_r5 && (ecc_count_slot_r5 == s[HW_SLOT_W-1:0])) ?
             {{(PENDING_W - COUNT_W) {1'b0}}, ecc_count_r5} : {PENDING_W{1'b0}})
          - {{(PENDING_W - 1) {1'b0}}, ecc_take[s]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_fixed_q      <= 1'b0;
      ecc_fixed_slot_q <= {HW_SLOT_W{1'b0}};
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        ecc_pending_q[s] <= {PENDING_W{1'b0}};
      end
    end else begin
      ecc_fixed_q <= |ecc_pending_any;
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        if (ecc_take[s]) begin
          ecc_fixed_slot_q <= s[HW_SLOT_W-1:0];
        end
        ecc_pending_q[s] <= ecc_pending_next[s];
      end
    end
  end

  // The reader stops while a count is half full. Lines already in flight add at most 80
  // more, so the counts never wrap and every corrected word is reported.
  assign ecc_hold = |ecc_pending_top;

  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_busy
      assign ecc_slot_busy[g] = ecc_pending_any[g] ||
          (ecc_count_valid_r5 && (ecc_count_slot_r5 == g)) ||
          (ecc_fixed_q && (ecc_fixed_slot_q == g));

      // the pulse register loads the slot taken, so ecc_take stands for its next state
      assign ecc_slot_busy_next[g] = (ecc_pending_next[g] != {PENDING_W{1'b0}}) ||
          (ecc_count_valid_r4 && (ecc_line_slot_r4 == g)) || ecc_take[g];
    end
  endgenerate

  assign stg_ecc_fixed      = ecc_fixed_q;
  assign stg_ecc_fixed_slot = ecc_fixed_slot_q;

endmodule
