module hw_job_rd_sva (
    input wire clk,
    input wire rst_n,
    input wire [9:0] rd_req_valid,
    input wire [9:0] rd_req_ready,
    input wire [399:0] rd_req_addr,
    input wire [49:0] rd_req_beats,
    input wire [19:0] rd_req_slot,
    input wire [9:0] rd_data_valid,
    input wire [9:0] rd_data_ready,
    input wire [511:0] rd_data,
    input wire rd_data_last,
    input wire [3:0] rd_bmi_open,
    input wire [3:0] job_kill,
    input wire [3:0] job_kill_next,
    input wire [3:0] m_axi_arid,
    input wire [39:0] m_axi_araddr,
    input wire [7:0] m_axi_arlen,
    input wire [2:0] m_axi_arsize,
    input wire [1:0] m_axi_arburst,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [3:0] m_axi_rid,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [15:0] lnd_alloc,
    input wire [63:0] lnd_client,
    input wire [4:0] stream_held,
    input wire [4:0] engine_held,
    input wire [4:0] bitmap_held,
    input wire ram_write,
    input wire ram_read,
    input wire ar_push,
    input wire ar_push_ready,
    input wire [9:0] arr_pop,
    input wire [9:0] arr_valid,
    input wire [9:0] del_pop,
    input wire [9:0] del_valid,
    input wire [9:0] order_push,
    input wire [9:0] arr_push_ready,
    input wire [9:0] del_push_ready,
    input wire outq_push,
    input wire outq_push_ready,
    input wire [1:0] out_job,
    input wire r_valid,
    input wire r_id_ok,
    input wire [9:0] held_valid,
    input wire [19:0] held_slot,
    input wire [9:0] grant,
    input wire [3:0] rd_busy
);

  localparam CLIENTS = 10;
  localparam LAND_SLOTS = 16;
  localparam STREAM_MAX = 12;
  localparam MAX_READS = 16;

  // previous-cycle payloads
  reg [ 51:0] ar_payload_q;
  reg [512:0] data_payload_q;

  always @(posedge clk) begin
    ar_payload_q   <= {m_axi_arid, m_axi_araddr, m_axi_arlen};
    data_payload_q <= {rd_data, rd_data_last};
  end

  // the job table raises a kill only after announcing it on job_kill_next
  reg [3:0] kill_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_next_q <= 4'd0;
    end else begin
      kill_next_q <= job_kill_next;
    end
  end

  kill_announced :
  assert property (@(posedge clk) disable iff (!rst_n) (job_kill & ~kill_next_q) == 4'd0);

  kill_next_held :
  assert property (@(posedge clk) disable iff (!rst_n) (job_kill & ~job_kill_next) == 4'd0);

  // address channel
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> ({m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_payload_q));

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arlen < 8'd16) && (m_axi_araddr[5:0] == 6'd0)
      && (m_axi_arsize == 3'd6) && (m_axi_arburst == 2'b01) && (m_axi_arid < 4'd10));

  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:6]} + m_axi_arlen[6:0]) < 7'd64);

  // read data channel
  r_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n ##1 rst_n |-> m_axi_rready);

  r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid < 4'd10);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_id_ok);

  // outstanding reads
  reg [5:0] reads_q;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= 6'd0;
    end else begin
      reads_q <= reads_q + {5'd0, ar_fire} - {5'd0, r_end};
    end
  end

  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= MAX_READS);

  // client requests
  genvar g;
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_client
      wire [39:0] addr = rd_req_addr[g*40+:40];
      wire [ 4:0] beats = rd_req_beats[g*5+:5];
      wire [ 1:0] slot = rd_req_slot[g*2+:2];
      reg  [46:0] request_q;

      always @(posedge clk) begin
        request_q <= {addr, beats, slot};
      end

      req_shape :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[g] |-> (beats >= 5'd1) && (beats <= 5'd16) && (addr[5:0] == 6'd0)
          && ({1'b0, addr[11:6]} + {2'b0, beats} <= 7'd64));

      // hw_chk and the bitmap reader drop a request at the edge that sees its job's kill
      if ((g == 0) || (g == 9)) begin : g_withdraw
        req_hold :
        assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[g] && !rd_req_ready[g] && !job_kill[slot] |=> rd_req_valid[g]);

        req_stable :
        assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[g] && !rd_req_ready[g] && !job_kill[slot] |=> ({addr, beats, slot} == request_q));
      end else begin : g_engine
        // the engines hold every request through a kill
        req_hold :
        assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[g] && !rd_req_ready[g] |=> rd_req_valid[g]);

        req_stable :
        assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[g] && !rd_req_ready[g] |=> ({addr, beats, slot} == request_q));
      end

      grant_held :
      assert property (@(posedge clk) disable iff (!rst_n) grant[g] |-> held_valid[g]);

      // a held request keeps its job slot busy until it is granted
      held_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
        held_valid[g] |-> rd_busy[held_slot[g*2+:2]]);

      // the output register gives up a beat whose job has its kill announced
      data_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[g] && !rd_data_ready[g] && !job_kill_next[out_job] |=>
          rd_data_valid[g] && ({rd_data, rd_data_last} == data_payload_q));

      if (g == 9) begin : g_bitmap
        bitmap_open :
        assert property (@(posedge clk) disable iff (!rst_n)
          grant[g] |-> rd_bmi_open[held_slot[g*2+:2]] || job_kill[held_slot[g*2+:2]]);
      end
    end
  endgenerate

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  data_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_data_valid));

  data_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (|rd_data_valid) |-> !job_kill[out_job]);

  // landing slot classes
  function automatic [4:0] count_class(input [15:0] alloc, input [63:0] client, input [1:0] cls);
    integer i;
    reg [3:0] id;
    reg [1:0] k;
    begin
      count_class = 5'd0;
      for (i = 0; i < LAND_SLOTS; i = i + 1) begin
        id = client[i*4+:4];
        k  = (id == 4'd0) ? 2'd0 : (id == 4'd9) ? 2'd2 : 2'd1;
        if (alloc[i] && (k == cls)) begin
          count_class = count_class + 5'd1;
        end
      end
    end
  endfunction

  wire [4:0] engine_reserve = (engine_held < 5'd2) ? 5'd2 - engine_held : 5'd0;
  wire [4:0] bitmap_reserve = (bitmap_held == 5'd0) ? 5'd1 : 5'd0;

  class_stream_max :
  assert property (@(posedge clk) disable iff (!rst_n) stream_held <= STREAM_MAX);

  class_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_held + engine_held + bitmap_held + engine_reserve + bitmap_reserve <= LAND_SLOTS);

  class_count :
  assert property (@(posedge clk) disable iff (!rst_n) (stream_held == count_class(
      lnd_alloc, lnd_client, 2'd0
  )) && (engine_held == count_class(
      lnd_alloc, lnd_client, 2'd1
  )) && (bitmap_held == count_class(
      lnd_alloc, lnd_client, 2'd2
  )));

  // landing ram port
  ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ram_read));

  // queues
  ar_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> ar_push_ready);

  order_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((order_push & ~arr_push_ready) | (order_push & ~del_push_ready)) == 10'd0);

  order_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((arr_pop & ~arr_valid) | (del_pop & ~del_valid)) == 10'd0);

  outq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) outq_push |-> outq_push_ready);

endmodule

bind hw_job_rd hw_job_rd_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_addr(rd_req_addr),
    .rd_req_beats(rd_req_beats),
    .rd_req_slot(rd_req_slot),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data(rd_data),
    .rd_data_last(rd_data_last),
    .rd_bmi_open(rd_bmi_open),
    .job_kill(job_kill),
    .job_kill_next(job_kill_next),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .lnd_alloc(rd_lnd_alloc),
    .lnd_client({
      u_land.rd_lnd_client_q[15],
      u_land.rd_lnd_client_q[14],
      u_land.rd_lnd_client_q[13],
      u_land.rd_lnd_client_q[12],
      u_land.rd_lnd_client_q[11],
      u_land.rd_lnd_client_q[10],
      u_land.rd_lnd_client_q[9],
      u_land.rd_lnd_client_q[8],
      u_land.rd_lnd_client_q[7],
      u_land.rd_lnd_client_q[6],
      u_land.rd_lnd_client_q[5],
      u_land.rd_lnd_client_q[4],
      u_land.rd_lnd_client_q[3],
      u_land.rd_lnd_client_q[2],
      u_land.rd_lnd_client_q[1],
      u_land.rd_lnd_client_q[0]
    }),
    .stream_held(u_req.rd_stream_held_q),
    .engine_held(u_req.rd_engine_held_q),
    .bitmap_held(u_req.rd_bitmap_held_q),
    .ram_write(u_land.rd_wr_valid_q),
    .ram_read(u_land.rd_s1_valid_q),
    .ar_push(rd_alloc),
    .ar_push_ready(u_req.rd_ar_fifo_ready),
    .arr_pop(u_land.rd_arr_pop),
    .arr_valid(u_land.rd_arr_valid),
    .del_pop(u_land.rd_del_pop),
    .del_valid(u_land.rd_del_valid),
    .order_push(rd_alloc ? rd_alloc_grant : 10'd0),
    .arr_push_ready(u_land.rd_arr_in_ready),
    .del_push_ready(u_land.rd_del_in_ready),
    .outq_push(u_land.rd_push),
    .outq_push_ready(u_land.rd_outq_in_ready),
    .out_job(u_land.rd_out_job_q),
    .r_valid(u_land.rd_r_valid_q),
    .r_id_ok(u_land.rd_r_id_ok),
    .held_valid(u_req.rd_held_valid),
    .held_slot(u_req.rd_held_slot),
    .grant(rd_alloc_grant),
    .rd_busy(rd_busy)
);
