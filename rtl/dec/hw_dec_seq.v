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

  // run command fields, with the last group worked out on the way in
  localparam RUN_DOFF_LSB = 0;
  localparam RUN_SOFF_LSB = RUN_DOFF_LSB + HW_DOFF_W;
  localparam RUN_DELTA_LSB = RUN_SOFF_LSB + HW_SOFF_W;
  localparam RUN_FIRST_LSB = RUN_DELTA_LSB + HW_VALUE_W;
  localparam RUN_LAST_COUNT_LSB = RUN_FIRST_LSB + HW_VALUE_W;
  localparam RUN_LAST_GROUP_LSB = RUN_LAST_COUNT_LSB + HW_LANE_CNT_W;
  localparam RUN_READ_BIT = RUN_LAST_GROUP_LSB + RB_GROUP_W;
  localparam RUN_EOJ_BIT = RUN_READ_BIT + 1;
  localparam RUN_FIXED_BIT = RUN_EOJ_BIT + 1;
  localparam RUN_HALF_BIT = RUN_FIXED_BIT + 1;
  localparam RUN_TYPE_LSB = RUN_HALF_BIT + 1;
  localparam RUN_SLOT_LSB = RUN_TYPE_LSB + 2;
  localparam RUN_W = RUN_SLOT_LSB + HW_SLOT_W;
  localparam RUN_HELD_W = 2;

  // current run command, the head of the run slice
  wire cmd_valid_q;
  wire [RUN_W-1:0] cmd_token_q;
  wire [HW_SLOT_W-1:0] cmd_slot_q = cmd_token_q[RUN_SLOT_LSB+:HW_SLOT_W];
  wire [1:0] cmd_type_q = cmd_token_q[RUN_TYPE_LSB+:2];
  wire cmd_half_q = cmd_token_q[RUN_HALF_BIT];
  wire cmd_fixed_q = cmd_token_q[RUN_FIXED_BIT];
  wire cmd_eoj_q = cmd_token_q[RUN_EOJ_BIT];
  wire cmd_read_q = cmd_token_q[RUN_READ_BIT];
  wire [RB_GROUP_W-1:0] cmd_last_group_q = cmd_token_q[RUN_LAST_GROUP_LSB+:RB_GROUP_W];
  wire [HW_LANE_CNT_W-1:0] cmd_last_count_q = cmd_token_q[RUN_LAST_COUNT_LSB+:HW_LANE_CNT_W];
  wire [HW_VALUE_W-1:0] cmd_first_q = cmd_token_q[RUN_FIRST_LSB+:HW_VALUE_W];
  wire [HW_VALUE_W-1:0] cmd_delta_q = cmd_token_q[RUN_DELTA_LSB+:HW_VALUE_W];
  wire [HW_SOFF_W-1:0] cmd_soff_q = cmd_token_q[RUN_SOFF_LSB+:HW_SOFF_W];
  wire [HW_DOFF_W-1:0] cmd_doff_q = cmd_token_q[RUN_DOFF_LSB+:HW_DOFF_W];
  reg [RB_GROUP_W-1:0] cmd_group_q;

  // buffer read, sent one cycle after the issue
  reg rd_en_s1;
  reg rd_half_s1;
  reg [RB_GROUP_W-1:0] rd_group_s1;
  reg release_s1;

  // values issued and commands held per slot
  reg [HW_COUNT_W-1:0] row_q[0:HW_SLOTS-1];
  reg [RUN_HELD_W-1:0] run_held_q[0:HW_SLOTS-1];

  // the top bit is always clear because a run holds at most 512 values
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_RUN_LEN_W-1:0] rc_len_minus_one;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rc_live;
  wire rc_read;
  wire [RB_GROUP_W-1:0] rc_last_group;
  wire [HW_LANE_CNT_W-1:0] rc_last_count;
  wire [RUN_W-1:0] rc_token;
  wire cmd_abort;
  wire cmd_last;
  wire cmd_done;
  wire [HW_LANE_CNT_W-1:0] issue_count;
  wire [HW_COUNT_W-1:0] issue_row;
  wire [ROW_END_W-1:0] issue_row_end;

  // a command of a killed slot is not taken in
  assign rc_live = rc_valid && !job_kill[rc_slot];
  assign rc_len_minus_one = rc_len - 1'b1;
  assign rc_read = !rc_eoj && (rc_type != RUN_SHORT_REPEAT) && !((rc_type == RUN_DELTA) && rc_fixed);
  assign rc_last_group = rc_eoj ? {RB_GROUP_W{1'b0}} : rc_len_minus_one[GROUP_LANES_W+:RB_GROUP_W];
  assign rc_last_count = rc_eoj ? {HW_LANE_CNT_W{1'b0}} :
      {1'b0, rc_len_minus_one[GROUP_LANES_W-1:0]} + 1'b1;
  assign rc_token = {
    rc_slot,
    rc_type,
    rc_half,
    rc_fixed,
    rc_eoj,
    rc_read,
    rc_last_group,
    rc_last_count,
    rc_first,
    rc_delta,
    rc_soff,
    rc_doff
  };

  hw_skid #(
      .WIDTH(RUN_W)
  ) u_run_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rc_live),
      .in_ready (rc_ready),
      .in_data  (rc_token),
      .out_valid(cmd_valid_q),
      .out_ready(cmd_done),
      .out_data (cmd_token_q)
  );

  // group issue, a killed command leaves the slice at once
  assign cmd_abort = cmd_valid_q && job_kill[cmd_slot_q];
  assign issue = cmd_valid_q && credit_ok && !job_kill[cmd_slot_q];
  assign issue_slot = cmd_slot_q;
  assign cmd_last = (cmd_group_q == cmd_last_group_q);
  assign cmd_done = cmd_abort || (issue && cmd_last);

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
      cmd_group_q <= {RB_GROUP_W{1'b0}};
    end else if (cmd_done) begin
      cmd_group_q <= {RB_GROUP_W{1'b0}};
    end else if (issue) begin
      cmd_group_q <= cmd_group_q + 1'b1;
    end
  end

  // rows issued and commands held per slot
  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q[s] <= {HW_COUNT_W{1'b0}};
        end else if (job_kill[s]) begin
          row_q[s] <= {HW_COUNT_W{1'b0}};
        end else if (issue && (cmd_slot_q == s)) begin
          row_q[s] <= cmd_eoj_q ? {HW_COUNT_W{1'b0}} : issue_row_end[HW_COUNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_held_q[s] <= {RUN_HELD_W{1'b0}};
        end else begin
          run_held_q[s] <= run_held_q[s] +
              {{(RUN_HELD_W - 1) {1'b0}}, rc_live && rc_ready && (rc_slot == s)} -
              {{(RUN_HELD_W - 1) {1'b0}}, cmd_done && (cmd_slot_q == s)};
        end
      end

      assign seq_busy[s] = (run_held_q[s] != {RUN_HELD_W{1'b0}}) ||
          (op_valid_s1 && (op_slot_s1 == s)) || (op_valid_s2 && (op_slot_s2 == s)) ||
          (row_q[s] != {HW_COUNT_W{1'b0}});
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
