module hw_job_wr (
    clk,
    rst_n,
    job_out_addr,
    job_out_cap,
    job_bmo_addr,
    job_bmo_en,
    job_count,
    ob_valid,
    ob_ready,
    ob_data,
    ob_bytes,
    ob_slot,
    ob_eoj,
    ob_values,
    ob_rows,
    bb_valid,
    bb_ready,
    bb_data,
    bb_bytes,
    bb_slot,
    bb_eoj,
    wr_eoj_valid,
    wr_eoj_slot,
    wr_eoj_values,
    wr_eoj_rows,
    wr_eoj_out_bytes,
    wr_eoj_bmo_bytes,
    rec_valid,
    rec_ready,
    rec_addr,
    rec_data,
    rec_slot,
    rec_done_valid,
    rec_done_slot,
    rec_done_err,
    job_kill,
    wr_busy,
    wr_err_valid,
    wr_err_slot,
    wr_err_code,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  // shared sizes, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // job configuration
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_out_addr;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_out_cap;
  input wire [HW_SLOTS*HW_ALIGN_ADDR_W-1:0] job_bmo_addr;
  input wire [HW_SLOTS-1:0] job_bmo_en;
  input wire [HW_SLOTS*HW_COUNT_W-1:0] job_count;

  // output and bitmap beats from hw_flt
  input wire ob_valid;
  output wire ob_ready;
  input wire [HW_DATA_W-1:0] ob_data;
  input wire [6:0] ob_bytes;
  input wire [HW_SLOT_W-1:0] ob_slot;
  input wire ob_eoj;
  input wire [HW_COUNT_W-1:0] ob_values;
  input wire [HW_COUNT_W-1:0] ob_rows;
  input wire bb_valid;
  output wire bb_ready;
  input wire [HW_DATA_W-1:0] bb_data;
  input wire [6:0] bb_bytes;
  input wire [HW_SLOT_W-1:0] bb_slot;
  input wire bb_eoj;

  // end of job seen by the writers, one pulse per job
  output wire wr_eoj_valid;
  output wire [HW_SLOT_W-1:0] wr_eoj_slot;
  output wire [HW_COUNT_W-1:0] wr_eoj_values;
  output wire [HW_COUNT_W-1:0] wr_eoj_rows;
  output wire [HW_COUNT_W-1:0] wr_eoj_out_bytes;
  output wire [HW_COUNT_W-1:0] wr_eoj_bmo_bytes;

  // records from the job table
  input wire rec_valid;
  output wire rec_ready;
  input wire [HW_ALIGN_ADDR_W-1:0] rec_addr;
  input wire [HW_DATA_W-1:0] rec_data;
  input wire [HW_SLOT_W-1:0] rec_slot;
  output wire rec_done_valid;
  output wire [HW_SLOT_W-1:0] rec_done_slot;
  output wire rec_done_err;

  // teardown and errors
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] wr_busy;
  output wire wr_err_valid;
  output wire [HW_SLOT_W-1:0] wr_err_slot;
  output wire [7:0] wr_err_code;

  // memory write channels
  output wire [3:0] m_axi_awid;
  output wire [39:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [511:0] m_axi_wdata;
  output wire [63:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  localparam OUT_HALF_BEATS = 32;
  localparam OUT_HALF_W = 5;
  localparam BMP_HALF_BEATS = 8;
  localparam BMP_HALF_W = 3;
  localparam ENTRY_W = HW_DATA_W + HW_STRB_W;
  localparam BB_W = HW_DATA_W + 7 + HW_SLOT_W + 1;
  localparam OB_W = BB_W + 2 * HW_COUNT_W;

  integer i;
  genvar g;

  // bitmap window per slot, ceil(count / 8) bytes when written
  // the window lags the count by a cycle, far less than a job's first bitmap beat takes to arrive
  reg [HW_COUNT_W-1:0] wr_bmo_window_q[0:HW_SLOTS-1];
  wire [HW_SLOTS*HW_COUNT_W-1:0] wr_bmo_window;

  generate
    for (g = 0; g < HW_SLOTS; g = g + 1) begin : g_window
      wire [HW_COUNT_W-1:0] count = job_count[g*HW_COUNT_W+:HW_COUNT_W];
      wire [HW_COUNT_W-1:0] bytes = {3'b000, count[HW_COUNT_W-1:3]}
          + {{(HW_COUNT_W - 1) {1'b0}}, (|count[2:0])};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_bmo_window_q[g] <= {HW_COUNT_W{1'b0}};
        end else begin
          wr_bmo_window_q[g] <= job_bmo_en[g] ? bytes : {HW_COUNT_W{1'b0}};
        end
      end

      assign wr_bmo_window[g*HW_COUNT_W+:HW_COUNT_W] = wr_bmo_window_q[g];
    end
  endgenerate

  // input slices, so that the readies to hw_flt come from flops
  wire wr_ob_valid;
  wire wr_ob_ready;
  wire [HW_DATA_W-1:0] wr_ob_data;
  wire [6:0] wr_ob_bytes;
  wire [HW_SLOT_W-1:0] wr_ob_slot;
  wire wr_ob_eoj;
  wire [HW_COUNT_W-1:0] wr_ob_values;
  wire [HW_COUNT_W-1:0] wr_ob_rows;
  wire wr_bb_valid;
  wire wr_bb_ready;
  wire [HW_DATA_W-1:0] wr_bb_data;
  wire [6:0] wr_bb_bytes;
  wire [HW_SLOT_W-1:0] wr_bb_slot;
  wire wr_bb_eoj;
  wire [HW_SLOTS-1:0] wr_ob_busy;
  wire [HW_SLOTS-1:0] wr_bb_busy;

  hw_job_slice #(
      .WIDTH(OB_W)
  ) u_ob_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ob_valid),
      .in_ready  (ob_ready),
      .in_data   ({ob_data, ob_bytes, ob_eoj, ob_values, ob_rows, ob_slot}),
      .out_valid (wr_ob_valid),
      .out_ready (wr_ob_ready),
      .out_data  ({wr_ob_data, wr_ob_bytes, wr_ob_eoj, wr_ob_values, wr_ob_rows, wr_ob_slot}),
      .slice_busy(wr_ob_busy)
  );

  hw_job_slice #(
      .WIDTH(BB_W)
  ) u_bb_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (bb_valid),
      .in_ready  (bb_ready),
      .in_data   ({bb_data, bb_bytes, bb_eoj, bb_slot}),
      .out_valid (wr_bb_valid),
      .out_ready (wr_bb_ready),
      .out_data  ({wr_bb_data, wr_bb_bytes, wr_bb_eoj, wr_bb_slot}),
      .slice_busy(wr_bb_busy)
  );

  // output buffer
  wire wr_out_eoj_valid;
  wire [HW_SLOT_W-1:0] wr_out_eoj_slot;
  wire [HW_COUNT_W-1:0] wr_out_eoj_bytes;
  wire wr_out_ovf_valid;
  wire [HW_SLOT_W-1:0] wr_out_ovf_slot;
  wire wr_out_burst_valid;
  wire wr_out_burst_ready;
  wire [HW_ALIGN_ADDR_W-1:0] wr_out_burst_addr;
  wire [OUT_HALF_W:0] wr_out_burst_beats;
  wire [HW_SLOT_W-1:0] wr_out_burst_slot;
  wire wr_out_burst_half;
  wire wr_out_drain_en;
  wire wr_out_drain_half;
  wire [OUT_HALF_W-1:0] wr_out_drain_index;
  wire [ENTRY_W-1:0] wr_out_drain_data;
  wire wr_out_release_valid;
  wire wr_out_release_half;
  wire [HW_SLOTS-1:0] wr_out_busy;

  hw_job_wbuf #(
      .HALF_BEATS    (OUT_HALF_BEATS),
      .HALF_W        (OUT_HALF_W),
      .CHECK_OVERFLOW(1)
  ) u_obuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_base     (job_out_addr),
      .job_window   (job_out_cap),
      .job_enable   ({HW_SLOTS{1'b1}}),
      .job_kill     (job_kill),
      .in_valid     (wr_ob_valid),
      .in_ready     (wr_ob_ready),
      .in_data      (wr_ob_data),
      .in_bytes     (wr_ob_bytes),
      .in_slot      (wr_ob_slot),
      .in_eoj       (wr_ob_eoj),
      .eoj_valid    (wr_out_eoj_valid),
      .eoj_slot     (wr_out_eoj_slot),
      .eoj_bytes    (wr_out_eoj_bytes),
      .ovf_valid    (wr_out_ovf_valid),
      .ovf_slot     (wr_out_ovf_slot),
      .burst_valid  (wr_out_burst_valid),
      .burst_ready  (wr_out_burst_ready),
      .burst_addr   (wr_out_burst_addr),
      .burst_beats  (wr_out_burst_beats),
      .burst_slot   (wr_out_burst_slot),
      .burst_half   (wr_out_burst_half),
      .drain_en     (wr_out_drain_en),
      .drain_half   (wr_out_drain_half),
      .drain_index  (wr_out_drain_index),
      .drain_data   (wr_out_drain_data),
      .release_valid(wr_out_release_valid),
      .release_half (wr_out_release_half),
      .buf_busy     (wr_out_busy)
  );

  // bitmap buffer
  wire wr_bmp_eoj_valid;
  wire [HW_SLOT_W-1:0] wr_bmp_eoj_slot;
  wire wr_bmp_burst_valid;
  wire wr_bmp_burst_ready;
  wire [HW_ALIGN_ADDR_W-1:0] wr_bmp_burst_addr;
  wire [BMP_HALF_W:0] wr_bmp_burst_beats;
  wire [HW_SLOT_W-1:0] wr_bmp_burst_slot;
  wire wr_bmp_burst_half;
  wire wr_bmp_drain_en;
  wire wr_bmp_drain_half;
  wire [BMP_HALF_W-1:0] wr_bmp_drain_index;
  wire [ENTRY_W-1:0] wr_bmp_drain_data;
  wire wr_bmp_release_valid;
  wire wr_bmp_release_half;
  wire [HW_SLOTS-1:0] wr_bmp_busy;

  // the bitmap needs no byte count or overflow report, its window is fixed by the count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HW_COUNT_W-1:0] wr_bmp_eoj_bytes;
  wire wr_bmp_ovf_valid;
  wire [HW_SLOT_W-1:0] wr_bmp_ovf_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  hw_job_wbuf #(
      .HALF_BEATS    (BMP_HALF_BEATS),
      .HALF_W        (BMP_HALF_W),
      .CHECK_OVERFLOW(0)
  ) u_bbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_base     (job_bmo_addr),
      .job_window   (wr_bmo_window),
      .job_enable   (job_bmo_en),
      .job_kill     (job_kill),
      .in_valid     (wr_bb_valid),
      .in_ready     (wr_bb_ready),
      .in_data      (wr_bb_data),
      .in_bytes     (wr_bb_bytes),
      .in_slot      (wr_bb_slot),
      .in_eoj       (wr_bb_eoj),
      .eoj_valid    (wr_bmp_eoj_valid),
      .eoj_slot     (wr_bmp_eoj_slot),
      .eoj_bytes    (wr_bmp_eoj_bytes),
      .ovf_valid    (wr_bmp_ovf_valid),
      .ovf_slot     (wr_bmp_ovf_slot),
      .burst_valid  (wr_bmp_burst_valid),
      .burst_ready  (wr_bmp_burst_ready),
      .burst_addr   (wr_bmp_burst_addr),
      .burst_beats  (wr_bmp_burst_beats),
      .burst_slot   (wr_bmp_burst_slot),
      .burst_half   (wr_bmp_burst_half),
      .drain_en     (wr_bmp_drain_en),
      .drain_half   (wr_bmp_drain_half),
      .drain_index  (wr_bmp_drain_index),
      .drain_data   (wr_bmp_drain_data),
      .release_valid(wr_bmp_release_valid),
      .release_half (wr_bmp_release_half),
      .buf_busy     (wr_bmp_busy)
  );

  // write channels
  wire wr_berr_valid;
  wire [HW_SLOT_W-1:0] wr_berr_slot;
  wire [HW_SLOTS-1:0] wr_mux_busy;

  hw_job_wmux u_wmux (
      .clk              (clk),
      .rst_n            (rst_n),
      .out_burst_valid  (wr_out_burst_valid),
      .out_burst_ready  (wr_out_burst_ready),
      .out_burst_addr   (wr_out_burst_addr),
      .out_burst_beats  (wr_out_burst_beats),
      .out_burst_slot   (wr_out_burst_slot),
      .out_burst_half   (wr_out_burst_half),
      .out_drain_en     (wr_out_drain_en),
      .out_drain_half   (wr_out_drain_half),
      .out_drain_index  (wr_out_drain_index),
      .out_drain_data   (wr_out_drain_data),
      .out_release_valid(wr_out_release_valid),
      .out_release_half (wr_out_release_half),
      .bmp_burst_valid  (wr_bmp_burst_valid),
      .bmp_burst_ready  (wr_bmp_burst_ready),
      .bmp_burst_addr   (wr_bmp_burst_addr),
      .bmp_burst_beats  (wr_bmp_burst_beats),
      .bmp_burst_slot   (wr_bmp_burst_slot),
      .bmp_burst_half   (wr_bmp_burst_half),
      .bmp_drain_en     (wr_bmp_drain_en),
      .bmp_drain_half   (wr_bmp_drain_half),
      .bmp_drain_index  (wr_bmp_drain_index),
      .bmp_drain_data   (wr_bmp_drain_data),
      .bmp_release_valid(wr_bmp_release_valid),
      .bmp_release_half (wr_bmp_release_half),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_addr         (rec_addr),
      .rec_data         (rec_data),
      .rec_slot         (rec_slot),
      .rec_done_valid   (rec_done_valid),
      .rec_done_slot    (rec_done_slot),
      .rec_done_err     (rec_done_err),
      .berr_valid       (wr_berr_valid),
      .berr_slot        (wr_berr_slot),
      .mux_busy         (wr_mux_busy),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // end of job per slot, reported once output and bitmap have both passed
  wire wr_ob_end = wr_ob_valid && wr_ob_ready && wr_ob_eoj && !job_kill[wr_ob_slot];
  reg [HW_SLOTS-1:0] wr_ob_done_q;
  reg [HW_SLOTS-1:0] wr_bb_done_q;
  reg [HW_COUNT_W-1:0] wr_values_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] wr_rows_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] wr_out_bytes_q[0:HW_SLOTS-1];
  wire [HW_SLOTS-1:0] wr_eoj_due = wr_ob_done_q & (wr_bb_done_q | ~job_bmo_en);
  wire [HW_SLOTS-1:0] wr_eoj_pick = wr_eoj_due & (~wr_eoj_due + 1'b1);
  reg [HW_SLOT_W-1:0] wr_eoj_pick_slot;

  always @(*) begin
    wr_eoj_pick_slot = {HW_SLOT_W{1'b0}};
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      if (wr_eoj_pick[i]) begin
        wr_eoj_pick_slot = wr_eoj_pick_slot | i[HW_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ob_done_q <= {HW_SLOTS{1'b0}};
      wr_bb_done_q <= {HW_SLOTS{1'b0}};
    end else begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        if (job_kill[i] || wr_eoj_pick[i]) begin
          wr_ob_done_q[i] <= 1'b0;
          wr_bb_done_q[i] <= 1'b0;
        end else begin
          if (wr_out_eoj_valid && (wr_out_eoj_slot == i[HW_SLOT_W-1:0])) begin
            wr_ob_done_q[i] <= 1'b1;
          end
          if (wr_bmp_eoj_valid && (wr_bmp_eoj_slot == i[HW_SLOT_W-1:0])) begin
            wr_bb_done_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      if (wr_ob_end && (wr_ob_slot == i[HW_SLOT_W-1:0])) begin
        wr_values_q[i] <= wr_ob_values;
        wr_rows_q[i]   <= wr_ob_rows;
      end
      if (wr_out_eoj_valid && (wr_out_eoj_slot == i[HW_SLOT_W-1:0])) begin
        wr_out_bytes_q[i] <= wr_out_eoj_bytes;
      end
    end
  end

  reg wr_eoj_valid_q;
  reg [HW_SLOT_W-1:0] wr_eoj_slot_q;
  reg [HW_COUNT_W-1:0] wr_eoj_values_q;
  reg [HW_COUNT_W-1:0] wr_eoj_rows_q;
  reg [HW_COUNT_W-1:0] wr_eoj_out_bytes_q;
  reg [HW_COUNT_W-1:0] wr_eoj_bmo_bytes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_eoj_valid_q <= 1'b0;
      wr_eoj_slot_q  <= {HW_SLOT_W{1'b0}};
    end else begin
      wr_eoj_valid_q <= |wr_eoj_due;
      wr_eoj_slot_q  <= wr_eoj_pick_slot;
    end
  end

  always @(posedge clk) begin
    if (|wr_eoj_due) begin
      wr_eoj_values_q    <= wr_values_q[wr_eoj_pick_slot];
      wr_eoj_rows_q      <= wr_rows_q[wr_eoj_pick_slot];
      wr_eoj_out_bytes_q <= wr_out_bytes_q[wr_eoj_pick_slot];
      wr_eoj_bmo_bytes_q <= wr_bmo_window_q[wr_eoj_pick_slot];
    end
  end

  assign wr_eoj_valid = wr_eoj_valid_q;
  assign wr_eoj_slot = wr_eoj_slot_q;
  assign wr_eoj_values = wr_eoj_values_q;
  assign wr_eoj_rows = wr_eoj_rows_q;
  assign wr_eoj_out_bytes = wr_eoj_out_bytes_q;
  assign wr_eoj_bmo_bytes = wr_eoj_bmo_bytes_q;

  // errors, a response error first and overflows held until sent
  reg [HW_SLOTS-1:0] wr_ovf_pending_q;
  wire [HW_SLOTS-1:0] wr_ovf_pick = wr_ovf_pending_q & (~wr_ovf_pending_q + 1'b1);
  reg [HW_SLOT_W-1:0] wr_ovf_pick_slot;
  wire wr_ovf_send = !wr_berr_valid && (|wr_ovf_pending_q);

  always @(*) begin
    wr_ovf_pick_slot = {HW_SLOT_W{1'b0}};
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      if (wr_ovf_pick[i]) begin
        wr_ovf_pick_slot = wr_ovf_pick_slot | i[HW_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ovf_pending_q <= {HW_SLOTS{1'b0}};
    end else begin
      for (i = 0; i < HW_SLOTS; i = i + 1) begin
        if (wr_out_ovf_valid && (wr_out_ovf_slot == i[HW_SLOT_W-1:0])) begin
          wr_ovf_pending_q[i] <= 1'b1;
        end else if (wr_ovf_send && wr_ovf_pick[i]) begin
          wr_ovf_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  reg wr_err_valid_q;
  reg [HW_SLOT_W-1:0] wr_err_slot_q;
  reg [ERR_CODE_W-1:0] wr_err_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_valid_q <= 1'b0;
      wr_err_slot_q  <= {HW_SLOT_W{1'b0}};
      wr_err_code_q  <= ERR_NONE;
    end else begin
      wr_err_valid_q <= wr_berr_valid || wr_ovf_send;
      if (wr_berr_valid) begin
        wr_err_slot_q <= wr_berr_slot;
        wr_err_code_q <= ERR_BUS_WRITE;
      end else if (wr_ovf_send) begin
        wr_err_slot_q <= wr_ovf_pick_slot;
        wr_err_code_q <= ERR_OUT_OVERFLOW;
      end
    end
  end

  assign wr_err_valid = wr_err_valid_q;
  assign wr_err_slot  = wr_err_slot_q;
  assign wr_err_code  = wr_err_code_q;

  // a write error on its way to the job table keeps the slot busy, so a draining job cannot
  // be latched done in the cycles between its last B response and the error report
  reg [HW_SLOTS-1:0] wr_err_busy;

  always @(*) begin
    for (i = 0; i < HW_SLOTS; i = i + 1) begin
      wr_err_busy[i] = (wr_berr_valid && (wr_berr_slot == i[HW_SLOT_W-1:0])) ||
          (wr_err_valid_q && (wr_err_slot_q == i[HW_SLOT_W-1:0]));
    end
  end

  assign wr_busy = wr_ob_busy | wr_bb_busy | wr_out_busy | wr_bmp_busy | wr_mux_busy | wr_ob_done_q |
      wr_bb_done_q | wr_err_busy;

endmodule
