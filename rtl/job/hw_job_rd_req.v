module hw_job_rd_req (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_bmi_open,
    job_kill,
    rd_req_busy,
    rd_lnd_alloc,
    rd_release,
    rd_release_client,
    rd_alloc,
    rd_alloc_grant,
    rd_alloc_set,
    rd_alloc_land,
    rd_alloc_client,
    rd_alloc_job,
    rd_alloc_beats,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAND_SLOTS = 16;
  localparam LAND_W = 4;
  localparam LAND_BEATS_W = 5;
  localparam CLASS_W = 5;
  localparam STREAM_MAX = 12;
  localparam ENGINE_RESERVE = 2;
  localparam AR_FIFO_W = HW_ID_W + HW_ALIGN_ADDR_W + 4;
  localparam REQ_W = HW_ALIGN_ADDR_W + HW_RD_BEATS_W + HW_SLOT_W;
  localparam AXI_SIZE_BEAT = 3'd6;
  localparam AXI_BURST_INCR = 2'b01;
  localparam AXI_CACHE_MODIFIABLE = 4'b0011;

  input wire clk;
  input wire rst_n;

  // clients
  input wire [HW_CLIENTS-1:0] rd_req_valid;
  output wire [HW_CLIENTS-1:0] rd_req_ready;
  input wire [HW_CLIENTS*HW_ADDR_W-1:0] rd_req_addr;
  input wire [HW_CLIENTS*HW_RD_BEATS_W-1:0] rd_req_beats;
  input wire [HW_CLIENTS*HW_SLOT_W-1:0] rd_req_slot;
  input wire [HW_SLOTS-1:0] rd_bmi_open;
  input wire [HW_SLOTS-1:0] job_kill;
  output reg [HW_SLOTS-1:0] rd_req_busy;

  // landing slots
  input wire [LAND_SLOTS-1:0] rd_lnd_alloc;
  input wire rd_release;
  input wire [HW_CLIENT_W-1:0] rd_release_client;
  output wire rd_alloc;
  output wire [HW_CLIENTS-1:0] rd_alloc_grant;
  output wire [LAND_SLOTS-1:0] rd_alloc_set;
  output reg [LAND_W-1:0] rd_alloc_land;
  output wire [HW_CLIENT_W-1:0] rd_alloc_client;
  output wire [HW_SLOT_W-1:0] rd_alloc_job;
  output wire [LAND_BEATS_W-1:0] rd_alloc_beats;

  // memory read address channel
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  integer i;
  integer c;
  genvar g;

  // landing slots held per class
  reg [CLASS_W-1:0] rd_stream_held_q;
  reg [CLASS_W-1:0] rd_engine_held_q;
  reg [CLASS_W-1:0] rd_bitmap_held_q;
  wire [CLASS_W-1:0] rd_held_total;
  wire [CLASS_W-1:0] rd_engine_reserve;
  wire [CLASS_W-1:0] rd_bitmap_reserve;
  wire rd_stream_ok;
  wire rd_engine_ok;
  wire rd_bitmap_ok;

  assign rd_held_total = rd_stream_held_q + rd_engine_held_q + rd_bitmap_held_q;
  assign rd_engine_reserve = (rd_engine_held_q < ENGINE_RESERVE) ?
      ENGINE_RESERVE[CLASS_W-1:0] - rd_engine_held_q : {CLASS_W{1'b0}};
  assign rd_bitmap_reserve = {{(CLASS_W - 1) {1'b0}}, (rd_bitmap_held_q == {CLASS_W{1'b0}})};
  assign rd_stream_ok = (rd_stream_held_q < STREAM_MAX) &&
      (rd_held_total + rd_engine_reserve + rd_bitmap_reserve < LAND_SLOTS);
  assign rd_engine_ok = (rd_held_total + rd_bitmap_reserve < LAND_SLOTS);
  assign rd_bitmap_ok = (rd_held_total + rd_engine_reserve < LAND_SLOTS);

  // request slices, so that a client's ready comes from a flop
  wire [HW_CLIENTS-1:0] rd_held_valid;
  wire [HW_CLIENTS*HW_ALIGN_ADDR_W-1:0] rd_held_addr;
  wire [HW_CLIENTS*HW_RD_BEATS_W-1:0] rd_held_beats;
  wire [HW_CLIENTS*HW_SLOT_W-1:0] rd_held_slot;
  wire [HW_CLIENTS*HW_SLOTS-1:0] rd_held_busy;
  wire [HW_CLIENTS-1:0] rd_req_grant;

  // addresses are beat aligned, so the low bits are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_CLIENTS*HW_ADDR_W-1:0] rd_req_addr_all = rd_req_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (g = 0; g < HW_CLIENTS; g = g + 1) begin : g_slice
      hw_job_slice #(
          .WIDTH(REQ_W)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rd_req_valid[g]),
          .in_ready(rd_req_ready[g]),
          .in_data({
            rd_req_addr_all[g*HW_ADDR_W+HW_BEAT_W+:HW_ALIGN_ADDR_W],
            rd_req_beats[g*HW_RD_BEATS_W+:HW_RD_BEATS_W],
            rd_req_slot[g*HW_SLOT_W+:HW_SLOT_W]
          }),
          .out_valid(rd_held_valid[g]),
          .out_ready(rd_req_grant[g]),
          .out_data({
            rd_held_addr[g*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W],
            rd_held_beats[g*HW_RD_BEATS_W+:HW_RD_BEATS_W],
            rd_held_slot[g*HW_SLOT_W+:HW_SLOT_W]
          }),
          .slice_busy(rd_held_busy[g*HW_SLOTS+:HW_SLOTS])
      );
    end
  endgenerate

  always @(*) begin
    rd_req_busy = {HW_SLOTS{1'b0}};
    for (c = 0; c < HW_CLIENTS; c = c + 1) begin
      rd_req_busy = rd_req_busy | rd_held_busy[c*HW_SLOTS+:HW_SLOTS];
    end
  end

  // request arbitration over the slices
  wire [HW_CLIENTS-1:0] rd_req_killed;
  wire [HW_CLIENTS-1:0] rd_req_class_ok;
  wire [HW_CLIENTS-1:0] rd_req_elig;
  wire rd_ar_fifo_ready;

  generate
    for (g = 0; g < HW_CLIENTS; g = g + 1) begin : g_req
      wire [HW_SLOT_W-1:0] req_slot = rd_held_slot[g*HW_SLOT_W+:HW_SLOT_W];
      assign rd_req_killed[g] = job_kill[req_slot];
      if (g == HW_CLIENT_STREAM) begin : g_stream
        assign rd_req_class_ok[g] = rd_stream_ok;
      end else if (g == HW_CLIENT_BITMAP) begin : g_bitmap
        assign rd_req_class_ok[g] = rd_bitmap_ok && rd_bmi_open[req_slot];
      end else begin : g_engine
        assign rd_req_class_ok[g] = rd_engine_ok;
      end
      assign rd_req_elig[g] = rd_held_valid[g] &&
          (rd_req_killed[g] || (rd_req_class_ok[g] && rd_ar_fifo_ready));
    end
  endgenerate

  hw_job_rr #(
      .WIDTH(HW_CLIENTS)
  ) u_req_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .rr_request(rd_req_elig),
      .rr_advance(1'b1),
      .rr_grant  (rd_req_grant)
  );

  reg [HW_CLIENT_W-1:0] rd_req_client;
  reg [HW_ALIGN_ADDR_W-1:0] rd_req_addr_sel;
  reg [HW_RD_BEATS_W-1:0] rd_req_beats_sel;
  reg [HW_SLOT_W-1:0] rd_req_slot_sel;
  reg rd_req_killed_sel;

  always @(*) begin
    rd_req_client = {HW_CLIENT_W{1'b0}};
    rd_req_addr_sel = {HW_ALIGN_ADDR_W{1'b0}};
    rd_req_beats_sel = {HW_RD_BEATS_W{1'b0}};
    rd_req_slot_sel = {HW_SLOT_W{1'b0}};
    rd_req_killed_sel = 1'b0;
    for (c = 0; c < HW_CLIENTS; c = c + 1) begin
      if (rd_req_grant[c]) begin
        rd_req_client = rd_req_client | c[HW_CLIENT_W-1:0];
        rd_req_addr_sel = rd_req_addr_sel | rd_held_addr[c*HW_ALIGN_ADDR_W+:HW_ALIGN_ADDR_W];
        rd_req_beats_sel = rd_req_beats_sel | rd_held_beats[c*HW_RD_BEATS_W+:HW_RD_BEATS_W];
        rd_req_slot_sel = rd_req_slot_sel | rd_held_slot[c*HW_SLOT_W+:HW_SLOT_W];
        rd_req_killed_sel = rd_req_killed_sel | rd_req_killed[c];
      end
    end
  end

  // requests of a killed slot are taken and dropped
  assign rd_alloc = (|rd_req_grant) && !rd_req_killed_sel;

  // first free landing slot
  wire [LAND_SLOTS-1:0] rd_lnd_free = ~rd_lnd_alloc;
  wire [LAND_SLOTS-1:0] rd_lnd_first = rd_lnd_free & (~rd_lnd_free + 1'b1);

  always @(*) begin
    rd_alloc_land = {LAND_W{1'b0}};
    for (i = 0; i < LAND_SLOTS; i = i + 1) begin
      if (rd_lnd_first[i]) begin
        rd_alloc_land = rd_alloc_land | i[LAND_W-1:0];
      end
    end
  end

  // read address slice, so that the channel is driven from flops
  wire rd_ar_valid;
  wire [AR_FIFO_W-1:0] rd_ar_data;
  wire [AR_FIFO_W-1:0] rd_ar_entry;
  wire [3:0] rd_req_len = rd_req_beats_sel[3:0] - 4'd1;

  assign rd_ar_entry = {rd_req_client, rd_req_addr_sel, rd_req_len};

  hw_skid #(
      .WIDTH(AR_FIFO_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_alloc),
      .in_ready (rd_ar_fifo_ready),
      .in_data  (rd_ar_entry),
      .out_valid(rd_ar_valid),
      .out_ready(m_axi_arready),
      .out_data (rd_ar_data)
  );

  assign m_axi_arid = rd_ar_data[AR_FIFO_W-1-:HW_ID_W];
  assign m_axi_araddr = {rd_ar_data[4+:HW_ALIGN_ADDR_W], {HW_BEAT_W{1'b0}}};
  assign m_axi_arlen = {4'd0, rd_ar_data[3:0]};
  assign m_axi_arsize = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = rd_ar_valid;

  // landing slot taken
  assign rd_alloc_grant = rd_req_grant;
  assign rd_alloc_set = rd_alloc ? rd_lnd_first : {LAND_SLOTS{1'b0}};
  assign rd_alloc_client = rd_req_client;
  assign rd_alloc_job = rd_req_slot_sel;
  assign rd_alloc_beats = rd_req_beats_sel;

  // class counts, one release per cycle
  wire rd_release_stream = rd_release && (rd_release_client == HW_CLIENT_STREAM);
  wire rd_release_bitmap = rd_release && (rd_release_client == HW_CLIENT_BITMAP);
  wire rd_release_engine = rd_release && !rd_release_stream && !rd_release_bitmap;
  wire rd_alloc_stream = rd_alloc && (rd_req_client == HW_CLIENT_STREAM);
  wire rd_alloc_bitmap = rd_alloc && (rd_req_client == HW_CLIENT_BITMAP);
  wire rd_alloc_engine = rd_alloc && !rd_alloc_stream && !rd_alloc_bitmap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stream_held_q <= {CLASS_W{1'b0}};
      rd_engine_held_q <= {CLASS_W{1'b0}};
      rd_bitmap_held_q <= {CLASS_W{1'b0}};
    end else begin
      rd_stream_held_q <= rd_stream_held_q + {{(CLASS_W - 1) {1'b0}}, rd_alloc_stream}
          - {{(CLASS_W - 1) {1'b0}}, rd_release_stream};
      rd_engine_held_q <= rd_engine_held_q + {{(CLASS_W - 1) {1'b0}}, rd_alloc_engine}
          - {{(CLASS_W - 1) {1'b0}}, rd_release_engine};
      rd_bitmap_held_q <= rd_bitmap_held_q + {{(CLASS_W - 1) {1'b0}}, rd_alloc_bitmap}
          - {{(CLASS_W - 1) {1'b0}}, rd_release_bitmap};
    end
  end

endmodule
