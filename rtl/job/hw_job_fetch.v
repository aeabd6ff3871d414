module hw_job_fetch #(
    parameter FLT_ENABLE = 1
) (
    clk,
    rst_n,
    regs_enable,
    regs_ring_tail,
    regs_abort_valid,
    regs_abort_all,
    regs_abort_index,
    fetch_ram_req,
    fetch_ram_addr,
    fetch_ram_grant,
    regs_ram_rdata,
    table_slot_free,
    fetch_ring_head,
    fetch_busy,
    fetch_marked_any,
    fetch_abort_marked,
    fetch_alloc_valid,
    fetch_alloc_index,
    fetch_alloc_aborted,
    fetch_alloc_code,
    fetch_alloc_desc
);

  // shared include files define more names than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RING_WORDS_W = 8;
  localparam DESC_WORD_W = 4;
  localparam DESC_W = DESC_WORDS * 32;
  localparam WINDOW_W = HW_ADDR_W + 1;
  localparam BITMAP_BYTES_W = HW_COUNT_W - 2;

  localparam FETCH_IDLE = 3'd0;
  localparam FETCH_READ = 3'd1;
  localparam FETCH_SUM = 3'd2;
  localparam FETCH_BITMAP = 3'd3;
  localparam FETCH_CODE = 3'd4;
  localparam FETCH_ALLOC = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [HW_RING_W-1:0] regs_ring_tail;
  input wire regs_abort_valid;
  input wire regs_abort_all;
  input wire [HW_RING_W-1:0] regs_abort_index;
  output wire fetch_ram_req;
  output wire [RING_WORDS_W-1:0] fetch_ram_addr;
  input wire fetch_ram_grant;
  input wire [31:0] regs_ram_rdata;
  input wire table_slot_free;
  output wire [HW_RING_W-1:0] fetch_ring_head;
  output wire fetch_busy;
  output wire fetch_marked_any;
  output wire fetch_abort_marked;
  output wire fetch_alloc_valid;
  output wire [HW_RING_W-1:0] fetch_alloc_index;
  output wire fetch_alloc_aborted;
  output wire [ERR_CODE_W-1:0] fetch_alloc_code;
  output wire [DESC_W-1:0] fetch_alloc_desc;

  reg [2:0] state_q;
  reg [HW_RING_W-1:0] head_q;
  reg [HW_RING_SLOTS-1:0] marked_q;
  reg [DESC_WORD_W-1:0] issue_word_q;
  reg issue_done_q;
  reg return_valid_q;
  reg [DESC_WORD_W-1:0] return_word_q;
  reg [31:0] desc_q[0:DESC_WORDS-1];

  reg [WINDOW_W-1:0] stream_end_s1;
  reg [WINDOW_W-1:0] out_end_s1;
  reg [BITMAP_BYTES_W-1:0] bitmap_bytes_s1;
  reg codec_bad_s1;
  reg limit_bad_s1;
  reg mode_bad_s1;
  reg operator_bad_s1;
  reg bmi_read_s1;
  reg bmo_write_s1;
  reg stream_past_s2;
  reg out_past_s2;
  reg [WINDOW_W-1:0] bmi_end_s2;
  reg [WINDOW_W-1:0] bmo_end_s2;
  reg [ERR_CODE_W-1:0] code_s3;

  wire fetch_start;
  wire ram_issue;
  wire [31:0] control_word;
  wire [1:0] desc_codec;
  wire [2:0] desc_mode;
  wire [2:0] desc_op_a;
  wire [2:0] desc_op_b;
  wire desc_predicate;
  wire [HW_ADDR_W-1:0] stream_addr;
  wire [HW_ADDR_W-1:0] out_addr;
  wire [HW_ADDR_W-1:0] bmi_addr;
  wire [HW_ADDR_W-1:0] bmo_addr;
  wire window_past_s2;
  wire [HW_RING_W-1:0] pending_depth;
  reg [HW_RING_SLOTS-1:0] unfetched;
  reg [HW_RING_SLOTS-1:0] mark_set;
  reg [HW_RING_SLOTS-1:0] mark_clear;
  integer i;

  // ring head and fetch sequence
  assign fetch_ring_head = head_q;
  assign fetch_busy = (state_q != FETCH_IDLE);
  assign fetch_start = (state_q == FETCH_IDLE) && (head_q != regs_ring_tail) && table_slot_free &&
                       (regs_enable || marked_q[head_q]);

  assign fetch_ram_req = (state_q == FETCH_READ) && !issue_done_q;
  assign fetch_ram_addr = {head_q, issue_word_q};
  assign ram_issue = fetch_ram_req && fetch_ram_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FETCH_IDLE;
      head_q <= {HW_RING_W{1'b0}};
      issue_word_q <= {DESC_WORD_W{1'b0}};
      issue_done_q <= 1'b0;
      return_valid_q <= 1'b0;
      return_word_q <= {DESC_WORD_W{1'b0}};
    end else begin
      return_valid_q <= ram_issue;
      return_word_q  <= issue_word_q;
      if (ram_issue) begin
        issue_word_q <= issue_word_q + 1'b1;
        if (&issue_word_q) begin
          issue_done_q <= 1'b1;
        end
      end
      case (state_q)
        FETCH_IDLE: begin
          if (fetch_start) begin
            state_q <= FETCH_READ;
            issue_word_q <= {DESC_WORD_W{1'b0}};
            issue_done_q <= 1'b0;
          end
        end
        FETCH_READ: begin
          if (return_valid_q && (&return_word_q)) begin
            state_q <= FETCH_SUM;
          end
        end
        FETCH_SUM: state_q <= FETCH_BITMAP;
        FETCH_BITMAP: state_q <= FETCH_CODE;
        FETCH_CODE: state_q <= FETCH_ALLOC;
        FETCH_ALLOC: begin
          state_q <= FETCH_IDLE;
          head_q  <= head_q + 1'b1;
        end
        default: state_q <= FETCH_IDLE;
      endcase
    end
  end

  // descriptor words
  always @(posedge clk) begin
    if (return_valid_q) begin
      desc_q[return_word_q] <= regs_ram_rdata;
    end
  end

  // descriptor fields
  assign control_word = desc_q[DESC_W_CONTROL];
  assign desc_codec = control_word[DESC_CTL_CODEC_LSB+:DESC_CTL_CODEC_W];
  assign desc_mode = control_word[DESC_CTL_MODE_LSB+:DESC_CTL_MODE_W];
  assign desc_op_a = control_word[DESC_CTL_OP_A_LSB+:DESC_CTL_OP_W];
  assign desc_op_b = control_word[DESC_CTL_OP_B_LSB+:DESC_CTL_OP_W];
  assign desc_predicate = (desc_mode == MODE_PRED) || (desc_mode == MODE_PRED_BITMAP);
  assign stream_addr = {
    control_word[DESC_CTL_STREAM_HI_LSB+:DESC_CTL_STREAM_HI_W], desc_q[DESC_W_STREAM_LO]
  };
  assign out_addr = {desc_q[DESC_W_ADDR_HI][DESC_HI_OUT_LSB+:8], desc_q[DESC_W_OUT_LO][31:6], 6'd0};
  assign bmi_addr = {desc_q[DESC_W_ADDR_HI][DESC_HI_BMI_LSB+:8], desc_q[DESC_W_BMI_LO][31:6], 6'd0};
  assign bmo_addr = {desc_q[DESC_W_ADDR_HI][DESC_HI_BMO_LSB+:8], desc_q[DESC_W_BMO_LO][31:6], 6'd0};

  // check stage 1, field checks and window ends
  always @(posedge clk) begin
    if (state_q == FETCH_SUM) begin
      stream_end_s1 <= {1'b0, stream_addr} + {{(WINDOW_W - HW_SOFF_W) {1'b0}}, desc_q[DESC_W_STREAM_LEN]};
      out_end_s1 <= {1'b0, out_addr} + {{(WINDOW_W - HW_COUNT_W) {1'b0}}, desc_q[DESC_W_OUT_CAP]};
      bitmap_bytes_s1 <= desc_q[DESC_W_COUNT][HW_COUNT_W-1:3] +
                         {{(BITMAP_BYTES_W - 1) {1'b0}}, |desc_q[DESC_W_COUNT][2:0]};
      codec_bad_s1 <= (desc_codec != CODEC_NONE) && (desc_codec != CODEC_ZLIB);
      limit_bad_s1 <= (desc_codec == CODEC_ZLIB) &&
                      ((desc_q[DESC_W_CHUNK_LIMIT] == 32'd0) ||
                       (|desc_q[DESC_W_CHUNK_LIMIT][31:HW_CHUNK_LEN_W]));
      mode_bad_s1 <= (desc_mode > MODE_PRED_BITMAP) || ((FLT_ENABLE == 0) && (desc_mode != MODE_NONE));
      operator_bad_s1 <= desc_predicate && ((desc_op_a > OP_NE) || (desc_op_b > OP_NE));
      bmi_read_s1 <= (desc_mode == MODE_BITMAP) || (desc_mode == MODE_PRED_BITMAP);
      bmo_write_s1 <= (desc_mode == MODE_PRED_BITMAP) ||
                      ((desc_mode == MODE_PRED) && control_word[DESC_CTL_BMO_EN_BIT]);
    end
  end

  // check stage 2, bitmap window ends
  always @(posedge clk) begin
    if (state_q == FETCH_BITMAP) begin
      stream_past_s2 <= stream_end_s1[HW_ADDR_W] && (|stream_end_s1[HW_ADDR_W-1:0]);
      out_past_s2 <= out_end_s1[HW_ADDR_W] && (|out_end_s1[HW_ADDR_W-1:0]);
      bmi_end_s2 <= {1'b0, bmi_addr} + {{(WINDOW_W - BITMAP_BYTES_W) {1'b0}}, bitmap_bytes_s1};
      bmo_end_s2 <= {1'b0, bmo_addr} + {{(WINDOW_W - BITMAP_BYTES_W) {1'b0}}, bitmap_bytes_s1};
    end
  end

  // check stage 3, first failing check wins
  assign window_past_s2 = stream_past_s2 || out_past_s2 ||
                          (bmi_read_s1 && bmi_end_s2[HW_ADDR_W] && (|bmi_end_s2[HW_ADDR_W-1:0])) ||
                          (bmo_write_s1 && bmo_end_s2[HW_ADDR_W] && (|bmo_end_s2[HW_ADDR_W-1:0]));

  always @(posedge clk) begin
    if (state_q == FETCH_CODE) begin
      if (codec_bad_s1) begin
        code_s3 <= ERR_DESC_CODEC;
      end else if (limit_bad_s1) begin
        code_s3 <= ERR_DESC_CHUNK_LIMIT;
      end else if (mode_bad_s1) begin
        code_s3 <= ERR_DESC_MODE;
      end else if (operator_bad_s1) begin
        code_s3 <= ERR_DESC_OPERATOR;
      end else if (window_past_s2) begin
        code_s3 <= ERR_DESC_WINDOW;
      end else begin
        code_s3 <= ERR_NONE;
      end
    end
  end

  // abort marks on owned, unfetched ring slots
  assign pending_depth = regs_ring_tail - head_q;

  always @(*) begin
    for (i = 0; i < HW_RING_SLOTS; i = i + 1) begin
      unfetched[i] = ((i[HW_RING_W-1:0] - head_q) < pending_depth);
      mark_set[i] = regs_abort_valid && unfetched[i] && !marked_q[i] &&
                    (regs_abort_all || (regs_abort_index == i[HW_RING_W-1:0]));
      mark_clear[i] = fetch_alloc_valid && (head_q == i[HW_RING_W-1:0]);
    end
  end

  assign fetch_abort_marked = |mark_set;
  assign fetch_marked_any   = |marked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= {HW_RING_SLOTS{1'b0}};
    end else begin
      marked_q <= (marked_q | mark_set) & ~mark_clear;
    end
  end

  // handover to the job table
  assign fetch_alloc_valid = (state_q == FETCH_ALLOC);
  assign fetch_alloc_index = head_q;
  assign fetch_alloc_aborted = marked_q[head_q] || mark_set[head_q];
  assign fetch_alloc_code = code_s3;

  genvar word;
  generate
    for (word = 0; word < DESC_WORDS; word = word + 1) begin : g_desc
      assign fetch_alloc_desc[word*32+:32] = desc_q[word];
    end
  endgenerate

endmodule
