module hw_job_wbuf #(
    parameter HALF_BEATS = 32,
    parameter HALF_W = 5,
    parameter CHECK_OVERFLOW = 1
) (
    clk,
    rst_n,
    job_base,
    job_window,
    job_enable,
    job_kill,
    in_valid,
    in_ready,
    in_data,
    in_bytes,
    in_slot,
    in_eoj,
    eoj_valid,
    eoj_slot,
    eoj_bytes,
    ovf_valid,
    ovf_slot,
    burst_valid,
    burst_ready,
    burst_addr,
    burst_beats,
    burst_slot,
    burst_half,
    drain_en,
    drain_half,
    drain_index,
    drain_data,
    release_valid,
    release_half,
    buf_busy
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = HW_DATA_W + HW_STRB_W;
  localparam COUNT_W = HALF_W + 1;
  localparam ROOM_W = HW_COUNT_W + 1;
  localparam PAGE_LAST = {(HW_BEAT_W) {1'b1}};
  localparam STROBE_GROUP_BYTES = 8;
  localparam STROBE_GROUPS = HW_STRB_W / STROBE_GROUP_BYTES;

  // half states
  localparam HALF_FREE = 2'd0;
  localparam HALF_FILL = 2'd1;
  localparam HALF_QUEUED = 2'd2;
  localparam HALF_DRAIN = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_base;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_window;
  input wire [HW_SLOTS-1:0] job_enable;
  input wire [HW_SLOTS-1:0] job_kill;

  input wire in_valid;
  output wire in_ready;
  input wire [HW_DATA_W-1:0] in_data;
  input wire [6:0] in_bytes;
  input wire [HW_SLOT_W-1:0] in_slot;
  input wire in_eoj;

  output wire eoj_valid;
  output wire [HW_SLOT_W-1:0] eoj_slot;
  output wire [HW_COUNT_W-1:0] eoj_bytes;
  output wire ovf_valid;
  output wire [HW_SLOT_W-1:0] ovf_slot;

  output wire burst_valid;
  input wire burst_ready;
  output wire [HW_ALIGN_ADDR_W-1:0] burst_addr;
  output wire [COUNT_W-1:0] burst_beats;
  output wire [HW_SLOT_W-1:0] burst_slot;
  output wire burst_half;

  input wire drain_en;
  input wire drain_half;
  input wire [HALF_W-1:0] drain_index;
  output wire [ENTRY_W-1:0] drain_data;
  input wire release_valid;
  input wire release_half;

  output wire [HW_SLOTS-1:0] buf_busy;

  integer i;
  genvar g;

  reg [1:0] wb_state_q[0:1];
  reg [HW_SLOT_W-1:0] wb_slot_q[0:1];
  reg [COUNT_W-1:0] wb_count_q[0:1];
  reg [HW_ALIGN_ADDR_W-1:0] wb_addr_q[0:1];
  reg wb_fill_q;

  // current job
  reg wb_job_valid_q;
  reg [HW_SLOT_W-1:0] wb_job_slot_q;
  reg [HW_ALIGN_ADDR_W-1:0] wb_next_addr_q;
  reg [ROOM_W-1:0] wb_room_q;
  reg [HW_COUNT_W-1:0] wb_total_q;
  reg wb_ovf_done_q;

  // input classification
  wire wb_drop = job_kill[in_slot] || !job_enable[in_slot];
  wire [1:0] wb_fill_state = wb_state_q[wb_fill_q];
  wire [HW_SLOT_W-1:0] wb_fill_slot = wb_slot_q[wb_fill_q];
  wire wb_filling = (wb_fill_state == HALF_FILL);

  // a partial burst of another job, or one being killed, is settled before the beat is taken
  wire wb_fill_foreign = wb_filling && (wb_fill_slot != in_slot);
  wire wb_fill_killed = wb_filling && job_kill[wb_fill_slot];

  // A draining half takes the next beat in the cycle of its last read, so the halves keep one
  // beat a cycle. A one-beat burst reads index 0 in that cycle, the index the beat would
  // write, so such a half is left to go free first rather than rely on the ram's
  // read-during-write order.
  wire wb_fill_multi = (wb_count_q[wb_fill_q] != {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire wb_fill_drained = (wb_fill_state == HALF_DRAIN) && wb_fill_multi && release_valid &&
      (release_half == wb_fill_q);
  wire wb_fill_open = (wb_fill_state == HALF_FREE) || wb_filling || wb_fill_drained;
  wire wb_live_ok = !wb_fill_foreign && !wb_fill_killed && (in_eoj || wb_fill_open);

  assign in_ready = wb_drop || wb_live_ok;

  wire wb_take = in_valid && in_ready && !wb_drop;
  wire wb_beat = wb_take && !in_eoj;
  wire wb_end = wb_take && in_eoj;
  wire wb_close_foreign = in_valid && !wb_drop && wb_fill_foreign && !wb_fill_killed;

  // beat placement
  wire wb_new_job = !wb_job_valid_q || (wb_job_slot_q != in_slot);
  wire [HW_ALIGN_ADDR_W-1:0] wb_beat_addr =
      wb_new_job ? job_base[in_slot*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W] : wb_next_addr_q;
  wire [ROOM_W-1:0] wb_room =
      wb_new_job ? {1'b0, job_window[in_slot*HW_COUNT_W+:HW_COUNT_W]} : wb_room_q;
  wire [HW_COUNT_W-1:0] wb_total = wb_new_job ? {HW_COUNT_W{1'b0}} : wb_total_q;
  wire wb_ovf_done = !wb_new_job && wb_ovf_done_q;
  wire wb_room_short = (wb_room < {{(ROOM_W - 7) {1'b0}}, in_bytes});
  wire [6:0] wb_clip = wb_room_short ? wb_room[6:0] : in_bytes;

  // a beat wholly past the window is counted but never buffered, so no burst leaves the window
  wire wb_spill = (wb_room == {ROOM_W{1'b0}});
  wire wb_store = wb_beat && !wb_spill;
  wire wb_start = wb_store && !wb_filling;
  wire [COUNT_W-1:0] wb_index = wb_filling ? wb_count_q[wb_fill_q] : {COUNT_W{1'b0}};
  wire wb_half_full = (wb_index == HALF_BEATS - 1);
  wire wb_page_end = (wb_beat_addr[HW_BEAT_W-1:0] == PAGE_LAST);
  wire wb_close_beat = wb_store && (wb_half_full || wb_page_end);
  wire wb_close_end = wb_end && wb_filling;
  wire wb_close = wb_close_beat || wb_close_end || wb_close_foreign;

  // byte strobes from the clipped count, decoded per group of eight bytes
  wire [STROBE_GROUPS-1:0] wb_group_full;
  wire [STROBE_GROUPS-1:0] wb_group_part;
  wire [STROBE_GROUP_BYTES-1:0] wb_part_bytes;
  wire [HW_STRB_W-1:0] wb_strobe;

  generate
    for (g = 0; g < STROBE_GROUPS; g = g + 1) begin : g_group
      assign wb_group_full[g] = (wb_clip[6:3] > g);
      assign wb_group_part[g] = (wb_clip[6:3] == g);
      assign wb_strobe[g*STROBE_GROUP_BYTES+:STROBE_GROUP_BYTES] =
          {STROBE_GROUP_BYTES{wb_group_full[g]}} |
          ({STROBE_GROUP_BYTES{wb_group_part[g]}} & wb_part_bytes);
    end
    for (g = 0; g < STROBE_GROUP_BYTES; g = g + 1) begin : g_part
      assign wb_part_bytes[g] = (wb_clip[2:0] > g);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_job_valid_q <= 1'b0;
      wb_job_slot_q  <= {HW_SLOT_W{1'b0}};
      wb_next_addr_q <= {HW_ALIGN_ADDR_W{1'b0}};
      wb_room_q      <= {ROOM_W{1'b0}};
      wb_total_q     <= {HW_COUNT_W{1'b0}};
      wb_ovf_done_q  <= 1'b0;
    end else if (wb_beat) begin
      wb_job_valid_q <= 1'b1;
      wb_job_slot_q  <= in_slot;
      wb_next_addr_q <= wb_beat_addr + 1'b1;
      wb_room_q      <= wb_room - {{(ROOM_W - 7) {1'b0}}, wb_clip};
      wb_total_q     <= wb_total + {{(HW_COUNT_W - 7) {1'b0}}, in_bytes};
      wb_ovf_done_q  <= wb_ovf_done || wb_room_short;
    end else if (wb_end || (wb_job_valid_q && job_kill[wb_job_slot_q])) begin
      wb_job_valid_q <= 1'b0;
    end
  end

  // end of job and overflow reports
  reg wb_eoj_valid_q;
  reg [HW_SLOT_W-1:0] wb_eoj_slot_q;
  reg [HW_COUNT_W-1:0] wb_eoj_bytes_q;
  reg wb_ovf_valid_q;
  reg [HW_SLOT_W-1:0] wb_ovf_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_eoj_valid_q <= 1'b0;
      wb_eoj_slot_q  <= {HW_SLOT_W{1'b0}};
      wb_eoj_bytes_q <= {HW_COUNT_W{1'b0}};
      wb_ovf_valid_q <= 1'b0;
      wb_ovf_slot_q  <= {HW_SLOT_W{1'b0}};
    end else begin
      wb_eoj_valid_q <= wb_end;
      wb_ovf_valid_q <= (CHECK_OVERFLOW != 0) && wb_beat && wb_room_short && !wb_ovf_done;
      if (wb_end) begin
        wb_eoj_slot_q  <= in_slot;
        wb_eoj_bytes_q <= wb_total;
      end
      if (wb_beat) begin
        wb_ovf_slot_q <= in_slot;
      end
    end
  end

  assign eoj_valid = wb_eoj_valid_q;
  assign eoj_slot  = wb_eoj_slot_q;
  assign eoj_bytes = wb_eoj_bytes_q;
  assign ovf_valid = wb_ovf_valid_q;
  assign ovf_slot  = wb_ovf_slot_q;

  // oldest complete burst, the fill half when both are queued
  wire wb_queued0 = (wb_state_q[0] == HALF_QUEUED) && !job_kill[wb_slot_q[0]];
  wire wb_queued1 = (wb_state_q[1] == HALF_QUEUED) && !job_kill[wb_slot_q[1]];
  wire wb_issue_half = (wb_queued0 && wb_queued1) ? wb_fill_q : wb_queued1;

  assign burst_valid = wb_queued0 || wb_queued1;
  assign burst_half  = wb_issue_half;
  assign burst_addr  = wb_addr_q[wb_issue_half];
  assign burst_beats = wb_count_q[wb_issue_half];
  assign burst_slot  = wb_slot_q[wb_issue_half];

  // half states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_fill_q <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        wb_state_q[i] <= HALF_FREE;
        wb_slot_q[i]  <= {HW_SLOT_W{1'b0}};
        wb_count_q[i] <= {COUNT_W{1'b0}};
        wb_addr_q[i]  <= {HW_ALIGN_ADDR_W{1'b0}};
      end
    end else begin
      if (wb_close) begin
        wb_fill_q <= !wb_fill_q;
      end
      for (i = 0; i < 2; i = i + 1) begin
        case (wb_state_q[i])
          HALF_FILL: begin
            if (job_kill[wb_slot_q[i]]) begin
              wb_state_q[i] <= HALF_FREE;
            end else if (wb_close && (wb_fill_q == i[0])) begin
              wb_state_q[i] <= HALF_QUEUED;
            end
            if (wb_store && (wb_fill_q == i[0])) begin
              wb_count_q[i] <= wb_count_q[i] + 1'b1;
            end
          end
          HALF_QUEUED: begin
            if (job_kill[wb_slot_q[i]]) begin
              wb_state_q[i] <= HALF_FREE;
            end else if (burst_ready && burst_valid && (wb_issue_half == i[0])) begin
              wb_state_q[i] <= HALF_DRAIN;
            end
          end
          HALF_DRAIN: begin
            if (release_valid && (release_half == i[0])) begin
              wb_state_q[i] <= HALF_FREE;
            end
          end
          default: begin
          end
        endcase

        // first beat of a burst, into a free half or one whose last beat is read now
        if (wb_start && (wb_fill_q == i[0])) begin
          wb_state_q[i] <= wb_close_beat ? HALF_QUEUED : HALF_FILL;
          wb_slot_q[i]  <= in_slot;
          wb_count_q[i] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
          wb_addr_q[i]  <= wb_beat_addr;
        end
      end
    end
  end

  // buffer ram, the half as the top address bit
  hw_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (2 * HALF_BEATS),
      .ADDR_W(HALF_W + 1)
  ) u_ram (
      .clk      (clk),
      .ram_we   (wb_store),
      .ram_waddr({wb_fill_q, wb_index[HALF_W-1:0]}),
      .ram_wdata({wb_strobe, in_data}),
      .ram_re   (drain_en),
      .ram_raddr({drain_half, drain_index}),
      .ram_rdata(drain_data)
  );

  // busy per job slot
  reg [HW_SLOTS-1:0] wb_busy;

  always @(*) begin
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      wb_busy[i] = wb_eoj_valid_q && (wb_eoj_slot_q == i[HW_SLOT_W-1:0]);
      if ((wb_state_q[0] != HALF_FREE) && (wb_slot_q[0] == i[HW_SLOT_W-1:0])) begin
        wb_busy[i] = 1'b1;
      end
      if ((wb_state_q[1] != HALF_FREE) && (wb_slot_q[1] == i[HW_SLOT_W-1:0])) begin
        wb_busy[i] = 1'b1;
      end
    end
  end

  assign buf_busy = wb_busy;

endmodule
