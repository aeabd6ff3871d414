module hw_orc_sva (
    input wire clk,
    input wire rst_n,

    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire [  3:0] m_axi_awid,
    input wire [ 39:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [511:0] m_axi_wdata,
    input wire [ 63:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  3:0] m_axi_bid,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  3:0] m_axi_arid,
    input wire [ 39:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire [  3:0] m_axi_arcache,
    input wire [  2:0] m_axi_arprot,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [  3:0] m_axi_rid,
    input wire [511:0] m_axi_rdata,
    input wire [  1:0] m_axi_rresp,
    input wire         m_axi_rlast,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready
);

  `include "hw_orc_defs.vh"
  `include "hw_rec.vh"

  localparam SVA_BURST_SIZE = 3'd6;
  localparam SVA_BURST_INCR = 2'b01;
  localparam SVA_CACHE = 4'b0011;
  localparam SVA_RD_MAX_LEN = 8'd15;
  localparam SVA_WR_MAX_LEN = 8'd31;
  localparam SVA_RD_MAX_OUT = 16;
  localparam SVA_WR_MAX_OUT = 8;
  localparam SVA_QUEUE_W = 4;
  localparam SVA_QUEUE_DEPTH = 16;
  localparam SVA_RESET_SETTLE = 3;

  // handshakes
  wire sva_aw_fire = m_axi_awvalid && m_axi_awready;
  wire sva_w_fire = m_axi_wvalid && m_axi_wready;
  wire sva_b_fire = m_axi_bvalid && m_axi_bready;
  wire sva_ar_fire = m_axi_arvalid && m_axi_arready;
  wire sva_r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // cycles since reset release
  reg [1:0] sva_settle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_settle_q <= 2'd0;
    end else if (sva_settle_q != SVA_RESET_SETTLE) begin
      sva_settle_q <= sva_settle_q + 2'd1;
    end
  end

  // outstanding bursts
  reg [5:0] sva_rd_out_q;
  reg [4:0] sva_wr_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_rd_out_q <= 6'd0;
      sva_wr_out_q <= 5'd0;
    end else begin
      sva_rd_out_q <= sva_rd_out_q + {5'd0, sva_ar_fire} - {5'd0, sva_r_last_fire};
      sva_wr_out_q <= sva_wr_out_q + {4'd0, sva_aw_fire} - {4'd0, sva_b_fire};
    end
  end

  // burst queues matching each AW with its W burst
  // W may run ahead of AW, so the W side keeps its own burst lengths and the two
  // queues are compared once both sides of a burst have been seen.
  reg [7:0] sva_aw_len_q[0:SVA_QUEUE_DEPTH-1];
  reg [3:0] sva_aw_id_q[0:SVA_QUEUE_DEPTH-1];
  reg [7:0] sva_w_len_q[0:SVA_QUEUE_DEPTH-1];
  reg [HW_RING_W-1:0] sva_w_index_q[0:SVA_QUEUE_DEPTH-1];
  reg [SVA_QUEUE_W:0] sva_aw_ptr_q;
  reg [SVA_QUEUE_W:0] sva_w_ptr_q;
  reg [SVA_QUEUE_W:0] sva_cmp_ptr_q;
  reg [7:0] sva_w_beat_q;
  reg [HW_RING_W-1:0] sva_rec_index_q;
  integer sva_i;

  wire sva_w_known = sva_w_ptr_q != sva_aw_ptr_q;
  wire [7:0] sva_w_expect_len = sva_aw_len_q[sva_w_ptr_q[SVA_QUEUE_W-1:0]];
  wire sva_cmp_valid = (sva_cmp_ptr_q != sva_aw_ptr_q) && (sva_cmp_ptr_q != sva_w_ptr_q);
  wire [7:0] sva_cmp_aw_len = sva_aw_len_q[sva_cmp_ptr_q[SVA_QUEUE_W-1:0]];
  wire [7:0] sva_cmp_w_len = sva_w_len_q[sva_cmp_ptr_q[SVA_QUEUE_W-1:0]];
  wire [3:0] sva_cmp_id = sva_aw_id_q[sva_cmp_ptr_q[SVA_QUEUE_W-1:0]];
  wire [HW_RING_W-1:0] sva_cmp_index = sva_w_index_q[sva_cmp_ptr_q[SVA_QUEUE_W-1:0]];
  wire sva_cmp_record = sva_cmp_valid && (sva_cmp_id == HW_WID_RECORD);
  wire [SVA_QUEUE_W:0] sva_aw_ahead = sva_aw_ptr_q - sva_cmp_ptr_q;
  wire [SVA_QUEUE_W:0] sva_w_ahead = sva_w_ptr_q - sva_cmp_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_aw_ptr_q <= {(SVA_QUEUE_W + 1) {1'b0}};
      sva_w_ptr_q <= {(SVA_QUEUE_W + 1) {1'b0}};
      sva_cmp_ptr_q <= {(SVA_QUEUE_W + 1) {1'b0}};
      sva_w_beat_q <= 8'd0;
      sva_rec_index_q <= {HW_RING_W{1'b1}};
      for (sva_i = 0; sva_i < SVA_QUEUE_DEPTH; sva_i = sva_i + 1) begin
        sva_aw_len_q[sva_i]  <= 8'd0;
        sva_aw_id_q[sva_i]   <= 4'd0;
        sva_w_len_q[sva_i]   <= 8'd0;
        sva_w_index_q[sva_i] <= {HW_RING_W{1'b0}};
      end
    end else begin
      if (sva_aw_fire) begin
        sva_aw_len_q[sva_aw_ptr_q[SVA_QUEUE_W-1:0]] <= m_axi_awlen;
        sva_aw_id_q[sva_aw_ptr_q[SVA_QUEUE_W-1:0]] <= m_axi_awid;
        sva_aw_ptr_q <= sva_aw_ptr_q + 1'b1;
      end
      if (sva_w_fire) begin
        if (sva_w_beat_q == 8'd0) begin
          sva_w_index_q[sva_w_ptr_q[SVA_QUEUE_W-1:0]] <= m_axi_wdata[REC_ST_INDEX_LSB+:REC_ST_INDEX_W];
        end
        if (m_axi_wlast) begin
          sva_w_len_q[sva_w_ptr_q[SVA_QUEUE_W-1:0]] <= sva_w_beat_q;
          sva_w_ptr_q <= sva_w_ptr_q + 1'b1;
          sva_w_beat_q <= 8'd0;
        end else begin
          sva_w_beat_q <= sva_w_beat_q + 8'd1;
        end
      end
      if (sva_cmp_valid) begin
        sva_cmp_ptr_q <= sva_cmp_ptr_q + 1'b1;
        if (sva_cmp_id == HW_WID_RECORD) begin
          sva_rec_index_q <= sva_cmp_index;
        end
      end
    end
  end

  // manager channels hold until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ));

  // subordinate channels of the memory port, driven by the fabric
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // register bus
  a_lite_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_lite_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_lite_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // burst form
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == SVA_BURST_SIZE && m_axi_awburst == SVA_BURST_INCR
      && m_axi_awcache == SVA_CACHE && m_axi_awprot == 3'b000);

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == SVA_BURST_SIZE && m_axi_arburst == SVA_BURST_INCR
      && m_axi_arcache == SVA_CACHE && m_axi_arprot == 3'b000);

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen <= SVA_WR_MAX_LEN);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen <= SVA_RD_MAX_LEN);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> {3'd0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen} <= 9'd63);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> {3'd0, m_axi_araddr[11:6]} + {1'b0, m_axi_arlen} <= 9'd63);

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid <= HW_WID_RECORD);

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arid <= HW_CLIENT_BITMAP);

  // write bursts
  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> sva_w_beat_q <= SVA_WR_MAX_LEN);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && sva_w_known |-> m_axi_wlast == (sva_w_beat_q == sva_w_expect_len));

  a_w_len_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_cmp_valid |-> sva_cmp_w_len == sva_cmp_aw_len);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_aw_ahead <= SVA_QUEUE_DEPTH && sva_w_ahead <= SVA_QUEUE_DEPTH);

  // outstanding limits
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) sva_rd_out_q <= SVA_RD_MAX_OUT);

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_out_q <= SVA_WR_MAX_OUT);

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_rd_out_q == SVA_RD_MAX_OUT && !sva_r_last_fire |-> !sva_ar_fire);

  a_aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_wr_out_q == SVA_WR_MAX_OUT && !sva_b_fire |-> !sva_aw_fire);

  // records
  a_record_single :
  assert property (@(posedge clk) disable iff (!rst_n) sva_cmp_record |-> sva_cmp_aw_len == 8'd0);

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_cmp_record |-> sva_cmp_index == sva_rec_index_q + 1'b1);

  // quiet in reset
  // Sampled on the falling edge because flops behind the internal reset synchronizer that
  // start at a random 0 see no reset edge and are only cleared by the first rising edge.
  a_reset_quiet :
  assert property (@(negedge clk)
    !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready
      && !m_axi_rready && !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid);

  // the internal reset release takes two edges, so the ready hold starts after three
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_settle_q == SVA_RESET_SETTLE |-> m_axi_rready && m_axi_bready);

endmodule

bind hw_orc hw_orc_sva u_hw_orc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready)
);
