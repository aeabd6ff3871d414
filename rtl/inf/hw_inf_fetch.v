module hw_inf_fetch (
    clk,
    rst_n,
    fe_start,
    fe_addr,
    fe_len,
    fe_stop,
    fe_drop,
    fe_quiet,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    fe_word_valid,
    fe_word_ready,
    fe_word,
    fe_word_bytes
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIFO_BEATS = 32;
  localparam FIFO_W = 5;
  localparam BEAT_ADDR_W = HW_ADDR_W - HW_BEAT_W;
  localparam BEATS_LEFT_W = HW_CHUNK_LEN_W - HW_BEAT_W + 2;
  localparam [FIFO_W:0] FIFO_FULL = FIFO_BEATS;
  localparam [HW_BEAT_W:0] BEAT_BYTES = HW_BEAT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire fe_start;
  input wire [HW_ADDR_W-1:0] fe_addr;
  input wire [HW_CHUNK_LEN_W-1:0] fe_len;
  input wire fe_stop;
  input wire fe_drop;
  output wire fe_quiet;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_RD_BEATS_W-1:0] rd_req_beats;
  input wire rd_data_valid;
  output wire rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  output wire fe_word_valid;
  input wire fe_word_ready;
  output wire [31:0] fe_word;
  output wire [2:0] fe_word_bytes;

  // request side
  reg fe_run_q;
  reg fe_discard_q;
  reg [BEAT_ADDR_W-1:0] fe_beat_q;
  reg [BEATS_LEFT_W-1:0] fe_beats_left_q;
  reg fe_req_valid_q;
  reg [BEAT_ADDR_W-1:0] fe_req_beat_q;
  reg [HW_RD_BEATS_W-1:0] fe_req_count_q;
  reg [FIFO_W:0] fe_outstanding_q;
  reg [FIFO_W:0] fe_stored_q;
  reg [FIFO_W-1:0] fe_wr_ptr_q;
  reg [FIFO_W-1:0] fe_rd_ptr_q;

  // feeder side
  reg fe_beat_valid_q;
  reg [HW_BEAT_W-1:0] fe_offset_q;
  reg [HW_CHUNK_LEN_W-1:0] fe_body_left_q;
  reg fe_word_valid_q;
  reg [31:0] fe_word_q;
  reg [2:0] fe_word_bytes_q;

  wire [HW_DATA_W-1:0] fe_ram_rdata;

  // burst size: up to the next 16-beat boundary, so no burst crosses 4 KiB
  wire [HW_RD_BEATS_W-1:0] fe_to_boundary = 5'd16 - {1'b0, fe_beat_q[3:0]};
  wire [HW_RD_BEATS_W-1:0] fe_left_capped = (fe_beats_left_q > {{(BEATS_LEFT_W - 5) {1'b0}}, 5'd16}) ?
      5'd16 : fe_beats_left_q[HW_RD_BEATS_W-1:0];
  wire [HW_RD_BEATS_W-1:0] fe_burst = (fe_left_capped < fe_to_boundary) ? fe_left_capped :
      fe_to_boundary;
  // beats holding body bytes; the low bits of the span are the byte within the last beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_CHUNK_LEN_W:0] fe_span = {1'b0, fe_len} + {{(HW_CHUNK_LEN_W - HW_BEAT_W + 1) {1'b0}},
      fe_addr[HW_BEAT_W-1:0]} - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_LEFT_W-1:0] fe_beats_total = (fe_len == {HW_CHUNK_LEN_W{1'b0}}) ? {BEATS_LEFT_W{1'b0}} :
      {1'b0, fe_span[HW_CHUNK_LEN_W:HW_BEAT_W]} + 1'b1;
  wire [FIFO_W:0] fe_reserved = fe_stored_q + fe_outstanding_q;
  wire [FIFO_W:0] fe_room = FIFO_FULL - fe_reserved;
  wire fe_issue = fe_run_q && !fe_req_valid_q && (fe_beats_left_q != {BEATS_LEFT_W{1'b0}}) &&
      (fe_room >= {1'b0, fe_burst});
  wire fe_req_fire = fe_req_valid_q && rd_req_ready;
  wire fe_data_fire = rd_data_valid;
  wire fe_data_keep = fe_data_fire && !fe_discard_q;

  assign rd_req_valid = fe_req_valid_q;
  assign rd_req_addr = {fe_req_beat_q, {HW_BEAT_W{1'b0}}};
  assign rd_req_beats = fe_req_count_q;
  assign rd_data_ready = 1'b1;
  assign fe_quiet = !fe_req_valid_q && (fe_outstanding_q == {(FIFO_W + 1) {1'b0}});

  // feeder word
  wire [HW_BEAT_W:0] fe_beat_rest = BEAT_BYTES - {1'b0, fe_offset_q};
  wire [2:0] fe_take_beat = (fe_beat_rest < 7'd4) ? fe_beat_rest[2:0] : 3'd4;
  wire [2:0] fe_take = (fe_body_left_q < {{(HW_CHUNK_LEN_W - 3) {1'b0}}, fe_take_beat}) ?
      fe_body_left_q[2:0] : fe_take_beat;
  wire fe_word_load = fe_beat_valid_q && (fe_body_left_q != {HW_CHUNK_LEN_W{1'b0}}) &&
      (!fe_word_valid_q || fe_word_ready);
  wire fe_beat_done = fe_word_load && (({{(HW_BEAT_W - 2) {1'b0}}, fe_take} == fe_beat_rest) ||
      (fe_body_left_q == {{(HW_CHUNK_LEN_W - 3) {1'b0}}, fe_take}));
  wire fe_ram_read = (fe_stored_q != {(FIFO_W + 1) {1'b0}}) && (!fe_beat_valid_q || fe_beat_done) &&
      !fe_stop;
  reg [31:0] fe_word_next;
  integer j;

  always @(*) begin
    fe_word_next = 32'd0;
    for (j = 0; j < 4; j = j + 1) begin
      if (j[2:0] < fe_take) begin
        fe_word_next[j*8+:8] = fe_ram_rdata[(fe_offset_q+j[HW_BEAT_W-1:0])*8+:8];
      end
    end
  end

  // request and credit state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_run_q         <= 1'b0;
      fe_discard_q     <= 1'b0;
      fe_beat_q        <= {BEAT_ADDR_W{1'b0}};
      fe_beats_left_q  <= {BEATS_LEFT_W{1'b0}};
      fe_req_valid_q   <= 1'b0;
      fe_req_beat_q    <= {BEAT_ADDR_W{1'b0}};
      fe_req_count_q   <= {HW_RD_BEATS_W{1'b0}};
      fe_outstanding_q <= {(FIFO_W + 1) {1'b0}};
      fe_stored_q      <= {(FIFO_W + 1) {1'b0}};
      fe_wr_ptr_q      <= {FIFO_W{1'b0}};
      fe_rd_ptr_q      <= {FIFO_W{1'b0}};
    end else begin
      if (fe_start) begin
        fe_run_q        <= 1'b1;
        fe_discard_q    <= 1'b0;
        fe_beat_q       <= fe_addr[HW_ADDR_W-1:HW_BEAT_W];
        fe_beats_left_q <= fe_beats_total;
        fe_stored_q     <= {(FIFO_W + 1) {1'b0}};
        fe_wr_ptr_q     <= {FIFO_W{1'b0}};
        fe_rd_ptr_q     <= {FIFO_W{1'b0}};
      end else begin
        if (fe_stop || fe_drop) begin
          fe_run_q     <= 1'b0;
          fe_discard_q <= 1'b1;
        end
        if (fe_issue) begin
          fe_req_valid_q  <= 1'b1;
          fe_req_beat_q   <= fe_beat_q;
          fe_req_count_q  <= fe_burst;
          fe_beat_q       <= fe_beat_q + {{(BEAT_ADDR_W - HW_RD_BEATS_W) {1'b0}}, fe_burst};
          fe_beats_left_q <= fe_beats_left_q - {{(BEATS_LEFT_W - HW_RD_BEATS_W) {1'b0}}, fe_burst};
        end else if (fe_req_fire) begin
          fe_req_valid_q <= 1'b0;
        end

        // reads of a killed slot are drained by the streamer and never arrive
        if (fe_drop) begin
          fe_outstanding_q <= {(FIFO_W + 1) {1'b0}};
        end else begin
          fe_outstanding_q <= fe_outstanding_q +
              (fe_issue ? {1'b0, fe_burst} : {(FIFO_W + 1) {1'b0}}) -
              {{FIFO_W{1'b0}}, fe_data_fire};
        end

        if (fe_stop || fe_drop) begin
          fe_stored_q <= {(FIFO_W + 1) {1'b0}};
        end else begin
          fe_stored_q <= fe_stored_q + {{FIFO_W{1'b0}}, fe_data_keep} -
              {{FIFO_W{1'b0}}, fe_ram_read};
        end
        if (fe_data_keep) begin
          fe_wr_ptr_q <= fe_wr_ptr_q + 1'b1;
        end
        if (fe_ram_read) begin
          fe_rd_ptr_q <= fe_rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // feeder state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_beat_valid_q <= 1'b0;
      fe_offset_q     <= {HW_BEAT_W{1'b0}};
      fe_body_left_q  <= {HW_CHUNK_LEN_W{1'b0}};
      fe_word_valid_q <= 1'b0;
      fe_word_bytes_q <= 3'd0;
    end else if (fe_start) begin
      fe_beat_valid_q <= 1'b0;
      fe_offset_q     <= fe_addr[HW_BEAT_W-1:0];
      fe_body_left_q  <= fe_len;
      fe_word_valid_q <= 1'b0;
    end else if (fe_stop || fe_drop) begin
      fe_beat_valid_q <= 1'b0;
      fe_body_left_q  <= {HW_CHUNK_LEN_W{1'b0}};
      fe_word_valid_q <= 1'b0;
    end else begin
      if (fe_ram_read) begin
        fe_beat_valid_q <= 1'b1;
      end else if (fe_beat_done) begin
        fe_beat_valid_q <= 1'b0;
      end
      if (fe_word_load) begin
        fe_offset_q     <= fe_offset_q + {{(HW_BEAT_W - 3) {1'b0}}, fe_take};
        fe_body_left_q  <= fe_body_left_q - {{(HW_CHUNK_LEN_W - 3) {1'b0}}, fe_take};
        fe_word_valid_q <= 1'b1;
        fe_word_bytes_q <= fe_take;
      end else if (fe_word_ready) begin
        fe_word_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fe_word_load) begin
      fe_word_q <= fe_word_next;
    end
  end

  assign fe_word_valid = fe_word_valid_q;
  assign fe_word = fe_word_q;
  assign fe_word_bytes = fe_word_bytes_q;

  // input fifo storage
  hw_ram_1r1w #(
      .WIDTH (HW_DATA_W),
      .DEPTH (FIFO_BEATS),
      .ADDR_W(FIFO_W)
  ) u_in_ram (
      .clk      (clk),
      .ram_we   (fe_data_keep),
      .ram_waddr(fe_wr_ptr_q),
      .ram_wdata(rd_data),
      .ram_re   (fe_ram_read),
      .ram_raddr(fe_rd_ptr_q),
      .ram_rdata(fe_ram_rdata)
  );

endmodule
