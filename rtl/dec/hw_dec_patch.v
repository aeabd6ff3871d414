module hw_dec_patch (
    clk,
    rst_n,
    pt_wr_valid,
    pt_wr_half,
    pt_wr_clear,
    pt_wr_lanes,
    pt_wr_ordinal,
    pt_wr_index,
    pt_wr_value,
    look_en_s1,
    look_half_s1,
    look_group_s1,
    op_patched_s2,
    patch_data_s2
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_tok.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_ORDINAL_W = 5;
  localparam PT_INDEX_W = 9;
  localparam LANE_W = 4;
  localparam HALVES = 2;
  localparam ROWS = 2;
  localparam BANK_DEPTH = HALVES * ROWS;
  localparam BANK_ADDR_W = 2;
  localparam ENTRY_W = LANE_W + HW_VALUE_W;
  localparam WRITE_W = PT_INDEX_W + HW_VALUE_W;
  localparam LANES_W = HW_LANES * HW_VALUE_W;
  localparam COUNT_W = LANE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire pt_wr_valid;
  input wire pt_wr_half;
  input wire pt_wr_clear;
  input wire [HW_LANES-1:0] pt_wr_lanes;
  input wire [HW_LANES*PT_ORDINAL_W-1:0] pt_wr_ordinal;
  input wire [HW_LANES*PT_INDEX_W-1:0] pt_wr_index;
  input wire [LANES_W-1:0] pt_wr_value;
  input wire look_en_s1;
  input wire look_half_s1;
  input wire [RB_GROUP_W-1:0] look_group_s1;
  input wire op_patched_s2;
  output wire [LANES_W-1:0] patch_data_s2;

  // The list of a half is held in ordinal order, ordinal o in bank o[3:0] and row o[4]. A step
  // writes consecutive ordinals, and a group reads a window of 16 from its first ordinal, so
  // every bank takes at most one entry of either.
  function bank_row;
    input [PT_ORDINAL_W-1:0] first;
    input integer bank;
    begin
      bank_row = first[PT_ORDINAL_W-1] ^ (bank < first[LANE_W-1:0]);
    end
  endfunction

  // unpatched lanes below each written lane
  reg [HW_LANES*LANE_W-1:0] write_gap;
  reg [LANE_W-1:0] gap_count;
  reg [PT_ORDINAL_W-1:0] write_first;
  integer g;
  integer f;
  integer m;

  always @(*) begin
    gap_count = {LANE_W{1'b0}};
    for (g = 0; g < HW_LANES; g = g + 1) begin
      write_gap[g*LANE_W+:LANE_W] = gap_count;
      gap_count = gap_count + {{(LANE_W - 1) {1'b0}}, !pt_wr_lanes[g]};
    end
  end

  // ordinal of the lowest written lane
  always @(*) begin
    write_first = {PT_ORDINAL_W{1'b0}};
    for (f = HW_LANES - 1; f >= 0; f = f - 1) begin
      if (pt_wr_lanes[f]) begin
        write_first = pt_wr_ordinal[f*PT_ORDINAL_W+:PT_ORDINAL_W];
      end
    end
  end

  // compact the written lanes, then turn them onto their banks
  wire [HW_LANES*WRITE_W-1:0] write_entries;
  wire [HW_LANES-1:0] packed_valid;
  wire [HW_LANES*WRITE_W-1:0] packed_entries;
  wire [HW_LANES-1:0] bank_valid;
  wire [HW_LANES*WRITE_W-1:0] bank_entries;

  genvar b;
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_write_entry
      assign write_entries[b*WRITE_W+:WRITE_W] = {
        pt_wr_index[b*PT_INDEX_W+:PT_INDEX_W], pt_wr_value[b*HW_VALUE_W+:HW_VALUE_W]
      };
    end
  endgenerate

  hw_dec_route #(
      .WIDTH(WRITE_W),
      .UP   (0),
      .WRAP (0)
  ) u_write_pack (
      .route_valid_in (pt_wr_lanes),
      .route_shift_in (write_gap),
      .route_data_in  (write_entries),
      .route_valid_out(packed_valid),
      .route_data_out (packed_entries)
  );

  // compacted step, written to the banks one cycle later
  reg step_valid_q;
  reg step_half_q;
  reg step_clear_q;
  reg [PT_ORDINAL_W-1:0] step_first_q;
  reg [HW_LANES-1:0] step_lanes_q;
  reg [HW_LANES*WRITE_W-1:0] step_entries_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_half_q  <= 1'b0;
      step_clear_q <= 1'b0;
      step_first_q <= {PT_ORDINAL_W{1'b0}};
      step_lanes_q <= {HW_LANES{1'b0}};
    end else begin
      step_valid_q <= pt_wr_valid;
      if (pt_wr_valid) begin
        step_half_q  <= pt_wr_half;
        step_clear_q <= pt_wr_clear;
        step_first_q <= write_first;
        step_lanes_q <= packed_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (pt_wr_valid) begin
      step_entries_q <= packed_entries;
    end
  end

  hw_dec_route #(
      .WIDTH(WRITE_W),
      .UP   (1),
      .WRAP (1)
  ) u_write_turn (
      .route_valid_in (step_lanes_q),
      .route_shift_in ({HW_LANES{step_first_q[LANE_W-1:0]}}),
      .route_data_in  (step_entries_q),
      .route_valid_out(bank_valid),
      .route_data_out (bank_entries)
  );

  // entry flags and groups per half, row and bank
  wire [HALVES*ROWS*HW_LANES-1:0] entry_valid;
  wire [HALVES*ROWS*HW_LANES*RB_GROUP_W-1:0] entry_group;

  // window of the group, read from the bank rows of its first ordinal
  reg [PT_ORDINAL_W-1:0] next_ordinal_q;
  wire look_first = look_group_s1 == {RB_GROUP_W{1'b0}};
  wire [PT_ORDINAL_W-1:0] look_base = look_first ? {PT_ORDINAL_W{1'b0}} : next_ordinal_q;
  wire [HW_LANES-1:0] look_member;
  wire [HW_LANES*ENTRY_W-1:0] bank_data_s2;
  reg [COUNT_W-1:0] look_count;

  genvar h;
  genvar r;
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_bank
      wire write_row = bank_row(step_first_q, b);
      wire write_en = step_valid_q && bank_valid[b];
      wire look_row = bank_row(look_base, b);
      wire [PT_INDEX_W-1:0] write_index = bank_entries[b*WRITE_W+HW_VALUE_W+:PT_INDEX_W];

      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        for (r = 0; r < ROWS; r = r + 1) begin : g_row
          localparam integer ENTRY = (h * ROWS + r) * HW_LANES + b;

          reg valid_q;
          reg [RB_GROUP_W-1:0] group_q;
          wire hit = write_en && (step_half_q == h) && (write_row == r);

          // a list starts with a clear of its half
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              valid_q <= 1'b0;
            end else if (step_valid_q && (step_half_q == h)) begin
              valid_q <= hit || (valid_q && !step_clear_q);
            end
          end

          always @(posedge clk) begin
            if (hit) begin
              group_q <= write_index[PT_INDEX_W-1:LANE_W];
            end
          end

          assign entry_valid[ENTRY] = valid_q;
          assign entry_group[ENTRY*RB_GROUP_W+:RB_GROUP_W] = group_q;
        end
      end

      wire [BANK_ADDR_W-1:0] look_addr = {look_half_s1, look_row};
      wire [BANK_ADDR_W+LANE_W-1:0] look_entry = {look_addr, b[LANE_W-1:0]};

      assign look_member[b] = entry_valid[look_entry] &&
          (entry_group[look_entry*RB_GROUP_W+:RB_GROUP_W] == look_group_s1);

      hw_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_bank (
          .clk      (clk),
          .ram_we   (write_en),
          .ram_waddr({step_half_q, write_row}),
          .ram_wdata({bank_entries[b*WRITE_W+:HW_VALUE_W], write_index[LANE_W-1:0]}),
          .ram_re   (look_en_s1),
          .ram_raddr(look_addr),
          .ram_rdata(bank_data_s2[b*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // groups are read in order from 0, so the next group starts past this one's patches
  always @(*) begin
    look_count = {COUNT_W{1'b0}};
    for (m = 0; m < HW_LANES; m = m + 1) begin
      look_count = look_count + {{(COUNT_W - 1) {1'b0}}, look_member[m]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ordinal_q <= {PT_ORDINAL_W{1'b0}};
    end else if (look_en_s1) begin
      next_ordinal_q <= look_base + look_count;
    end
  end

  reg [HW_LANES-1:0] look_member_s2;
  reg [  LANE_W-1:0] look_shift_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_member_s2 <= {HW_LANES{1'b0}};
    end else if (look_en_s1) begin
      look_member_s2 <= look_member;
    end
  end

  always @(posedge clk) begin
    if (look_en_s1) begin
      look_shift_s2 <= look_base[LANE_W-1:0];
    end
  end

  // turn the window to start at bank 0, then spread each patch up onto its lane
  wire [HW_LANES-1:0] window_valid;
  wire [HW_LANES*ENTRY_W-1:0] window_entries;
  wire [LANES_W-1:0] window_data;
  wire [HW_LANES*LANE_W-1:0] window_rise;
  wire [HW_LANES-1:0] spread_valid;
  wire [LANES_W-1:0] spread_data;

  hw_dec_route #(
      .WIDTH(ENTRY_W),
      .UP   (0),
      .WRAP (1)
  ) u_window (
      .route_valid_in (look_member_s2),
      .route_shift_in ({HW_LANES{look_shift_s2}}),
      .route_data_in  (bank_data_s2),
      .route_valid_out(window_valid),
      .route_data_out (window_entries)
  );

  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_rise
      assign window_data[b*HW_VALUE_W+:HW_VALUE_W] = window_entries[b*ENTRY_W+LANE_W+:HW_VALUE_W];
      assign window_rise[b*LANE_W+:LANE_W] = window_entries[b*ENTRY_W+:LANE_W] - b[LANE_W-1:0];
    end
  endgenerate

  hw_dec_route #(
      .WIDTH(HW_VALUE_W),
      .UP   (1),
      .WRAP (0)
  ) u_spread (
      .route_valid_in (window_valid),
      .route_shift_in (window_rise),
      .route_data_in  (window_data),
      .route_valid_out(spread_valid),
      .route_data_out (spread_data)
  );

  // merge, one patch per lane
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_merge
      assign patch_data_s2[b*HW_VALUE_W+:HW_VALUE_W] = spread_data[b*HW_VALUE_W+:HW_VALUE_W] &
          {HW_VALUE_W{op_patched_s2 && spread_valid[b]}};
    end
  endgenerate

endmodule
