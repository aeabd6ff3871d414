module hw_hdr_patch (
    clk,
    rst_n,
    job_kill,
    list_valid,
    list_slot,
    list_half,
    list_first,
    list_last,
    list_lanes,
    list_code,
    list_patch_width,
    list_width,
    list_len,
    list_soff,
    list_doff,
    list_data,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    patch_ending,
    patch_ending_half,
    patch_fail,
    patch_fail_slot,
    patch_fail_code,
    patch_fail_soff,
    patch_fail_doff,
    patch_valid,
    patch_slots
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LIST_BYTES = 80;
  localparam LIST_W = LIST_BYTES * 8;
  localparam WIDTH_W = 7;
  localparam LANE_W = 4;
  localparam QUADS = 4;
  localparam QUAD_LANES = 4;
  localparam QUAD_COUNT_W = 3;
  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam STAGES = 4;
  localparam LANES_W = HW_LANES * HW_VALUE_W;
  // gaps saturate at 1023, which is past any run, so 31 entries fit 15 index bits
  localparam GAP_W = 10;
  localparam QUAD_SUM_W = 12;
  localparam INDEX_W = 15;
  localparam [GAP_W-1:0] GAP_MAX = 10'h3ff;
  localparam [GAP_W-1:0] FILLER_GAP = 10'd255;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire list_valid;
  input wire [HW_SLOT_W-1:0] list_slot;
  input wire list_half;
  input wire list_first;
  input wire list_last;
  input wire [HW_LANE_CNT_W-1:0] list_lanes;
  input wire [4:0] list_code;
  input wire [WIDTH_W-1:0] list_patch_width;
  input wire [WIDTH_W-1:0] list_width;
  input wire [HW_RUN_LEN_W-1:0] list_len;
  input wire [HW_SOFF_W-1:0] list_soff;
  input wire [HW_DOFF_W-1:0] list_doff;
  input wire [LIST_W-1:0] list_data;
  output wire pt_wr_valid;
  output wire pt_wr_half;
  output wire pt_wr_clear;
  output wire [HW_LANES-1:0] pt_wr_lanes;
  output wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  output wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  output wire [LANES_W-1:0] pt_wr_value;
  output wire patch_ending;
  output wire patch_ending_half;
  output wire patch_fail;
  output wire [HW_SLOT_W-1:0] patch_fail_slot;
  output wire [7:0] patch_fail_code;
  output wire [HW_SOFF_W-1:0] patch_fail_soff;
  output wire [HW_DOFF_W-1:0] patch_fail_doff;
  output wire [STAGES-1:0] patch_valid;
  output wire [STAGES*HW_SLOT_W-1:0] patch_slots;

  wire [ LANES_W-1:0] fields;
  wire [HW_LANES-1:0] lanes_used;

  hw_hdr_fields #(
      .BLOCK_BYTES(LIST_BYTES)
  ) u_fields (
      .fields_block(list_data),
      .fields_code (list_code),
      .fields_value(fields)
  );

  genvar gi;
  generate
    for (gi = 0; gi < HW_LANES; gi = gi + 1) begin : g_lane
      assign lanes_used[gi] = list_lanes > gi;
    end
  endgenerate

  // entry stage
  reg entry_valid_q;
  reg [HW_SLOT_W-1:0] entry_slot_q;
  reg entry_half_q;
  reg entry_first_q;
  reg entry_last_q;
  reg entry_wide_q;
  reg [HW_LANES-1:0] entry_used_q;
  reg [WIDTH_W-1:0] entry_patch_width_q;
  reg [WIDTH_W-1:0] entry_width_q;
  reg [HW_RUN_LEN_W-1:0] entry_len_q;
  reg [HW_SOFF_W-1:0] entry_soff_q;
  reg [HW_DOFF_W-1:0] entry_doff_q;
  reg [LANES_W-1:0] entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= list_valid && !job_kill[list_slot];
    end
  end

  always @(posedge clk) begin
    if (list_valid) begin
      entry_slot_q <= list_slot;
      entry_half_q <= list_half;
      entry_first_q <= list_first;
      entry_last_q <= list_last;
      entry_wide_q <= list_code > 5'd28;
      entry_used_q <= lanes_used;
      entry_patch_width_q <= list_patch_width;
      entry_width_q <= list_width;
      entry_len_q <= list_len;
      entry_soff_q <= list_soff;
      entry_doff_q <= list_doff;
      entry_q <= fields;
    end
  end

  // gap and patch
  reg [HW_LANES*GAP_W-1:0] gap_d;
  reg [LANES_W-1:0] patch_d;
  reg [HW_LANES-1:0] filler_d;
  reg [HW_VALUE_W-1:0] entry_high;
  reg [HW_VALUE_W-1:0] entry_patch;
  integer k;

  always @(*) begin
    for (k = 0; k < HW_LANES; k = k + 1) begin
      entry_high = entry_q[k*HW_VALUE_W+:HW_VALUE_W] >> entry_patch_width_q;
      entry_patch = entry_q[k*HW_VALUE_W+:HW_VALUE_W] &
          ~({HW_VALUE_W{1'b1}} << entry_patch_width_q);
      // unused lanes hold no entry and must not advance the index
      if (!entry_used_q[k]) begin
        gap_d[k*GAP_W+:GAP_W] = {GAP_W{1'b0}};
      end else if (|entry_high[HW_VALUE_W-1:GAP_W]) begin
        gap_d[k*GAP_W+:GAP_W] = GAP_MAX;
      end else begin
        gap_d[k*GAP_W+:GAP_W] = entry_high[GAP_W-1:0];
      end
      patch_d[k*HW_VALUE_W+:HW_VALUE_W] = entry_patch;
      filler_d[k] = (gap_d[k*GAP_W+:GAP_W] == FILLER_GAP) && (entry_patch == {HW_VALUE_W{1'b0}});
    end
  end

  // split stage
  reg split_valid_q;
  reg [HW_SLOT_W-1:0] split_slot_q;
  reg split_half_q;
  reg split_first_q;
  reg split_last_q;
  reg split_wide_q;
  reg [HW_LANES-1:0] split_used_q;
  reg [WIDTH_W-1:0] split_width_q;
  reg [HW_RUN_LEN_W-1:0] split_len_q;
  reg [HW_SOFF_W-1:0] split_soff_q;
  reg [HW_DOFF_W-1:0] split_doff_q;
  reg [HW_LANES*GAP_W-1:0] split_gap_q;
  reg [LANES_W-1:0] split_patch_q;
  reg [HW_LANES-1:0] split_filler_q;
  reg split_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= entry_valid_q && !job_kill[entry_slot_q];
    end
  end

  always @(posedge clk) begin
    if (entry_valid_q) begin
      split_slot_q <= entry_slot_q;
      split_half_q <= entry_half_q;
      split_first_q <= entry_first_q;
      split_last_q <= entry_last_q;
      split_wide_q <= entry_wide_q;
      split_used_q <= entry_used_q;
      split_width_q <= entry_width_q;
      split_len_q <= entry_len_q;
      split_soff_q <= entry_soff_q;
      split_doff_q <= entry_doff_q;
      split_gap_q <= gap_d;
      split_patch_q <= patch_d;
      split_filler_q <= filler_d & entry_used_q;
    end
  end

  wire [HW_LANES-1:0] split_patched = split_used_q & ~split_filler_q;

  // whether the entry before a step's lane 0 was a patch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_tail_q <= 1'b0;
    end else if (split_valid_q) begin
      split_tail_q <= split_wide_q ? split_patched[7] : split_patched[HW_LANES-1];
    end
  end

  // in-quad prefix sums, repeated indices and shifted patches
  wire [HW_LANES-1:0] used_after = {1'b0, split_used_q[HW_LANES-1:1]};
  wire filler_end_d = |(split_filler_q & ~used_after);

  reg [HW_LANES*QUAD_SUM_W-1:0] quad_sum_d;
  reg [HW_LANES*QUAD_COUNT_W-1:0] quad_count_d;
  reg [HW_LANES-1:0] repeat_d;
  reg [LANES_W-1:0] high_d;
  reg [QUAD_SUM_W-1:0] quad_sum;
  reg [QUAD_COUNT_W-1:0] quad_count;
  reg previous_patched;
  integer q;
  integer j;
  integer m;

  always @(*) begin
    for (q = 0; q < QUADS; q = q + 1) begin
      quad_sum   = {QUAD_SUM_W{1'b0}};
      quad_count = {QUAD_COUNT_W{1'b0}};
      for (j = 0; j < QUAD_LANES; j = j + 1) begin
        quad_sum = quad_sum +
            {{(QUAD_SUM_W - GAP_W) {1'b0}}, split_gap_q[(QUAD_LANES*q+j)*GAP_W+:GAP_W]};
        quad_sum_d[(QUAD_LANES*q+j)*QUAD_SUM_W+:QUAD_SUM_W] = quad_sum;
        quad_count_d[(QUAD_LANES*q+j)*QUAD_COUNT_W+:QUAD_COUNT_W] = quad_count;
        quad_count = quad_count + {{(QUAD_COUNT_W - 1) {1'b0}}, split_patched[QUAD_LANES*q+j]};
      end
    end
    for (m = 0; m < HW_LANES; m = m + 1) begin
      if (m == 0) begin
        previous_patched = !split_first_q && split_tail_q;
      end else begin
        previous_patched = split_patched[m-1];
      end
      repeat_d[m] = split_patched[m] && previous_patched &&
          (split_gap_q[m*GAP_W+:GAP_W] == {GAP_W{1'b0}});
      high_d[m*HW_VALUE_W+:HW_VALUE_W] = split_patch_q[m*HW_VALUE_W+:HW_VALUE_W] << split_width_q;
    end
  end

  // place stage
  reg place_valid_q;
  reg [HW_SLOT_W-1:0] place_slot_q;
  reg place_half_q;
  reg place_first_q;
  reg place_last_q;
  reg [HW_RUN_LEN_W-1:0] place_len_q;
  reg [HW_SOFF_W-1:0] place_soff_q;
  reg [HW_DOFF_W-1:0] place_doff_q;
  reg [HW_LANES*QUAD_SUM_W-1:0] place_sum_q;
  reg [HW_LANES*QUAD_COUNT_W-1:0] place_count_q;
  reg [HW_LANES-1:0] place_patched_q;
  reg [HW_LANES-1:0] place_repeat_q;
  reg [LANES_W-1:0] place_high_q;
  reg place_filler_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= split_valid_q && !job_kill[split_slot_q];
    end
  end

  always @(posedge clk) begin
    if (split_valid_q) begin
      place_slot_q <= split_slot_q;
      place_half_q <= split_half_q;
      place_first_q <= split_first_q;
      place_last_q <= split_last_q;
      place_len_q <= split_len_q;
      place_soff_q <= split_soff_q;
      place_doff_q <= split_doff_q;
      place_sum_q <= quad_sum_d;
      place_count_q <= quad_count_d;
      place_patched_q <= split_patched;
      place_repeat_q <= repeat_d;
      place_high_q <= high_d;
      place_filler_end_q <= filler_end_d;
    end
  end

  // absolute index and table ordinal of every entry
  reg [INDEX_W-1:0] run_index_q;
  reg [PT_ORDINAL_W-1:0] run_ordinal_q;
  reg run_fault_q;

  wire [INDEX_W-1:0] base_index = place_first_q ? {INDEX_W{1'b0}} : run_index_q;
  wire [PT_ORDINAL_W-1:0] base_ordinal = place_first_q ? {PT_ORDINAL_W{1'b0}} : run_ordinal_q;
  wire [INDEX_W-1:0] len_limit = {{(INDEX_W - HW_RUN_LEN_W) {1'b0}}, place_len_q};

  reg [INDEX_W-1:0] index_next;
  reg [PT_ORDINAL_W-1:0] ordinal_next;
  reg [HW_LANES*INDEX_W-1:0] index_d;
  reg [HW_LANES*PT_ORDINAL_W-1:0] ordinal_d;
  reg [HW_LANES-1:0] range_d;
  integer n;
  integer r;

  always @(*) begin
    index_next   = base_index;
    ordinal_next = base_ordinal;
    for (n = 0; n < QUADS; n = n + 1) begin
      for (r = 0; r < QUAD_LANES; r = r + 1) begin
        index_d[(QUAD_LANES*n+r)*INDEX_W+:INDEX_W] = index_next +
            {{(INDEX_W - QUAD_SUM_W) {1'b0}}, place_sum_q[(QUAD_LANES*n+r)*QUAD_SUM_W+:QUAD_SUM_W]};
        ordinal_d[(QUAD_LANES*n+r)*PT_ORDINAL_W+:PT_ORDINAL_W] = ordinal_next +
            {{(PT_ORDINAL_W - QUAD_COUNT_W) {1'b0}},
             place_count_q[(QUAD_LANES*n+r)*QUAD_COUNT_W+:QUAD_COUNT_W]};
        range_d[QUAD_LANES*n+r] = place_patched_q[QUAD_LANES*n+r] &&
            (index_d[(QUAD_LANES*n+r)*INDEX_W+:INDEX_W] >= len_limit);
      end
      index_next = index_d[(QUAD_LANES*n+QUAD_LANES-1)*INDEX_W+:INDEX_W];
      ordinal_next = ordinal_d[(QUAD_LANES*n+QUAD_LANES-1)*PT_ORDINAL_W+:PT_ORDINAL_W] +
          {{(PT_ORDINAL_W - 1) {1'b0}}, place_patched_q[QUAD_LANES*n+QUAD_LANES-1]};
    end
  end

  // the first fault of a run is reported, and none after one until its slot is killed
  reg held_q;
  reg [HW_SLOT_W-1:0] held_slot_q;

  wire place_live = place_valid_q && !job_kill[place_slot_q];
  wire run_faulted = !place_first_q && run_fault_q;
  wire index_fault = |(range_d | place_repeat_q);
  wire filler_fault = place_last_q && place_filler_end_q;
  wire place_fault = index_fault || filler_fault;
  wire raise = place_live && place_fault && !run_faulted &&
      !(held_q && (held_slot_q == place_slot_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_index_q <= {INDEX_W{1'b0}};
      run_ordinal_q <= {PT_ORDINAL_W{1'b0}};
      run_fault_q <= 1'b0;
      held_q <= 1'b0;
      held_slot_q <= {HW_SLOT_W{1'b0}};
    end else begin
      if (place_valid_q) begin
        run_index_q   <= index_next;
        run_ordinal_q <= ordinal_next;
        run_fault_q   <= run_faulted || place_fault;
      end
      if (raise) begin
        held_q <= 1'b1;
        held_slot_q <= place_slot_q;
      end else if (held_q && job_kill[held_slot_q]) begin
        held_q <= 1'b0;
      end
    end
  end

  // table write stage
  reg write_valid_q;
  reg [HW_SLOT_W-1:0] write_slot_q;
  reg write_half_q;
  reg write_clear_q;
  reg [HW_LANES-1:0] write_lanes_q;
  reg [HW_LANES*PT_ORDINAL_W-1:0] write_ordinal_q;
  reg [HW_LANES*PT_INDEX_W-1:0] write_index_q;
  reg [LANES_W-1:0] write_value_q;
  reg fail_q;
  reg [7:0] fail_code_q;
  reg [HW_SOFF_W-1:0] fail_soff_q;
  reg [HW_DOFF_W-1:0] fail_doff_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_slot_q <= {HW_SLOT_W{1'b0}};
      fail_q <= 1'b0;
    end else begin
      write_valid_q <= place_live;
      fail_q <= raise;
      if (place_valid_q) begin
        write_slot_q <= place_slot_q;
      end
    end
  end

  always @(posedge clk) begin
    if (place_valid_q) begin
      write_half_q <= place_half_q;
      write_clear_q <= place_first_q;
      write_lanes_q <= place_patched_q & ~range_d;
      write_ordinal_q <= ordinal_d;
      write_value_q <= place_high_q;
    end
    if (raise) begin
      fail_code_q <= index_fault ? ERR_HDR_PB_INDEX : ERR_HDR_PB_FILLER;
      fail_soff_q <= place_soff_q;
      fail_doff_q <= place_doff_q;
    end
  end

  generate
    for (gi = 0; gi < HW_LANES; gi = gi + 1) begin : g_index
      always @(posedge clk) begin
        if (place_valid_q) begin
          write_index_q[gi*PT_INDEX_W+:PT_INDEX_W] <= index_d[gi*INDEX_W+:PT_INDEX_W];
        end
      end
    end
  endgenerate

  wire write_live = !job_kill[write_slot_q];

  // a write in the first cycle of a kill still goes out, to a half that the kill frees and
  // whose next owner clears the table with its own first write
  assign pt_wr_valid = write_valid_q;
  assign pt_wr_half = write_half_q;
  assign pt_wr_clear = write_clear_q;
  assign pt_wr_lanes = write_lanes_q;
  assign pt_wr_ordinal = write_ordinal_q;
  assign pt_wr_index = write_index_q;
  assign pt_wr_value = write_value_q;
  // the last list of a half is written in the next cycle
  assign patch_ending = place_live && place_last_q && !place_fault && !run_faulted;
  assign patch_ending_half = place_half_q;
  assign patch_fail = fail_q && write_live;
  assign patch_fail_slot = write_slot_q;
  assign patch_fail_code = fail_code_q;
  assign patch_fail_soff = fail_soff_q;
  assign patch_fail_doff = fail_doff_q;
  assign patch_valid = {write_valid_q, place_valid_q, split_valid_q, entry_valid_q};
  assign patch_slots = {write_slot_q, place_slot_q, split_slot_q, entry_slot_q};

endmodule
