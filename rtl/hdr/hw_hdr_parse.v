module hw_hdr_parse (
    clk,
    rst_n,
    win_data,
    win_count,
    win_slot,
    win_head_doff,
    win_head_soff,
    win_soff_ok,
    win_eoj,
    win_eoj_slot,
    win_eoj_soff,
    win_eoj_doff,
    win_consume,
    win_eoj_pop,
    job_signed,
    job_kill,
    cmd_ready,
    cmd_push,
    cmd_data,
    alloc_ok,
    alloc_half,
    alloc_take,
    step_valid,
    step_slot,
    step_half,
    step_code,
    step_index,
    step_unzigzag,
    step_negate,
    step_last,
    list_valid,
    list_first,
    list_last,
    list_lanes,
    list_code,
    list_patch_width,
    list_width,
    list_len,
    list_soff,
    list_doff,
    patch_idle,
    patch_fail,
    patch_fail_slot,
    patch_fail_code,
    patch_fail_soff,
    patch_fail_doff,
    parse_held,
    parse_slot,
    err_valid,
    err_slot,
    err_code,
    err_soff,
    err_doff
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CMD_W = 4 + HW_SLOT_W + 2 + HW_RUN_LEN_W + 2 * HW_VALUE_W + HW_SOFF_W + HW_DOFF_W;
  localparam PARSE_BYTES = 12;
  localparam WIN_COUNT_W = 8;
  localparam STEP_BYTES_W = 7;
  localparam STEPS_W = 7;
  localparam WIDTH_W = 7;
  localparam LIST_STEP_W = 2;
  localparam BASE_BYTES_MAX = 8;
  localparam PB_HEAD_BYTES = 4;

  localparam [2:0] ST_HEADER = 3'd0;
  localparam [2:0] ST_VARINT = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PATCH = 3'd3;
  localparam [2:0] ST_ERROR = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [PARSE_BYTES*8-1:0] win_data;
  input wire [WIN_COUNT_W-1:0] win_count;
  input wire [HW_SLOT_W-1:0] win_slot;
  input wire [HW_DOFF_W-1:0] win_head_doff;
  input wire [HW_SOFF_W-1:0] win_head_soff;
  input wire win_soff_ok;
  input wire win_eoj;
  input wire [HW_SLOT_W-1:0] win_eoj_slot;
  input wire [HW_SOFF_W-1:0] win_eoj_soff;
  input wire [HW_DOFF_W-1:0] win_eoj_doff;
  output reg [6:0] win_consume;
  output reg win_eoj_pop;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire cmd_ready;
  output reg cmd_push;
  output wire [CMD_W-1:0] cmd_data;
  input wire alloc_ok;
  input wire alloc_half;
  output reg alloc_take;
  output reg step_valid;
  output wire [HW_SLOT_W-1:0] step_slot;
  output wire step_half;
  output wire [4:0] step_code;
  output wire [HW_RUN_LEN_W-1:0] step_index;
  output wire step_unzigzag;
  output wire step_negate;
  output wire step_last;
  output reg list_valid;
  output wire list_first;
  output wire list_last;
  output wire [HW_LANE_CNT_W-1:0] list_lanes;
  output wire [4:0] list_code;
  output wire [WIDTH_W-1:0] list_patch_width;
  output wire [WIDTH_W-1:0] list_width;
  output wire [HW_RUN_LEN_W-1:0] list_len;
  output wire [HW_SOFF_W-1:0] list_soff;
  output wire [HW_DOFF_W-1:0] list_doff;
  input wire patch_idle;
  input wire patch_fail;
  input wire [HW_SLOT_W-1:0] patch_fail_slot;
  input wire [7:0] patch_fail_code;
  input wire [HW_SOFF_W-1:0] patch_fail_soff;
  input wire [HW_DOFF_W-1:0] patch_fail_doff;
  output wire parse_held;
  output wire [HW_SLOT_W-1:0] parse_slot;
  output wire err_valid;
  output wire [HW_SLOT_W-1:0] err_slot;
  output wire [7:0] err_code;
  output wire [HW_SOFF_W-1:0] err_soff;
  output wire [HW_DOFF_W-1:0] err_doff;

  reg [2:0] state_q;
  reg [HW_SLOT_W-1:0] run_slot_q;
  reg [HW_SOFF_W-1:0] run_soff_q;
  reg [HW_DOFF_W-1:0] run_doff_q;
  reg run_half_q;
  reg run_started_q;
  reg [1:0] run_type_q;
  reg [HW_VALUE_W-1:0] run_slope_q;
  reg run_buffer_q;
  reg [4:0] run_code_q;
  reg run_unzigzag_q;
  reg run_negate_q;
  reg [HW_RUN_LEN_W-1:0] run_len_q;
  reg [HW_RUN_LEN_W-1:0] run_index_q;
  reg [4:0] run_lanes_q;
  reg [STEPS_W-1:0] run_steps_q;
  reg [STEP_BYTES_W-1:0] run_step_bytes_q;
  reg [STEP_BYTES_W-1:0] run_last_bytes_q;
  reg [HW_VALUE_W-1:0] run_first_q;
  reg run_sign_q;
  reg [WIDTH_W-1:0] run_width_q;
  reg [WIDTH_W-1:0] run_patch_width_q;
  reg [4:0] run_entry_code_q;
  reg [WIDTH_W-1:0] run_entry_width_q;
  reg [4:0] run_entries_q;
  reg [LIST_STEP_W-1:0] list_step_q;
  reg err_valid_q;
  reg [HW_SLOT_W-1:0] err_slot_q;
  reg [7:0] err_code_q;
  reg [HW_SOFF_W-1:0] err_soff_q;
  reg [HW_DOFF_W-1:0] err_doff_q;

  // header decode
  wire signed_job = job_signed[win_slot];
  wire window_killed = job_kill[win_slot];
  wire [1:0] head_type;
  wire [4:0] head_code;
  wire [HW_RUN_LEN_W-1:0] head_len;
  wire head_delta;
  wire [WIDTH_W-1:0] head_width;
  wire [4:0] head_lanes;
  wire [STEPS_W-1:0] head_steps;
  wire [STEP_BYTES_W-1:0] head_step_bytes;
  wire [STEP_BYTES_W-1:0] head_last_bytes;
  wire head_buffer;
  wire [WIN_COUNT_W-1:0] repeat_need;
  wire [HW_RUN_LEN_W-1:0] repeat_len;
  wire [HW_VALUE_W-1:0] repeat_value;
  wire [WIN_COUNT_W-1:0] pb_need;
  wire pb_width_bad;
  wire [WIDTH_W-1:0] pb_patch_width;
  wire [4:0] pb_entry_code;
  wire [WIDTH_W-1:0] pb_entry_width;
  wire [4:0] pb_entries;
  wire pb_sign;
  wire [HW_VALUE_W-1:0] pb_magnitude;
  wire base_found;
  wire base_long;
  wire [3:0] base_len;
  wire [HW_VALUE_W-1:0] base_value;
  wire slope_found;
  wire slope_long;
  wire [3:0] slope_len;
  wire slope_negate;
  wire [HW_VALUE_W-1:0] slope_value;

  hw_hdr_head u_head (
      .head_bytes     (win_data),
      .head_avail     (win_count),
      .head_signed    (signed_job),
      .head_type      (head_type),
      .head_code      (head_code),
      .head_len       (head_len),
      .head_delta     (head_delta),
      .head_width     (head_width),
      .head_lanes     (head_lanes),
      .head_steps     (head_steps),
      .head_step_bytes(head_step_bytes),
      .head_last_bytes(head_last_bytes),
      .head_buffer    (head_buffer),
      .repeat_need    (repeat_need),
      .repeat_len     (repeat_len),
      .repeat_value   (repeat_value),
      .pb_need        (pb_need),
      .pb_width_bad   (pb_width_bad),
      .pb_patch_width (pb_patch_width),
      .pb_entry_code  (pb_entry_code),
      .pb_entry_width (pb_entry_width),
      .pb_entries     (pb_entries),
      .pb_sign        (pb_sign),
      .pb_magnitude   (pb_magnitude),
      .base_found     (base_found),
      .base_long      (base_long),
      .base_len       (base_len),
      .base_value     (base_value),
      .slope_found    (slope_found),
      .slope_long     (slope_long),
      .slope_len      (slope_len),
      .slope_negate   (slope_negate),
      .slope_value    (slope_value)
  );

  wire data_last = run_steps_q == {{(STEPS_W - 1) {1'b0}}, 1'b1};
  wire [STEP_BYTES_W-1:0] data_need = data_last ? run_last_bytes_q : run_step_bytes_q;
  wire run_patched = run_type_q == RUN_PATCHED;
  wire [HW_VALUE_W-1:0] run_base = run_sign_q ? {HW_VALUE_W{1'b0}} - run_first_q : run_first_q;

  // patch list geometry, one cycle behind the header registers
  // 16 entries per step up to 40 bits and 8 above, so a step never needs more than 80 bytes
  reg [HW_LANE_CNT_W-1:0] list_full_lanes_q;
  reg [HW_LANE_CNT_W-1:0] list_tail_lanes_q;
  reg [LIST_STEP_W-1:0] list_last_step_q;
  reg [STEP_BYTES_W-1:0] list_step_bytes_q;
  reg [STEP_BYTES_W-1:0] list_tail_bytes_q;

  wire list_wide = run_entry_code_q > 5'd28;
  wire list_empty = run_entries_q == 5'd0;
  wire [HW_LANE_CNT_W-1:0] list_full_lanes = list_wide ? 5'd8 : 5'd16;
  wire [3:0] list_rem = list_wide ? {1'b0, run_entries_q[2:0]} : run_entries_q[3:0];
  wire [HW_LANE_CNT_W-1:0] list_tail_lanes = list_empty ? 5'd0 :
      (list_rem == 4'd0) ? list_full_lanes : {1'b0, list_rem};
  wire [LIST_STEP_W-1:0] list_last_step = list_empty ? 2'd0 :
      list_wide ? run_entries_q[4:3] - {1'b0, run_entries_q[2:0] == 3'd0} :
      {1'b0, run_entries_q[4] && (run_entries_q[3:0] != 4'd0)};
  wire [9:0] list_tail_bits = {5'd0, list_tail_lanes} * {3'd0, run_entry_width_q};
  wire [STEP_BYTES_W-1:0] list_tail_bytes = list_tail_bits[9:3] + {6'd0, |list_tail_bits[2:0]};
  wire [STEP_BYTES_W-1:0] list_step_bytes = list_wide ? run_entry_width_q :
      {run_entry_width_q[5:0], 1'b0};

  always @(posedge clk) begin
    list_full_lanes_q <= list_full_lanes;
    list_tail_lanes_q <= list_tail_lanes;
    list_last_step_q  <= list_last_step;
    list_step_bytes_q <= list_step_bytes;
    list_tail_bytes_q <= list_tail_bytes;
  end

  wire list_final = list_step_q == list_last_step_q;
  wire [STEP_BYTES_W-1:0] list_need = list_final ? list_tail_bytes_q : list_step_bytes_q;

  // command fields
  reg cmd_uses_half;
  reg [HW_SLOT_W-1:0] cmd_slot;
  reg [1:0] cmd_type;
  reg [HW_RUN_LEN_W-1:0] cmd_len;
  reg cmd_half;
  reg [HW_VALUE_W-1:0] cmd_first;
  reg [HW_VALUE_W-1:0] cmd_delta;
  reg cmd_fixed;
  reg cmd_eoj;
  reg [HW_SOFF_W-1:0] cmd_soff;
  reg [HW_DOFF_W-1:0] cmd_doff;

  assign cmd_data = {
    cmd_uses_half,
    cmd_slot,
    cmd_type,
    cmd_len,
    cmd_half,
    cmd_first,
    cmd_delta,
    cmd_fixed,
    cmd_eoj,
    cmd_soff,
    cmd_doff
  };

  // next action
  reg [2:0] state_d;
  reg head_take;
  reg list_take;
  reg varint_take;
  reg step_take;
  reg fail;
  reg fail_here;
  reg [7:0] fail_code;

  always @(*) begin
    state_d = state_q;
    win_consume = 7'd0;
    win_eoj_pop = 1'b0;
    cmd_push = 1'b0;
    alloc_take = 1'b0;
    step_valid = 1'b0;
    list_valid = 1'b0;
    head_take = 1'b0;
    list_take = 1'b0;
    varint_take = 1'b0;
    step_take = 1'b0;
    fail = 1'b0;
    fail_here = 1'b0;
    fail_code = ERR_HDR_TRUNCATED;
    cmd_uses_half = 1'b0;
    cmd_slot = win_slot;
    cmd_type = head_type;
    cmd_len = head_len;
    cmd_half = alloc_half;
    cmd_first = {HW_VALUE_W{1'b0}};
    cmd_delta = {HW_VALUE_W{1'b0}};
    cmd_fixed = 1'b0;
    cmd_eoj = 1'b0;
    cmd_soff = win_head_soff;
    cmd_doff = win_head_doff;

    case (state_q)
      ST_HEADER: begin
        if (win_count == 8'd0) begin
          // the job ends only after its last patch list is checked
          if (win_eoj && cmd_ready && patch_idle) begin
            cmd_push = 1'b1;
            cmd_eoj = 1'b1;
            cmd_slot = win_eoj_slot;
            cmd_soff = win_eoj_soff;
            cmd_doff = win_eoj_doff;
            win_eoj_pop = 1'b1;
          end
        end else if (win_soff_ok && !window_killed) begin
          case (head_type)
            RUN_SHORT_REPEAT: begin
              cmd_len   = repeat_len;
              cmd_first = repeat_value;
              if (win_count >= repeat_need) begin
                if (cmd_ready) begin
                  cmd_push = 1'b1;
                  win_consume = repeat_need[6:0];
                end
              end else if (win_eoj) begin
                fail = 1'b1;
                fail_here = 1'b1;
              end
            end
            RUN_DIRECT: begin
              if (win_count >= 8'd2) begin
                head_take = 1'b1;
                win_consume = 7'd2;
                state_d = ST_DATA;
              end else if (win_eoj) begin
                fail = 1'b1;
                fail_here = 1'b1;
              end
            end
            RUN_PATCHED: begin
              if ((win_count >= 8'd4) && pb_width_bad) begin
                fail = 1'b1;
                fail_here = 1'b1;
                fail_code = ERR_HDR_PB_WIDTH;
              end else if (win_count >= pb_need) begin
                head_take = 1'b1;
                win_consume = pb_need[6:0];
                state_d = ST_DATA;
              end else if (win_eoj) begin
                fail = 1'b1;
                fail_here = 1'b1;
              end
            end
            default: begin
              if (win_count >= 8'd2 && base_found) begin
                head_take = 1'b1;
                win_consume = {3'd0, base_len} + 7'd2;
                state_d = ST_VARINT;
              end else if (base_long) begin
                fail = 1'b1;
                fail_here = 1'b1;
                fail_code = ERR_HDR_VARINT;
              end else if (win_eoj) begin
                fail = 1'b1;
                fail_here = 1'b1;
              end
            end
          endcase
        end
      end
      ST_VARINT: begin
        cmd_slot  = run_slot_q;
        cmd_type  = RUN_DELTA;
        cmd_len   = run_len_q;
        cmd_first = run_first_q;
        cmd_delta = slope_value;
        cmd_fixed = 1'b1;
        cmd_soff  = run_soff_q;
        cmd_doff  = run_doff_q;
        if (!window_killed) begin
          if (slope_found) begin
            if (run_buffer_q || cmd_ready) begin
              cmd_push = !run_buffer_q;
              varint_take = 1'b1;
              win_consume = {3'd0, slope_len};
              state_d = run_buffer_q ? ST_DATA : ST_HEADER;
            end
          end else if (slope_long) begin
            fail = 1'b1;
            fail_code = ERR_HDR_VARINT;
          end else if (win_eoj) begin
            fail = 1'b1;
          end
        end
      end
      ST_DATA: begin
        cmd_uses_half = 1'b1;
        cmd_slot = run_slot_q;
        cmd_type = run_type_q;
        cmd_len = run_len_q;
        cmd_first = run_base;
        cmd_delta = run_slope_q;
        cmd_soff = run_soff_q;
        cmd_doff = run_doff_q;
        if (!window_killed) begin
          // the command and the buffer half are taken with the first group, so that the
          // next header can be parsed while hw_dec still holds both halves
          if (win_count >= {1'b0, data_need}) begin
            if (run_started_q || (cmd_ready && alloc_ok)) begin
              cmd_push = !run_started_q;
              alloc_take = !run_started_q;
              step_valid = 1'b1;
              step_take = 1'b1;
              win_consume = data_need;
              if (data_last) begin
                state_d = run_patched ? ST_PATCH : ST_HEADER;
              end
            end
          end else if (win_eoj) begin
            fail = 1'b1;
          end
        end
      end
      ST_PATCH: begin
        if (!window_killed) begin
          if (win_count >= {1'b0, list_need}) begin
            list_valid  = 1'b1;
            list_take   = 1'b1;
            win_consume = list_need;
            if (list_final) begin
              state_d = ST_HEADER;
            end
          end else if (win_eoj) begin
            fail = 1'b1;
          end
        end
      end
      default: begin
        state_d = ST_ERROR;
      end
    endcase

    // a fault waits for the patch lists in flight, which belong to earlier runs and win
    if (fail) begin
      state_d = patch_idle ? ST_ERROR : state_q;
    end
  end

  wire fail_now = fail && patch_idle;

  // run state
  wire parse_killed = (state_q == ST_ERROR) ? job_kill[err_slot_q] :
      (state_q != ST_HEADER) && job_kill[run_slot_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEADER;
      run_slot_q <= {HW_SLOT_W{1'b0}};
      run_started_q <= 1'b0;
    end else if (parse_killed) begin
      state_q <= ST_HEADER;
    end else if (patch_fail) begin
      state_q <= ST_ERROR;
    end else begin
      state_q <= state_d;
      if (head_take) begin
        run_slot_q <= win_slot;
        run_started_q <= 1'b0;
      end else if (alloc_take) begin
        run_started_q <= 1'b1;
      end
    end
  end

  // The first value and its sign are reset: the command mux combines each bit of the first
  // value with its own inverse, which a gate-level simulation from x cannot resolve.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_first_q <= {HW_VALUE_W{1'b0}};
      run_sign_q  <= 1'b0;
    end else if (head_take) begin
      run_first_q <= (head_type == RUN_PATCHED) ? pb_magnitude : base_value;
      run_sign_q  <= (head_type == RUN_PATCHED) && pb_sign;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      run_soff_q <= win_head_soff;
      run_doff_q <= win_head_doff;
      run_type_q <= head_type;
      run_buffer_q <= head_buffer;
      run_code_q <= head_code;
      run_unzigzag_q <= signed_job && (head_type == RUN_DIRECT);
      run_negate_q <= 1'b0;
      run_len_q <= head_len;
      run_index_q <= head_delta ? 10'd2 : 10'd0;
      run_lanes_q <= head_lanes;
      run_steps_q <= head_steps;
      run_step_bytes_q <= head_step_bytes;
      run_last_bytes_q <= head_last_bytes;
      run_width_q <= head_width;
      run_patch_width_q <= pb_patch_width;
      run_entry_code_q <= pb_entry_code;
      run_entry_width_q <= pb_entry_width;
      run_entries_q <= (head_type == RUN_PATCHED) ? pb_entries : 5'd0;
      list_step_q <= {LIST_STEP_W{1'b0}};
    end
    if (list_take) begin
      list_step_q <= list_step_q + {{(LIST_STEP_W - 1) {1'b0}}, 1'b1};
    end
    if (varint_take) begin
      run_negate_q <= slope_negate;
      run_slope_q  <= slope_value;
    end
    if (alloc_take) begin
      run_half_q <= alloc_half;
    end
    if (step_take) begin
      run_index_q <= run_index_q + {5'd0, run_lanes_q};
      run_steps_q <= run_steps_q - {{(STEPS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // error report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_slot_q  <= {HW_SLOT_W{1'b0}};
    end else begin
      err_valid_q <= fail_now || patch_fail;
      if (patch_fail) begin
        err_slot_q <= patch_fail_slot;
      end else if (fail_now) begin
        err_slot_q <= fail_here ? win_slot : run_slot_q;
      end
    end
  end

  always @(posedge clk) begin
    if (patch_fail) begin
      err_code_q <= patch_fail_code;
      err_soff_q <= patch_fail_soff;
      err_doff_q <= patch_fail_doff;
    end else if (fail_now) begin
      err_code_q <= fail_code;
      err_soff_q <= fail_here ? win_head_soff : run_soff_q;
      err_doff_q <= fail_here ? win_head_doff : run_doff_q;
    end
  end

  assign step_slot = run_slot_q;
  assign step_half = run_started_q ? run_half_q : alloc_half;
  assign step_code = run_code_q;
  assign step_index = run_index_q;
  assign step_unzigzag = run_unzigzag_q;
  assign step_negate = run_negate_q;
  assign step_last = data_last && !run_patched;
  assign list_first = list_step_q == {LIST_STEP_W{1'b0}};
  assign list_last = list_final;
  assign list_lanes = list_final ? list_tail_lanes_q : list_full_lanes_q;
  assign list_code = run_entry_code_q;
  assign list_patch_width = run_patch_width_q;
  assign list_width = run_width_q;
  assign list_len = run_len_q;
  assign list_soff = run_soff_q;
  assign list_doff = run_doff_q;
  assign parse_held = state_q != ST_HEADER;
  assign parse_slot = (state_q == ST_ERROR) ? err_slot_q : run_slot_q;
  assign err_valid = err_valid_q;
  assign err_slot = err_slot_q;
  assign err_code = err_code_q;
  assign err_soff = err_soff_q;
  assign err_doff = err_doff_q;

endmodule
