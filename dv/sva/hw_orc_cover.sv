module hw_job_cover (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slots_used
);

  cover_four_jobs_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) slots_used == 3'd4);

endmodule

module hw_flt_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       ob_valid,
    input wire       ob_ready,
    input wire [6:0] ob_bytes,
    input wire       ob_eoj,
    input wire [1:0] ob_width
);

  wire partial = ob_valid && ob_ready && !ob_eoj && (ob_bytes != 7'd0) && (ob_bytes < 7'd64);

  cover_partial_beat_8 :
  cover property (@(posedge clk) disable iff (!rst_n) partial && (ob_width == 2'd0));
  cover_partial_beat_16 :
  cover property (@(posedge clk) disable iff (!rst_n) partial && (ob_width == 2'd1));
  cover_partial_beat_32 :
  cover property (@(posedge clk) disable iff (!rst_n) partial && (ob_width == 2'd2));
  cover_partial_beat_64 :
  cover property (@(posedge clk) disable iff (!rst_n) partial && (ob_width == 2'd3));

endmodule

module hw_orc_cover (
    input wire clk,
    input wire rst_n,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire m_axi_rlast,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire m_axi_bvalid,
    input wire m_axi_bready
);

  localparam READS_MAX = 16;
  localparam WRITES_MAX = 8;

  int reads;
  int writes;

  // bursts outstanding at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads  <= 0;
      writes <= 0;
    end else begin
      reads <= reads + int'(m_axi_arvalid && m_axi_arready) - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes <= writes + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  cover_read_limit :
  cover property (@(posedge clk) disable iff (!rst_n) reads == READS_MAX);

  cover_write_limit :
  cover property (@(posedge clk) disable iff (!rst_n) writes == WRITES_MAX);

endmodule

bind hw_orc hw_orc_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);

bind hw_job hw_job_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .slots_used(table_slots_used)
);

// record word 0: status in [9:8], error code in [23:16]
bind hw_job hw_error_cover u_error_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(rec_valid && rec_ready && (rec_data[9:8] == 2'd1)),
    .err_code (rec_data[23:16])
);

bind hw_flt hw_flt_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .ob_valid(ob_valid),
    .ob_ready(ob_ready),
    .ob_bytes(ob_bytes),
    .ob_eoj  (ob_eoj),
    .ob_width(job_width[ob_slot*2+:2])
);
