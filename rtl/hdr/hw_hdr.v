module hw_hdr (
    clk,
    rst_n,
    sb_valid,
    sb_ready,
    sb_data,
    sb_bytes,
    sb_slot,
    sb_eoj,
    sb_chunk_off,
    sb_dec_off,
    job_signed,
    job_kill,
    hdr_busy,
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
    rb_rd_en,
    rb_rd_half,
    rb_rd_group,
    rb_rd_data,
    rb_release,
    rb_release_half,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    hdr_err_valid,
    hdr_err_slot,
    hdr_err_code,
    hdr_err_soff,
    hdr_err_doff
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;

  input wire clk;
  input wire rst_n;
  input wire sb_valid;
  output wire sb_ready;
  input wire [HW_DATA_W-1:0] sb_data;
  input wire [6:0] sb_bytes;
  input wire [HW_SLOT_W-1:0] sb_slot;
  input wire sb_eoj;
  input wire [HW_SOFF_W-1:0] sb_chunk_off;
  input wire [HW_DOFF_W-1:0] sb_dec_off;
  input wire [HW_SLOTS-1:0] job_signed;
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] hdr_busy;
  output wire rc_valid;
  input wire rc_ready;
  output wire [HW_SLOT_W-1:0] rc_slot;
  output wire [1:0] rc_type;
  output wire [HW_RUN_LEN_W-1:0] rc_len;
  output wire rc_half;
  output wire [HW_VALUE_W-1:0] rc_first;
  output wire [HW_VALUE_W-1:0] rc_delta;
  output wire rc_fixed;
  output wire rc_eoj;
  output wire [HW_SOFF_W-1:0] rc_soff;
  output wire [HW_DOFF_W-1:0] rc_doff;
  input wire rb_rd_en;
  input wire rb_rd_half;
  input wire [4:0] rb_rd_group;
  output wire [HW_LANES*HW_VALUE_W-1:0] rb_rd_data;
  input wire rb_release;
  input wire rb_release_half;
  output wire pt_wr_valid;
  output wire pt_wr_half;
  output wire pt_wr_clear;
  output wire [HW_LANES-1:0] pt_wr_lanes;
  output wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  output wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  output wire [HW_LANES*HW_VALUE_W-1:0] pt_wr_value;
  output wire hdr_err_valid;
  output wire [HW_SLOT_W-1:0] hdr_err_slot;
  output wire [7:0] hdr_err_code;
  output wire [HW_SOFF_W-1:0] hdr_err_soff;
  output wire [HW_DOFF_W-1:0] hdr_err_doff;


  localparam CMD_W = 4 + HW_SLOT_W + 2 + HW_RUN_LEN_W + 2 * HW_VALUE_W + HW_SOFF_W + HW_DOFF_W;
  localparam CMD_DEPTH = 4;
  localparam CMD_DEPTH_W = 2;
  localparam WIN_COUNT_W = 8;
  localparam PARSE_BYTES = 12;
  localparam UNPACK_STAGES = 2;
  localparam HALVES = 2;
  localparam LIST_W = 640;
  localparam WIDTH_W = 7;
  localparam PATCH_STAGES = 4;
  localparam RC_HALF_BIT = 2 * HW_VALUE_W + 2 + HW_SOFF_W + HW_DOFF_W;

  // byte window
  wire [6:0] win_consume;
  wire win_eoj_pop;
  wire [HW_DATA_W-1:0] win_data;
  wire [LIST_W-1:0] win_list;
  wire [WIN_COUNT_W-1:0] win_count;
  wire [HW_SLOT_W-1:0] win_slot;
  wire [HW_DOFF_W-1:0] win_head_doff;
  wire [HW_SOFF_W-1:0] win_head_soff;
  wire win_soff_ok;
  wire win_eoj;
  wire [HW_SLOT_W-1:0] win_eoj_slot;
  wire [HW_SOFF_W-1:0] win_eoj_soff;
  wire [HW_DOFF_W-1:0] win_eoj_doff;
  wire win_beat_valid;
  wire [HW_SLOT_W-1:0] win_beat_slot;
  wire win_held;
  wire [HW_SLOT_W-1:0] win_spare_slot;

  hw_hdr_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_valid      (sb_valid),
      .sb_ready      (sb_ready),
      .sb_data       (sb_data),
      .sb_bytes      (sb_bytes),
      .sb_slot       (sb_slot),
      .sb_eoj        (sb_eoj),
      .sb_chunk_off  (sb_chunk_off),
      .sb_dec_off    (sb_dec_off),
      .job_kill      (job_kill),
      .win_consume   (win_consume),
      .win_eoj_pop   (win_eoj_pop),
      .win_data      (win_data),
      .win_list      (win_list),
      .win_count     (win_count),
      .win_slot      (win_slot),
      .win_head_doff (win_head_doff),
      .win_head_soff (win_head_soff),
      .win_soff_ok   (win_soff_ok),
      .win_eoj       (win_eoj),
      .win_eoj_slot  (win_eoj_slot),
      .win_eoj_soff  (win_eoj_soff),
      .win_eoj_doff  (win_eoj_doff),
      .win_beat_valid(win_beat_valid),
      .win_beat_slot (win_beat_slot),
      .win_held      (win_held),
      .win_spare_slot(win_spare_slot)
  );

  // run parser
  wire cmd_in_ready;
  wire cmd_push;
  wire [CMD_W-1:0] cmd_in_data;
  wire alloc_ok;
  wire alloc_half;
  wire alloc_take;
  wire step_valid;
  wire [HW_SLOT_W-1:0] step_slot;
  wire step_half;
  wire [4:0] step_code;
  wire [HW_RUN_LEN_W-1:0] step_index;
  wire step_unzigzag;
  wire step_negate;
  wire step_last;
  wire list_valid;
  wire list_first;
  wire list_last;
  wire [HW_LANE_CNT_W-1:0] list_lanes;
  wire [4:0] list_code;
  wire [WIDTH_W-1:0] list_patch_width;
  wire [WIDTH_W-1:0] list_width;
  wire [HW_RUN_LEN_W-1:0] list_len;
  wire [HW_SOFF_W-1:0] list_soff;
  wire [HW_DOFF_W-1:0] list_doff;
  wire patch_idle;
  wire patch_fail;
  wire [HW_SLOT_W-1:0] patch_fail_slot;
  wire [7:0] patch_fail_code;
  wire [HW_SOFF_W-1:0] patch_fail_soff;
  wire [HW_DOFF_W-1:0] patch_fail_doff;
  wire parse_held;
  wire [HW_SLOT_W-1:0] parse_slot;

  hw_hdr_parse u_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_data        (win_data[PARSE_BYTES*8-1:0]),
      .win_count       (win_count),
      .win_slot        (win_slot),
      .win_head_doff   (win_head_doff),
      .win_head_soff   (win_head_soff),
      .win_soff_ok     (win_soff_ok),
      .win_eoj         (win_eoj),
      .win_eoj_slot    (win_eoj_slot),
      .win_eoj_soff    (win_eoj_soff),
      .win_eoj_doff    (win_eoj_doff),
      .win_consume     (win_consume),
      .win_eoj_pop     (win_eoj_pop),
      .job_signed      (job_signed),
      .job_kill        (job_kill),
      .cmd_ready       (cmd_in_ready),
      .cmd_push        (cmd_push),
      .cmd_data        (cmd_in_data),
      .alloc_ok        (alloc_ok),
      .alloc_half      (alloc_half),
      .alloc_take      (alloc_take),
      .step_valid      (step_valid),
      .step_slot       (step_slot),
      .step_half       (step_half),
      .step_code       (step_code),
      .step_index      (step_index),
      .step_unzigzag   (step_unzigzag),
      .step_negate     (step_negate),
      .step_last       (step_last),
      .list_valid      (list_valid),
      .list_first      (list_first),
      .list_last       (list_last),
      .list_lanes      (list_lanes),
      .list_code       (list_code),
      .list_patch_width(list_patch_width),
      .list_width      (list_width),
      .list_len        (list_len),
      .list_soff       (list_soff),
      .list_doff       (list_doff),
      .patch_idle      (patch_idle),
      .patch_fail      (patch_fail),
      .patch_fail_slot (patch_fail_slot),
      .patch_fail_code (patch_fail_code),
      .patch_fail_soff (patch_fail_soff),
      .patch_fail_doff (patch_fail_doff),
      .parse_held      (parse_held),
      .parse_slot      (parse_slot),
      .err_valid       (hdr_err_valid),
      .err_slot        (hdr_err_slot),
      .err_code        (hdr_err_code),
      .err_soff        (hdr_err_soff),
      .err_doff        (hdr_err_doff)
  );

  // unpacker and run buffer
  wire [RB_BANKS-1:0] wr_en;
  wire [RB_BANKS*RB_ADDR_W-1:0] wr_addr;
  wire [RB_BANKS*HW_VALUE_W-1:0] wr_data;
  wire wr_ending;
  wire wr_ending_half;
  wire [UNPACK_STAGES-1:0] unpack_valid;
  wire [UNPACK_STAGES*HW_SLOT_W-1:0] unpack_slots;

  hw_hdr_unpack u_unpack (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_kill      (job_kill),
      .step_valid    (step_valid),
      .step_slot     (step_slot),
      .step_half     (step_half),
      .step_code     (step_code),
      .step_index    (step_index),
      .step_unzigzag (step_unzigzag),
      .step_negate   (step_negate),
      .step_last     (step_last),
      .step_data     (win_data[HW_DATA_W-1:0]),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_ending     (wr_ending),
      .wr_ending_half(wr_ending_half),
      .unpack_valid  (unpack_valid),
      .unpack_slots  (unpack_slots)
  );

  hw_hdr_rbuf u_rbuf (
      .clk        (clk),
      .wr_en      (wr_en),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .rb_rd_en   (rb_rd_en),
      .rb_rd_half (rb_rd_half),
      .rb_rd_group(rb_rd_group),
      .rb_rd_data (rb_rd_data)
  );

  // patch list
  wire patch_ending;
  wire patch_ending_half;
  wire [PATCH_STAGES-1:0] patch_valid;
  wire [PATCH_STAGES*HW_SLOT_W-1:0] patch_slots;

  hw_hdr_patch u_patch (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_kill         (job_kill),
      .list_valid       (list_valid),
      .list_slot        (step_slot),
      .list_half        (step_half),
      .list_first       (list_first),
      .list_last        (list_last),
      .list_lanes       (list_lanes),
      .list_code        (list_code),
      .list_patch_width (list_patch_width),
      .list_width       (list_width),
      .list_len         (list_len),
      .list_soff        (list_soff),
      .list_doff        (list_doff),
      .list_data        (win_list),
      .pt_wr_valid      (pt_wr_valid),
      .pt_wr_half       (pt_wr_half),
      .pt_wr_clear      (pt_wr_clear),
      .pt_wr_lanes      (pt_wr_lanes),
      .pt_wr_ordinal    (pt_wr_ordinal),
      .pt_wr_index      (pt_wr_index),
      .pt_wr_value      (pt_wr_value),
      .patch_ending     (patch_ending),
      .patch_ending_half(patch_ending_half),
      .patch_fail       (patch_fail),
      .patch_fail_slot  (patch_fail_slot),
      .patch_fail_code  (patch_fail_code),
      .patch_fail_soff  (patch_fail_soff),
      .patch_fail_doff  (patch_fail_doff),
      .patch_valid      (patch_valid),
      .patch_slots      (patch_slots)
  );

  assign patch_idle = ~|patch_valid;

  // command queue
  wire cmd_out_valid;
  wire cmd_pop;
  wire [CMD_W-1:0] cmd_out_data;
  // fill level, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMD_DEPTH_W:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hw_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .DEPTH_W(CMD_DEPTH_W)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (cmd_push),
      .in_ready  (cmd_in_ready),
      .in_data   (cmd_in_data),
      .out_valid (cmd_out_valid),
      .out_ready (cmd_pop),
      .out_data  (cmd_out_data),
      .fifo_count(cmd_count)
  );

  wire head_uses_half = cmd_out_data[CMD_W-1];
  wire [HW_SLOT_W-1:0] head_slot = cmd_out_data[CMD_W-2-:HW_SLOT_W];
  wire head_half = cmd_out_data[RC_HALF_BIT];
  wire [HW_SLOT_W-1:0] push_slot = cmd_in_data[CMD_W-2-:HW_SLOT_W];

  // buffer halves
  reg [HALVES-1:0] half_owned_q;
  reg [HALVES-1:0] half_written_q;
  reg [HALVES-1:0] half_issued_q;
  reg [HALVES*HW_SLOT_W-1:0] half_slot_q;
  reg half_next_q;

  // a command dropped for a kill never reaches hw_dec, so its half is freed here
  wire head_killed = cmd_out_valid && job_kill[head_slot];
  // the last group or patch list of a half is written in the next cycle, which is when the
  // command leaves the slice, so hw_dec reads it no earlier than the cycle after
  wire last_write = (wr_ending && (wr_ending_half == head_half)) ||
      (patch_ending && (patch_ending_half == head_half));
  wire head_ready = !head_uses_half || half_written_q[head_half] || last_write;

  // command slice
  wire rc_in_valid = cmd_out_valid && !head_killed && head_ready;
  wire rc_in_ready;
  wire rc_push = rc_in_valid && rc_in_ready;
  wire rc_uses_half;
  wire [CMD_W-1:0] rc_data;
  wire rc_killed = job_kill[rc_slot];
  wire rc_take = rc_valid && rc_ready && !rc_killed;
  reg [HW_SLOT_W-1:0] rc_spare_slot_q;

  hw_skid #(
      .WIDTH(CMD_W)
  ) u_rc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rc_in_valid),
      .in_ready (rc_in_ready),
      .in_data  (cmd_out_data),
      .out_valid(rc_valid),
      .out_ready(rc_ready || rc_killed),
      .out_data (rc_data)
  );

  assign {rc_uses_half, rc_slot, rc_type, rc_len, rc_half, rc_first, rc_delta, rc_fixed, rc_eoj,
          rc_soff, rc_doff} = rc_data;

  assign cmd_pop = rc_push || head_killed;

  // the newest entry sits in the spare whenever the spare is full
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_spare_slot_q <= {HW_SLOT_W{1'b0}};
    end else if (rc_push) begin
      rc_spare_slot_q <= head_slot;
    end
  end

  // A half is handed out again in the cycle of its release, which is the cycle of its last
  // read, so that two halves keep a run per parse period. The first write of the new run
  // lands two cycles later, behind the unpacker.
  wire [HALVES-1:0] half_release = {
    rb_release && rb_release_half && half_issued_q[1],
    rb_release && !rb_release_half && half_issued_q[0]
  };
  wire [HALVES-1:0] half_free = ~half_owned_q | half_release;

  assign alloc_ok   = |half_free;
  assign alloc_half = half_free[half_next_q] ? half_next_q : !half_next_q;

  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_owned_q <= {HALVES{1'b0}};
      half_written_q <= {HALVES{1'b0}};
      half_issued_q <= {HALVES{1'b0}};
      half_slot_q <= {(HALVES * HW_SLOT_W) {1'b0}};
      half_next_q <= 1'b0;
    end else begin
      for (h = 0; h < HALVES; h = h + 1) begin
        if (alloc_take && (alloc_half == h[0])) begin
          half_owned_q[h] <= 1'b1;
          half_written_q[h] <= 1'b0;
          half_issued_q[h] <= 1'b0;
          half_slot_q[h*HW_SLOT_W+:HW_SLOT_W] <= win_slot;
        end else if (half_owned_q[h] && job_kill[half_slot_q[h*HW_SLOT_W+:HW_SLOT_W]]) begin
          half_owned_q[h] <= 1'b0;
        end else begin
          if ((wr_ending && (wr_ending_half == h[0])) ||
              (patch_ending && (patch_ending_half == h[0]))) begin
            half_written_q[h] <= 1'b1;
          end
          if (rc_take && rc_uses_half && (rc_half == h[0])) begin
            half_issued_q[h] <= 1'b1;
          end
          if (half_release[h]) begin
            half_owned_q[h] <= 1'b0;
          end
        end
      end
      if (alloc_take) begin
        half_next_q <= !alloc_half;
      end
    end
  end

  // commands held per slot
  reg [CMD_DEPTH_W:0] slot_cmds_q[0:HW_SLOTS-1];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        slot_cmds_q[s] <= {(CMD_DEPTH_W + 1) {1'b0}};
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        slot_cmds_q[s] <= slot_cmds_q[s] +
            {{CMD_DEPTH_W{1'b0}}, cmd_push && cmd_in_ready && (push_slot == s[HW_SLOT_W-1:0])} -
            {{CMD_DEPTH_W{1'b0}}, cmd_pop && (head_slot == s[HW_SLOT_W-1:0])};
      end
    end
  end

  // busy from registered state
  reg [HW_SLOTS-1:0] busy;
  reg [HW_SLOTS*PATCH_STAGES-1:0] patch_match;
  integer b;
  integer p;

  always @(*) begin
    for (b = 0; b < HW_SLOTS; b = b + 1) begin
      for (p = 0; p < PATCH_STAGES; p = p + 1) begin
        patch_match[b*PATCH_STAGES+p] = patch_slots[p*HW_SLOT_W+:HW_SLOT_W] == b[HW_SLOT_W-1:0];
      end
    end
  end

  always @(*) begin
    for (b = 0; b < HW_SLOTS; b = b + 1) begin
      busy[b] = (win_beat_valid && (win_beat_slot == b[HW_SLOT_W-1:0])) ||
          (win_held && (win_slot == b[HW_SLOT_W-1:0])) ||
          (parse_held && (parse_slot == b[HW_SLOT_W-1:0])) ||
          (unpack_valid[0] && (unpack_slots[0+:HW_SLOT_W] == b[HW_SLOT_W-1:0])) ||
          (unpack_valid[1] && (unpack_slots[HW_SLOT_W+:HW_SLOT_W] == b[HW_SLOT_W-1:0])) ||
          (|(patch_valid & patch_match[b*PATCH_STAGES+:PATCH_STAGES])) ||
          (slot_cmds_q[b] != {(CMD_DEPTH_W + 1) {1'b0}}) ||
          (rc_valid && (rc_slot == b[HW_SLOT_W-1:0])) ||
          (!rc_in_ready && (rc_spare_slot_q == b[HW_SLOT_W-1:0])) ||
          (!sb_ready && (win_spare_slot == b[HW_SLOT_W-1:0])) ||
          (half_owned_q[0] && (half_slot_q[0+:HW_SLOT_W] == b[HW_SLOT_W-1:0])) ||
          (half_owned_q[1] && (half_slot_q[HW_SLOT_W+:HW_SLOT_W] == b[HW_SLOT_W-1:0]));
    end
  end

  assign hdr_busy = busy;

endmodule
