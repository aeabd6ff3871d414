module hw_flt_bmi (
    clk,
    rst_n,
    job_count,
    job_bmi_addr,
    job_kill,
    bmi_ask,
    bmi_slot,
    bmi_word,
    bmi_straddle,
    bmi_ends,
    bmi_hit,
    bmi_span,
    bmi_take,
    bmi_done,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    bmi_busy
);

  // shared definitions, most of them unused in this unit
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_WORD_W = 3;
  localparam SPAN_W = 2 * HW_VALUE_W;
  localparam WINDOW_W = HW_DATA_W + HW_VALUE_W;
  localparam BEAT_ROW_W = 9;
  localparam LEFT_W = HW_COUNT_W - BEAT_ROW_W + 1;
  localparam PAGE_BEATS = 64;
  localparam PAGE_W = 6;

  // beat buffer, two whole bursts
  localparam BUF_DEPTH = 32;
  localparam BUF_ADDR_W = 5;
  localparam BUF_COUNT_W = BUF_ADDR_W + 1;

  localparam BMI_IDLE = 3'd0;
  localparam BMI_PLAN = 3'd1;
  localparam BMI_REQUEST = 3'd2;
  localparam BMI_LOADED = 3'd3;
  localparam BMI_DRAIN = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmi_addr;
  input wire [HW_SLOTS-1:0] job_kill;
  input wire bmi_ask;
  input wire [HW_SLOT_W-1:0] bmi_slot;
  input wire [BEAT_WORD_W-1:0] bmi_word;
  input wire bmi_straddle;
  input wire bmi_ends;
  output wire bmi_hit;
  output wire [SPAN_W-1:0] bmi_span;
  input wire bmi_take;
  input wire bmi_done;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_SLOT_W-1:0] rd_req_slot;
  input wire rd_data_valid;
  output wire rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  output wire [HW_SLOTS-1:0] bmi_busy;

  reg [2:0] state_q;
  reg [HW_SLOT_W-1:0] slot_q;
  reg ending_q;
  reg [HW_ALIGN_ADDR_W-1:0] addr_q;
  reg [LEFT_W-1:0] left_q;
  reg [HW_RD_BEATS_W-1:0] beats_q;
  reg request_q;
  reg [BUF_COUNT_W-1:0] pending_q;
  reg [BUF_COUNT_W-1:0] held_q;
  reg [BUF_ADDR_W-1:0] write_ptr_q;
  reg [BUF_ADDR_W-1:0] read_ptr_q;
  reg fetch_q;
  reg cur_valid_q;
  reg next_valid_q;
  reg [HW_DATA_W-1:0] cur_q;
  reg [HW_DATA_W-1:0] next_q;

  wire killed;
  wire start;
  wire finish;
  wire request_fire;
  wire [HW_COUNT_W-1:0] start_count;
  wire [LEFT_W-1:0] start_left;
  wire [PAGE_W:0] page_left;
  reg [HW_RD_BEATS_W-1:0] plan_beats;
  wire [BUF_COUNT_W:0] room;
  wire room_ok;
  wire arrive;
  wire keep;
  wire buf_read;
  wire shift;
  wire [HW_DATA_W-1:0] buf_rdata;

  // job of the reader, taken from the first token that needs bitmap bits
  assign killed = (state_q != BMI_IDLE) && job_kill[slot_q];
  assign start = (state_q == BMI_IDLE) && bmi_ask;
  assign finish = bmi_done && (state_q != BMI_IDLE) && (bmi_slot == slot_q);
  assign start_count = job_count[bmi_slot*HW_COUNT_W+:HW_COUNT_W];
  assign start_left = {1'b0, start_count[HW_COUNT_W-1:BEAT_ROW_W]} +
      {{(LEFT_W - 1) {1'b0}}, |start_count[BEAT_ROW_W-1:0]};

  // burst size, capped by the burst limit, the window end and the 4 KiB page
  assign page_left = PAGE_BEATS[PAGE_W:0] - {1'b0, addr_q[PAGE_W-1:0]};

  always @(*) begin
    plan_beats = HW_RD_MAX_BEATS[HW_RD_BEATS_W-1:0];
    if (left_q < HW_RD_MAX_BEATS) begin
      plan_beats = left_q[HW_RD_BEATS_W-1:0];
    end
    if (page_left < {{(PAGE_W + 1 - HW_RD_BEATS_W) {1'b0}}, plan_beats}) begin
      plan_beats = page_left[HW_RD_BEATS_W-1:0];
    end
  end

  // buffer room counts beats in flight and beats held, so a granted burst always fits
  assign room = BUF_DEPTH[BUF_COUNT_W:0] - {1'b0, pending_q} - {1'b0, held_q};
  assign room_ok = (room >= {{(BUF_COUNT_W + 1 - HW_RD_BEATS_W) {1'b0}}, beats_q});
  assign request_fire = request_q && rd_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= BMI_IDLE;
      slot_q    <= {HW_SLOT_W{1'b0}};
      ending_q  <= 1'b0;
      addr_q    <= {HW_ALIGN_ADDR_W{1'b0}};
      left_q    <= {LEFT_W{1'b0}};
      beats_q   <= {HW_RD_BEATS_W{1'b0}};
      request_q <= 1'b0;
    end else if (killed) begin
      state_q   <= BMI_IDLE;
      ending_q  <= 1'b0;
      request_q <= 1'b0;
    end else begin
      if (finish) begin
        ending_q <= 1'b1;
      end
      case (state_q)
        BMI_IDLE: begin
          if (start) begin
            state_q  <= BMI_PLAN;
            slot_q   <= bmi_slot;
            ending_q <= 1'b0;
            addr_q   <= job_bmi_addr[bmi_slot*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
            left_q   <= start_left;
          end
        end
        BMI_PLAN: begin
          if (ending_q || finish) begin
            state_q <= BMI_DRAIN;
          end else if (left_q == {LEFT_W{1'b0}}) begin
            state_q <= BMI_LOADED;
          end else begin
            state_q <= BMI_REQUEST;
            beats_q <= plan_beats;
          end
        end
        BMI_REQUEST: begin
          if (request_fire) begin
            state_q   <= BMI_PLAN;
            request_q <= 1'b0;
            addr_q    <= addr_q + {{(HW_ALIGN_ADDR_W - HW_RD_BEATS_W) {1'b0}}, beats_q};
            left_q    <= left_q - {{(LEFT_W - HW_RD_BEATS_W) {1'b0}}, beats_q};
          end else if (!request_q && (ending_q || finish)) begin
            state_q <= BMI_DRAIN;
          end else if (room_ok) begin
            request_q <= 1'b1;
          end
        end
        BMI_LOADED: begin
          if (ending_q || finish) begin
            state_q <= BMI_DRAIN;
          end
        end
        BMI_DRAIN: begin
          if (pending_q == {BUF_COUNT_W{1'b0}}) begin
            state_q  <= BMI_IDLE;
            ending_q <= 1'b0;
          end
        end
        default: state_q <= BMI_IDLE;
      endcase
    end
  end

  assign rd_req_valid = request_q;
  assign rd_req_addr = {addr_q, 6'd0};
  assign rd_req_beats = beats_q;
  assign rd_req_slot = slot_q;

  // beats in flight, a killed job's beats are withdrawn by the streamer
  assign rd_data_ready = 1'b1;
  assign arrive = rd_data_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {BUF_COUNT_W{1'b0}};
    end else if (killed) begin
      pending_q <= {BUF_COUNT_W{1'b0}};
    end else begin
      pending_q <= pending_q + (request_fire ? {1'b0, beats_q} : {BUF_COUNT_W{1'b0}}) -
          {{(BUF_COUNT_W - 1) {1'b0}}, arrive};
    end
  end

  // beat buffer, beats of an ending job are dropped
  assign keep = arrive && !ending_q && !finish && (state_q != BMI_IDLE);
  assign buf_read = (held_q != {BUF_COUNT_W{1'b0}}) &&
      ({1'b0, cur_valid_q} + {1'b0, next_valid_q} + {1'b0, fetch_q} < 2'd2) &&
      !ending_q && !finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= {BUF_COUNT_W{1'b0}};
      write_ptr_q <= {BUF_ADDR_W{1'b0}};
      read_ptr_q  <= {BUF_ADDR_W{1'b0}};
    end else if (killed || finish || ending_q) begin
      held_q      <= {BUF_COUNT_W{1'b0}};
      write_ptr_q <= {BUF_ADDR_W{1'b0}};
      read_ptr_q  <= {BUF_ADDR_W{1'b0}};
    end else begin
      held_q <= held_q + {{(BUF_COUNT_W - 1) {1'b0}}, keep} - {{(BUF_COUNT_W - 1) {1'b0}}, buf_read};
      if (keep) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (buf_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  hw_ram_1r1w #(
      .WIDTH (HW_DATA_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_ADDR_W)
  ) u_buf (
      .clk      (clk),
      .ram_we   (keep),
      .ram_waddr(write_ptr_q),
      .ram_wdata(rd_data),
      .ram_re   (buf_read),
      .ram_raddr(read_ptr_q),
      .ram_rdata(buf_rdata)
  );

  // two-beat window, a token may reach into the first word of the next beat
  assign shift = bmi_take && bmi_ends;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q      <= 1'b0;
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (killed || finish || ending_q) begin
      fetch_q      <= 1'b0;
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      fetch_q <= buf_read;
      if (shift) begin
        cur_valid_q  <= next_valid_q || fetch_q;
        next_valid_q <= next_valid_q && fetch_q;
      end else begin
        cur_valid_q  <= cur_valid_q || fetch_q;
        next_valid_q <= next_valid_q || (cur_valid_q && fetch_q);
      end
    end
  end

  always @(posedge clk) begin
    if (shift) begin
      cur_q <= next_valid_q ? next_q : buf_rdata;
      if (fetch_q) begin
        next_q <= buf_rdata;
      end
    end else if (fetch_q) begin
      if (cur_valid_q) begin
        next_q <= buf_rdata;
      end else begin
        cur_q <= buf_rdata;
      end
    end
  end

  // the next beat is masked until it has landed
  wire [WINDOW_W-1:0] window;

  assign window = {next_q[HW_VALUE_W-1:0] & {HW_VALUE_W{next_valid_q}}, cur_q};
  assign bmi_span = window[bmi_word*HW_VALUE_W+:SPAN_W];
  assign bmi_hit = (state_q != BMI_IDLE) && !ending_q && (slot_q == bmi_slot) && cur_valid_q &&
      (!bmi_straddle || next_valid_q);

  genvar s;
  generate
    for (s = 0; s < HW_SLOTS; s = s + 1) begin : g_busy
      assign bmi_busy[s] = (state_q != BMI_IDLE) && (slot_q == s);
    end
  endgenerate

endmodule
