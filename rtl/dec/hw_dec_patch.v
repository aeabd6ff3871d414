module hw_dec_patch (
    clk,
    rst_n,
    step_valid,
    step_half,
    step_clear,
    step_first,
    step_lanes,
    step_entries,
    look_en_s1,
    look_half_s1,
    look_group_s1,
    patch_valid_s2,
    patch_shift_s2,
    patch_entries_s2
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
  localparam COUNT_W = LANE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire step_valid;
  input wire step_half;
  input wire step_clear;
  input wire [PT_ORDINAL_W-1:0] step_first;
  input wire [HW_LANES-1:0] step_lanes;
  input wire [HW_LANES*WRITE_W-1:0] step_entries;
  input wire look_en_s1;
  input wire look_half_s1;
  input wire [RB_GROUP_W-1:0] look_group_s1;
  output reg [HW_LANES-1:0] patch_valid_s2;
  output reg [LANE_W-1:0] patch_shift_s2;
  output wire [HW_LANES*ENTRY_W-1:0] patch_entries_s2;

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

  // turn the compacted step onto its banks
  wire [HW_LANES-1:0] bank_valid;
  wire [HW_LANES*WRITE_W-1:0] bank_entries;

  hw_dec_route #(
      .WIDTH(WRITE_W),
      .UP   (1),
      .WRAP (1)
  ) u_write_turn (
      .route_valid_in (step_lanes),
      .route_shift_in ({HW_LANES{step_first[LANE_W-1:0]}}),
      .route_data_in  (step_entries),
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
  reg [COUNT_W-1:0] look_count;
  integer m;

  genvar b;
  genvar h;
  genvar r;
  generate
    for (b = 0; b < HW_LANES; b = b + 1) begin : g_bank
      wire write_row = bank_row(step_first, b);
      wire write_en = step_valid && bank_valid[b];
      wire look_row = bank_row(look_base, b);
      wire [PT_INDEX_W-1:0] write_index = bank_entries[b*WRITE_W+HW_VALUE_W+:PT_INDEX_W];

      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        for (r = 0; r < ROWS; r = r + 1) begin : g_row
          localparam integer ENTRY = (h * ROWS + r) * HW_LANES + b;

          reg valid_q;
          reg [RB_GROUP_W-1:0] group_q;
          wire hit = write_en && (step_half == h) && (write_row == r);

          // a list starts with a clear of its half
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              valid_q <= 1'b0;
            end else if (step_valid && (step_half == h)) begin
              valid_q <= hit || (valid_q && !step_clear);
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
          .ram_waddr({step_half, write_row}),
          .ram_wdata({bank_entries[b*WRITE_W+:HW_VALUE_W], write_index[LANE_W-1:0]}),
          .ram_re   (look_en_s1),
          .ram_raddr(look_addr),
          .ram_rdata(patch_entries_s2[b*ENTRY_W+:ENTRY_W])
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_valid_s2 <= {HW_LANES{1'b0}};
    end else if (look_en_s1) begin
      patch_valid_s2 <= look_member;
    end
  end

  always @(posedge clk) begin
    if (look_en_s1) begin
      patch_shift_s2 <= look_base[LANE_W-1:0];
    end
  end

endmodule
