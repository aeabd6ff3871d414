module hw_inf_copy (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cp_flush,
    input  wire        cmd_valid,
    output wire        cmd_ready,
    input  wire [58:0] cmd_data,
    input  wire        ln_room,
    output wire        cp_out_push,
    output wire [63:0] cp_out_data,
    output wire [ 3:0] cp_out_count,
    output wire        cp_out_last
);

  localparam [1:0] CMD_LIT = 2'd0;
  localparam [1:0] CMD_MATCH = 2'd1;
  localparam [1:0] CMD_END = 2'd2;

  localparam RECENT = 64;
  localparam RECENT_W = 6;
  localparam LINE_W = 128;
  localparam LINES = 2048;
  localparam LINE_ADDR_W = 11;
  localparam POS_W = 15;
  localparam WINDOW_LINES = 3;

  integer i;
  integer k;

  wire [1:0] cmd_kind = cmd_data[58:57];
  wire [8:0] cmd_len = cmd_data[56:48];
  wire [15:0] cmd_dist = cmd_data[47:32];
  wire [31:0] cmd_bytes = cmd_data[31:0];

  reg [POS_W-1:0] cp_pos_q;
  reg [8*RECENT-1:0] cp_recent_q;
  reg cp_busy_q;
  reg cp_far_q;
  reg [8:0] cp_left_q;
  reg [RECENT_W-1:0] cp_dist_q;
  reg [2:0] cp_lane_q[0:7];
  reg [POS_W-1:0] cp_src_q;
  reg [LINE_W-1:0] cp_window_q[0:WINDOW_LINES-1];
  reg [1:0] cp_window_count_q;
  reg [LINE_ADDR_W-1:0] cp_read_line_q;
  reg cp_read_pend_q;
  reg cp_wb_valid_q;
  reg [LINE_ADDR_W-1:0] cp_wb_line_q;
  reg [LINE_W-1:0] cp_wb_data_q;
  wire [LINE_W-1:0] cp_ram_rdata;

  // lane offsets into the source bytes, repeating with period distance below 8
  function [2:0] lane_offset;
    input [6:0] distance;
    input [2:0] lane;
    reg [6:0] offset;
    integer s;
    begin
      offset = {4'd0, lane};
      for (s = 0; s < 7; s = s + 1) begin
        if (offset >= distance) begin
          offset = offset - distance;
        end
      end
      lane_offset = offset[2:0];
    end
  endfunction

  // emission
  wire [3:0] cp_n = (cp_left_q < 9'd8) ? cp_left_q[3:0] : 4'd8;
  wire [4:0] cp_src_reach = {1'b0, cp_src_q[3:0]} + {1'b0, cp_n};
  wire cp_need_two = (cp_src_reach > 5'd16);
  wire cp_lines_ok = cp_need_two ? (cp_window_count_q >= 2'd2) : (cp_window_count_q != 2'd0);
  wire cp_match_emit = cp_busy_q && ln_room && (!cp_far_q || cp_lines_ok);
  wire cp_head_lit = !cp_busy_q && cmd_valid && (cmd_kind == CMD_LIT);
  wire cp_head_end = !cp_busy_q && cmd_valid && (cmd_kind == CMD_END);
  wire cp_setup = !cp_busy_q && cmd_valid && (cmd_kind == CMD_MATCH);
  wire cp_lit_emit = cp_head_lit && ln_room;
  wire cp_emit = cp_match_emit || cp_lit_emit;
  wire [3:0] cp_emit_count = cp_lit_emit ? cmd_len[3:0] : (cp_match_emit ? cp_n : 4'd0);
  wire cp_pop_line = cp_match_emit && cp_far_q && (cp_src_reach >= 5'd16);
  wire cp_arrive = cp_read_pend_q && cp_busy_q && cp_far_q;
  wire [1:0] cp_count_after = cp_window_count_q - {1'b0, cp_pop_line} + {1'b0, cp_read_pend_q};
  wire cp_read = cp_busy_q && cp_far_q && !cp_wb_valid_q && (cp_count_after < 2'd3) &&
      !(cp_match_emit && (cp_left_q == {5'd0, cp_n}));

  wire [POS_W-1:0] cp_setup_src = cp_pos_q - cmd_dist[POS_W-1:0];

  assign cmd_ready = cp_lit_emit || cp_setup || (cp_head_end && ln_room);

  // source bytes, from the ring or the line window
  wire [RECENT_W-1:0] cp_near_start = cp_pos_q[RECENT_W-1:0] - cp_dist_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16*RECENT-1:0] cp_ring_wide = {cp_recent_q, cp_recent_q} >> {cp_near_start, 3'd0};
  wire [8*WINDOW_LINES*16-1:0] cp_far_wide = {cp_window_q[2], cp_window_q[1], cp_window_q[0]} >>
      {cp_src_q[3:0], 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] cp_near_bytes = cp_ring_wide[63:0];
  wire [63:0] cp_far_bytes = cp_far_wide[63:0];
  reg [63:0] cp_bytes;

  always @(*) begin
    cp_bytes = 64'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if (cp_lit_emit) begin
        if (i < 4) begin
          cp_bytes[i*8+:8] = cmd_bytes[i*8+:8];
        end
      end else if (cp_far_q) begin
        cp_bytes[i*8+:8] = cp_far_bytes[i*8+:8];
      end else begin
        cp_bytes[i*8+:8] = cp_near_bytes[cp_lane_q[i]*8+:8];
      end
    end
  end

  assign cp_out_push  = cp_emit || (cp_head_end && ln_room);
  assign cp_out_data  = cp_bytes;
  assign cp_out_count = cp_emit_count;
  assign cp_out_last  = cp_head_end;

  // recent bytes, a ring by output position
  wire [7:0] cp_count_mask = ~(8'hff << cp_emit_count);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] cp_rotate_wide = {cp_bytes, cp_bytes} << {cp_pos_q[2:0], 3'd0};
  wire [2*RECENT-1:0] cp_place_wide = {{(2 * RECENT - 8) {1'b0}}, cp_count_mask} <<
      cp_pos_q[RECENT_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] cp_rotated = cp_rotate_wide[127:64];
  wire [RECENT-1:0] cp_place = cp_place_wide[RECENT-1:0] | cp_place_wide[2*RECENT-1:RECENT];
  reg [8*RECENT-1:0] cp_recent_next;

  always @(*) begin
    for (k = 0; k < RECENT; k = k + 1) begin
      cp_recent_next[k*8+:8] = cp_place[k] ? cp_rotated[(k%8)*8+:8] : cp_recent_q[k*8+:8];
    end
  end

  // completed history line
  wire [4:0] cp_pos_reach = {1'b0, cp_pos_q[3:0]} + {1'b0, cp_emit_count};
  wire cp_line_done = cp_emit && (cp_pos_reach >= 5'd16);
  reg [LINE_W-1:0] cp_line;

  always @(*) begin
    for (k = 0; k < 16; k = k + 1) begin
      cp_line[k*8+:8] = cp_recent_next[{cp_pos_q[5:4], k[3:0], 3'd0}+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_pos_q <= {POS_W{1'b0}};
      cp_busy_q <= 1'b0;
      cp_far_q <= 1'b0;
      cp_left_q <= 9'd0;
      cp_src_q <= {POS_W{1'b0}};
      cp_window_count_q <= 2'd0;
      cp_read_line_q <= {LINE_ADDR_W{1'b0}};
      cp_read_pend_q <= 1'b0;
      cp_wb_valid_q <= 1'b0;
      cp_dist_q <= {RECENT_W{1'b0}};
      for (i = 0; i < 8; i = i + 1) begin
        cp_lane_q[i] <= 3'd0;
      end
    end else if (cp_flush) begin
      cp_pos_q <= {POS_W{1'b0}};
      cp_busy_q <= 1'b0;
      cp_window_count_q <= 2'd0;
      cp_read_pend_q <= 1'b0;
      cp_wb_valid_q <= 1'b0;
    end else begin
      cp_read_pend_q <= cp_read;
      cp_wb_valid_q  <= cp_line_done;
      if (cp_emit) begin
        cp_pos_q <= cp_pos_q + {{(POS_W - 4) {1'b0}}, cp_emit_count};
      end

      if (cp_setup) begin
        cp_busy_q <= 1'b1;
        cp_far_q <= (cmd_dist > 16'd64);
        cp_left_q <= cmd_len;
        cp_src_q <= cp_setup_src;
        cp_read_line_q <= cp_setup_src[POS_W-1:4];
        cp_window_count_q <= 2'd0;
        cp_dist_q <= cmd_dist[RECENT_W-1:0];
        for (i = 0; i < 8; i = i + 1) begin
          cp_lane_q[i] <= (cmd_dist < 16'd8) ? lane_offset(cmd_dist[6:0], i[2:0]) : i[2:0];
        end
      end else if (cp_busy_q) begin
        if (cp_match_emit) begin
          cp_left_q <= cp_left_q - {5'd0, cp_n};
          cp_src_q  <= cp_src_q + {{(POS_W - 4) {1'b0}}, cp_n};
          if (cp_left_q == {5'd0, cp_n}) begin
            cp_busy_q <= 1'b0;
          end
        end
        if (cp_read) begin
          cp_read_line_q <= cp_read_line_q + 1'b1;
        end
        cp_window_count_q <= cp_arrive ? cp_count_after : cp_window_count_q - {1'b0, cp_pop_line};
      end
    end
  end

  // line window, shifted down as lines are used up
  always @(posedge clk) begin
    if (cp_pop_line) begin
      cp_window_q[0] <= cp_window_q[1];
      cp_window_q[1] <= cp_window_q[2];
    end
    if (cp_arrive) begin
      cp_window_q[cp_window_count_q-{1'b0, cp_pop_line}] <= cp_ram_rdata;
    end
    if (cp_emit) begin
      cp_recent_q <= cp_recent_next;
    end
    if (cp_line_done) begin
      cp_wb_line_q <= cp_pos_q[POS_W-1:4];
      cp_wb_data_q <= cp_line;
    end
  end

  // one port: the line write wins, reads of a far match take the other cycles
  hw_ram_1p #(
      .WIDTH (LINE_W),
      .DEPTH (LINES),
      .ADDR_W(LINE_ADDR_W)
  ) u_history (
      .clk      (clk),
      .ram_en   (cp_wb_valid_q || cp_read),
      .ram_we   (cp_wb_valid_q),
      .ram_addr (cp_wb_valid_q ? cp_wb_line_q : cp_read_line_q),
      .ram_wdata(cp_wb_data_q),
      .ram_rdata(cp_ram_rdata)
  );

endmodule
