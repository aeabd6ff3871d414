module hw_dec_seq (
    clk,
    rst_n,
    rc_valid,
    rc_ready,
    rc_slot,
    rc_type,
    rc_len,
    rc_half,
    rc_first,
    rc_delta,
    rc_fixed,
    rc_eoj,
    rc_soff,
    rc_doff,
    credit_ok,
    job_kill,
    rb_rd_en,
    rb_rd_half,
    rb_rd_group,
    rb_release,
    rb_release_half,
    issue,
    issue_slot,
    op_valid_s2,
    op_slot_s2,
    op_eoj_s2,
    op_repeat_s2,
    op_delta_s2,
    op_patched_s2,
    op_fixed_s2,
    op_first_group_s2,
    op_count_s2,
    op_row_s2,
    op_row_end_s2,
    op_value_s2,
    op_step_s2,
    op_soff_s2,
    op_doff_s2,
    seq_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP_LANES_W = 4;
  localparam ROW_END_W = HW_COUNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rc_valid;
  output wire rc_ready;
  input wire [HW_SLOT_W-1:0] rc_slot;
  input wire [1:0] rc_type;
  input wire [HW_RUN_LEN_W-1:0] rc_len;
  input wire rc_half;
  input wire [HW_VALUE_W-1:0] rc_first;
  input wire [HW_VALUE_W-1:0] rc_delta;
  input wire rc_fixed;
  input wire rc_eoj;
  input wire [HW_SOFF_W-1:0] rc_soff;
  input wire [HW_DOFF_W-1:0] rc_doff;
  input wire credit_ok;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire rb_rd_en;
  output wire rb_rd_half;
  output wire [RB_GROUP_W-1:0] rb_rd_group;
  output wire rb_release;
  output wire rb_release_half;
  output wire issue;
  output wire [HW_SLOT_W-1:0] issue_slot;
  output reg op_valid_s2;
  output reg [HW_SLOT_W-1:0] op_slot_s2;
  output reg op_eoj_s2;
  output reg op_repeat_s2;
  output reg op_delta_s2;
  output reg op_patched_s2;
  output reg op_fixed_s2;
  output reg op_first_group_s2;
  output reg [HW_LANE_CNT_W-1:0] op_count_s2;
  output reg [HW_COUNT_W-1:0] op_row_s2;
  output reg [ROW_END_W-1:0] op_row_end_s2;
  output reg [HW_VALUE_W-1:0] op_value_s2;
  output reg [HW_VALUE_W-1:0] op_step_s2;
  output reg [HW_SOFF_W-1:0] op_soff_s2;
  output reg [HW_DOFF_W-1:0] op_doff_s2;
  output wire [HW_SLOTS-1:0] seq_busy;

  // issued group while its buffer read is sent
  reg op_valid_s1;
  reg [HW_SLOT_W-1:0] op_slot_s1;
  reg op_eoj_s1;
  reg op_repeat_s1;
  reg op_delta_s1;
  reg op_patched_s1;
  reg op_fixed_s1;
  reg op_first_group_s1;
  reg [HW_LANE_CNT_W-1:0] op_count_s1;
  reg [HW_COUNT_W-1:0] op_row_s1;
  reg [ROW_END_W-1:0] op_row_end_s1;
  reg [HW_VALUE_W-1:0] op_value_s1;
  reg [HW_VALUE_W-1:0] op_step_s1;
  reg [HW_SOFF_W-1:0] op_soff_s1;
  reg [HW_DOFF_W-1:0] op_doff_s1;

  // current run command
  reg cmd_valid_q;
  reg [HW_SLOT_W-1:0] cmd_slot_q;
  reg [1:0] cmd_type_q;
  reg cmd_half_q;
  reg cmd_fixed_q;
  reg cmd_eoj_q;
  reg cmd_read_q;
  reg [RB_GROUP_W-1:0] cmd_group_q;
  reg [RB_GROUP_W-1:0] cmd_last_group_q;
  reg [HW_LANE_CNT_W-1:0] cmd_last_count_q;
  reg [HW_VALUE_W-1:0] cmd_first_q;
  reg [HW_VALUE_W-1:0] cmd_delta_q;
  reg [HW_SOFF_W-1:0] cmd_soff_q;
  reg [HW_DOFF_W-1:0] cmd_doff_q;

  // buffer read, sent one cycle after the issue
  reg rd_en_s1;
  reg rd_half_s1;
  reg [RB_GROUP_W-1:0] rd_group_s1;
  reg release_s1;

  // values issued per slot
  reg [HW_COUNT_W-1:0] row_q[0:HW_SLOTS-1];

  // the top bit is always clear because a run holds at most 512 values
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_RUN_LEN_W-1:0] rc_len_minus_one;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cmd_abort;
  wire cmd_last;
  wire cmd_done;
  wire cmd_load;
  wire [HW_LANE_CNT_W-1:0] issue_count;
  wire [HW_COUNT_W-1:0] issue_row;
  wire [ROW_END_W-1:0] issue_row_end;

  assign rc_len_minus_one = rc_len - 1'b1;

  // group issue
  assign cmd_abort = cmd_valid_q && job_kill[cmd_slot_q];
  assign issue = cmd_valid_q && credit_ok && !job_kill[cmd_slot_q];
  assign issue_slot = cmd_slot_q;
  assign cmd_last = (cmd_group_q == cmd_last_group_q);
  assign cmd_done = cmd_abort || (issue && cmd_last);
  assign rc_ready = !cmd_valid_q || cmd_done;
  assign cmd_load = rc_valid && rc_ready && !job_kill[rc_slot];

  assign rb_rd_en = rd_en_s1;
  assign rb_rd_half = rd_half_s1;
  assign rb_rd_group = rd_group_s1;
  assign rb_release = release_s1;
  assign rb_release_half = rd_half_s1;

  assign issue_count = cmd_last ? cmd_last_count_q : HW_LANES[HW_LANE_CNT_W-1:0];
  assign issue_row = row_q[cmd_slot_q];
  assign issue_row_end = {1'b0, issue_row} + {{(ROW_END_W - HW_LANE_CNT_W) {1'b0}}, issue_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_slot_q <= {HW_SLOT_W{1'b0}};
      cmd_type_q <= RUN_SHORT_REPEAT;
      cmd_half_q <= 1'b0;
      cmd_fixed_q <= 1'b0;
      cmd_eoj_q <= 1'b0;
      cmd_read_q <= 1'b0;
      cmd_group_q <= {RB_GROUP_W{1'b0}};
      cmd_last_group_q <= {RB_GROUP_W{1'b0}};
      cmd_last_count_q <= {HW_LANE_CNT_W{1'b0}};
    end else if (cmd_load) begin
      cmd_valid_q <= 1'b1;
      cmd_slot_q <= rc_slot;
      cmd_type_q <= rc_type;
      cmd_half_q <= rc_half;
      cmd_fixed_q <= rc_fixed;
      cmd_eoj_q <= rc_eoj;
      cmd_read_q <= !rc_eoj && (rc_type != RUN_SHORT_REPEAT) && !((rc_type == RUN_DELTA) && rc_fixed);
      cmd_group_q <= {RB_GROUP_W{1'b0}};
      if (rc_eoj) begin
        cmd_last_group_q <= {RB_GROUP_W{1'b0}};
        cmd_last_count_q <= {HW_LANE_CNT_W{1'b0}};
      end else begin
        cmd_last_group_q <= rc_len_minus_one[GROUP_LANES_W+:RB_GROUP_W];
        cmd_last_count_q <= {1'b0, rc_len_minus_one[GROUP_LANES_W-1:0]} + 1'b1;
      end
    end else if (cmd_done) begin
      cmd_valid_q <= 1'b0;
    end else if (issue) begin
      cmd_group_q <= cmd_group_q + 1'b1;
    end
  end

  // command payload
  always @(posedge clk) begin
    if (cmd_load) begin
      cmd_first_q <= rc_first;
      cmd_delta_q <= rc_delta;
      cmd_soff_q  <= rc_soff;
      cmd_doff_q  <= rc_doff;
    end
  end

  // row counters
  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_row
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q[s] <= {HW_COUNT_W{1'b0}};
        end else if (job_kill[s]) begin
          row_q[s] <= {HW_COUNT_W{1'b0}};
        end else if (issue && (cmd_slot_q == s)) begin
          row_q[s] <= cmd_eoj_q ? {HW_COUNT_W{1'b0}} : issue_row_end[HW_COUNT_W-1:0];
        end
      end

      assign seq_busy[s] = (cmd_valid_q && (cmd_slot_q == s)) || (op_valid_s1 && (op_slot_s1 == s)) ||
          (op_valid_s2 && (op_slot_s2 == s)) || (row_q[s] != {HW_COUNT_W{1'b0}});
    end
  endgenerate

  // the half goes back with the read of its last group, so the parser can refill it soon after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_s1 <= 1'b0;
      rd_half_s1 <= 1'b0;
      rd_group_s1 <= {RB_GROUP_W{1'b0}};
      release_s1 <= 1'b0;
    end else begin
      rd_en_s1   <= issue && cmd_read_q;
      release_s1 <= issue && cmd_read_q && cmd_last;
      if (issue) begin
        rd_half_s1  <= cmd_half_q;
        rd_group_s1 <= cmd_group_q;
      end
    end
  end

  // issued group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_slot_s1  <= {HW_SLOT_W{1'b0}};
    end else begin
      op_valid_s1 <= issue;
      if (issue) begin
        op_slot_s1 <= cmd_slot_q;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      op_eoj_s1 <= cmd_eoj_q;
      op_repeat_s1 <= !cmd_eoj_q && (cmd_type_q == RUN_SHORT_REPEAT);
      op_delta_s1 <= !cmd_eoj_q && (cmd_type_q == RUN_DELTA);
      op_patched_s1 <= !cmd_eoj_q && (cmd_type_q == RUN_PATCHED);
      op_fixed_s1 <= cmd_fixed_q;
      op_first_group_s1 <= (cmd_group_q == {RB_GROUP_W{1'b0}});
      op_count_s1 <= issue_count;
      op_row_s1 <= issue_row;
      op_row_end_s1 <= issue_row_end;
      op_value_s1 <= cmd_first_q;
      op_step_s1 <= cmd_delta_q;
      op_soff_s1 <= cmd_soff_q;
      op_doff_s1 <= cmd_doff_q;
    end
  end

  // issued group with the buffer data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
      op_slot_s2  <= {HW_SLOT_W{1'b0}};
    end else begin
      op_valid_s2 <= op_valid_s1;
      if (op_valid_s1) begin
        op_slot_s2 <= op_slot_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (op_valid_s1) begin
      op_eoj_s2 <= op_eoj_s1;
      op_repeat_s2 <= op_repeat_s1;
      op_delta_s2 <= op_delta_s1;
      op_patched_s2 <= op_patched_s1;
      op_fixed_s2 <= op_fixed_s1;
      op_first_group_s2 <= op_first_group_s1;
      op_count_s2 <= op_count_s1;
      op_row_s2 <= op_row_s1;
      op_row_end_s2 <= op_row_end_s1;
      op_value_s2 <= op_value_s1;
      op_step_s2 <= op_step_s1;
      op_soff_s2 <= op_soff_s1;
      op_doff_s2 <= op_doff_s1;
    end
  end

endmodule
