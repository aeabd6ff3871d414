module hw_inf (
    clk,
    rst_n,
    tk_valid,
    tk_ready,
    tk_engine,
    tk_slot,
    tk_addr,
    tk_len,
    tk_limit,
    tk_hdr_off,
    inf_idle,
    job_kill,
    inf_busy,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_req_slot,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    rd_data_last,
    pl_valid,
    pl_ready,
    pl_data,
    pl_bytes,
    pl_last,
    inf_err_valid,
    inf_err_slot,
    inf_err_code,
    inf_err_soff
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_err.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // tickets from hw_chk
  input wire tk_valid;
  output wire tk_ready;
  input wire [2:0] tk_engine;
  input wire [HW_SLOT_W-1:0] tk_slot;
  input wire [HW_ADDR_W-1:0] tk_addr;
  input wire [HW_CHUNK_LEN_W-1:0] tk_len;
  input wire [HW_CHUNK_LEN_W-1:0] tk_limit;
  input wire [HW_SOFF_W-1:0] tk_hdr_off;
  output wire [HW_ENGINES-1:0] inf_idle;

  // teardown
  input wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] inf_busy;

  // read clients 1 to 8, engine e on index e
  output wire [HW_ENGINES-1:0] rd_req_valid;
  input wire [HW_ENGINES-1:0] rd_req_ready;
  output wire [HW_ENGINES*HW_ADDR_W-1:0] rd_req_addr;
  output wire [HW_ENGINES*HW_RD_BEATS_W-1:0] rd_req_beats;
  output wire [HW_ENGINES*HW_SLOT_W-1:0] rd_req_slot;
  input wire [HW_ENGINES-1:0] rd_data_valid;
  output wire [HW_ENGINES-1:0] rd_data_ready;
  input wire [HW_DATA_W-1:0] rd_data;
  // bursts are counted in beats, so the last flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // staging producers 1 to 8, engine e on index e
  output wire [HW_ENGINES-1:0] pl_valid;
  input wire [HW_ENGINES-1:0] pl_ready;
  output wire [HW_ENGINES*HW_LINE_W-1:0] pl_data;
  output wire [HW_ENGINES*HW_LINE_BYTES_W-1:0] pl_bytes;
  output wire [HW_ENGINES-1:0] pl_last;

  // errors
  output wire inf_err_valid;
  output wire [HW_SLOT_W-1:0] inf_err_slot;
  output wire [7:0] inf_err_code;
  output wire [HW_SOFF_W-1:0] inf_err_soff;

  localparam TICKET_W = 3 + HW_SLOT_W + HW_ADDR_W + 2 * HW_CHUNK_LEN_W + HW_SOFF_W;

  genvar e;
  integer n;

  // tickets pass a register slice, so tk_ready comes from a flop; a ticket of a slot being
  // killed still starts its engine, which closes the chunk
  wire tk_take = tk_valid && tk_ready;
  wire [TICKET_W-1:0] tk_data = {tk_engine, tk_slot, tk_addr, tk_len, tk_limit, tk_hdr_off};
  wire tk_out_valid;
  wire tk_out_ready;
  wire [TICKET_W-1:0] tk_out_data;
  wire [2:0] tk_out_engine;
  wire [HW_SLOT_W-1:0] tk_out_slot;
  wire [HW_ADDR_W-1:0] tk_out_addr;
  wire [HW_CHUNK_LEN_W-1:0] tk_out_len;
  wire [HW_CHUNK_LEN_W-1:0] tk_out_limit;
  wire [HW_SOFF_W-1:0] tk_out_hdr_off;

  hw_skid #(
      .WIDTH(TICKET_W)
  ) u_ticket_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tk_valid),
      .in_ready (tk_ready),
      .in_data  (tk_data),
      .out_valid(tk_out_valid),
      .out_ready(tk_out_ready),
      .out_data (tk_out_data)
  );

  assign {tk_out_engine, tk_out_slot, tk_out_addr, tk_out_len, tk_out_limit, tk_out_hdr_off} =
      tk_out_data;

  // an engine whose ticket waits in the slice is reported busy, not idle
  wire [HW_ENGINES-1:0] en_idle;
  wire [HW_ENGINES-1:0] en_idle_next;
  wire [HW_ENGINES*HW_SLOT_W-1:0] en_slot;
  wire [HW_ENGINES-1:0] en_start;
  reg [HW_ENGINES-1:0] tk_held_q;
  reg [HW_SLOT_W-1:0] tk_held_slot_q[0:HW_ENGINES-1];
  reg [HW_ENGINES-1:0] tk_load;
  reg [HW_ENGINES-1:0] tk_held_next;

  assign tk_out_ready = en_idle[tk_out_engine];

  always @(*) begin
    for (n = 0; n < HW_ENGINES; n = n + 1) begin
      tk_load[n] = tk_take && (tk_engine == n[2:0]);
      tk_held_next[n] = tk_load[n] || (tk_held_q[n] && !en_start[n]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_held_q <= {HW_ENGINES{1'b0}};
      for (n = 0; n < HW_ENGINES; n = n + 1) begin
        tk_held_slot_q[n] <= {HW_SLOT_W{1'b0}};
      end
    end else begin
      tk_held_q <= tk_held_next;
      for (n = 0; n < HW_ENGINES; n = n + 1) begin
        if (tk_load[n]) begin
          tk_held_slot_q[n] <= tk_slot;
        end
      end
    end
  end

  // idle and busy flags, loaded from the state that the engines and the slice take at this
  // edge, so that they change in the same cycle as that state and no later
  reg [  HW_SLOTS-1:0] inf_busy_next;
  reg [ HW_SLOT_W-1:0] en_slot_next;
  reg [ HW_SLOT_W-1:0] tk_held_slot_next;
  reg [HW_ENGINES-1:0] inf_idle_q;
  reg [  HW_SLOTS-1:0] inf_busy_q;

  always @(*) begin
    inf_busy_next = {HW_SLOTS{1'b0}};
    en_slot_next = {HW_SLOT_W{1'b0}};
    tk_held_slot_next = {HW_SLOT_W{1'b0}};
    for (n = 0; n < HW_ENGINES; n = n + 1) begin
      en_slot_next = en_start[n] ? tk_out_slot : en_slot[n*HW_SLOT_W+:HW_SLOT_W];
      tk_held_slot_next = tk_load[n] ? tk_slot : tk_held_slot_q[n];
      if (!en_idle_next[n]) begin
        inf_busy_next[en_slot_next] = 1'b1;
      end
      if (tk_held_next[n]) begin
        inf_busy_next[tk_held_slot_next] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inf_idle_q <= {HW_ENGINES{1'b1}};
      inf_busy_q <= {HW_SLOTS{1'b0}};
    end else begin
      inf_idle_q <= en_idle_next & ~tk_held_next;
      inf_busy_q <= inf_busy_next;
    end
  end

  assign inf_idle = inf_idle_q;
  assign inf_busy = inf_busy_q;

  // error reports, one per cycle, round robin over the waiting engines
  wire [HW_ENGINES-1:0] en_err_valid;
  wire [HW_ENGINES*ERR_CODE_W-1:0] en_err_code;
  wire [HW_ENGINES*HW_SOFF_W-1:0] en_err_soff;
  reg [HW_ENGINES-1:0] err_above_q;
  wire [HW_ENGINES-1:0] err_upper = en_err_valid & err_above_q;
  wire [HW_ENGINES-1:0] err_pick = (|err_upper) ? err_upper : en_err_valid;
  wire [HW_ENGINES-1:0] err_grant = err_pick & (~err_pick + 1'b1);
  reg err_valid_q;
  reg [HW_SLOT_W-1:0] err_slot_q;
  reg [ERR_CODE_W-1:0] err_code_q;
  reg [HW_SOFF_W-1:0] err_soff_q;
  reg [HW_SLOT_W-1:0] err_slot_sel;
  reg [ERR_CODE_W-1:0] err_code_sel;
  reg [HW_SOFF_W-1:0] err_soff_sel;

  always @(*) begin
    err_slot_sel = {HW_SLOT_W{1'b0}};
    err_code_sel = {ERR_CODE_W{1'b0}};
    err_soff_sel = {HW_SOFF_W{1'b0}};
    for (n = 0; n < HW_ENGINES; n = n + 1) begin
      if (err_grant[n]) begin
        err_slot_sel = err_slot_sel | en_slot[n*HW_SLOT_W+:HW_SLOT_W];
        err_code_sel = err_code_sel | en_err_code[n*ERR_CODE_W+:ERR_CODE_W];
        err_soff_sel = err_soff_sel | en_err_soff[n*HW_SOFF_W+:HW_SOFF_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_above_q <= {HW_ENGINES{1'b0}};
      err_valid_q <= 1'b0;
      err_slot_q  <= {HW_SLOT_W{1'b0}};
      err_code_q  <= ERR_NONE;
      err_soff_q  <= {HW_SOFF_W{1'b0}};
    end else begin
      err_valid_q <= |err_grant;
      if (|err_grant) begin
        err_above_q <= ~(err_grant | (err_grant - 1'b1));
        err_slot_q  <= err_slot_sel;
        err_code_q  <= err_code_sel;
        err_soff_q  <= err_soff_sel;
      end
    end
  end

  assign inf_err_valid = err_valid_q;
  assign inf_err_slot  = err_slot_q;
  assign inf_err_code  = err_code_q;
  assign inf_err_soff  = err_soff_q;

  // engines
  generate
    for (e = 0; e < HW_ENGINES; e = e + 1) begin : g_engine
      assign en_start[e] = tk_out_valid && tk_out_ready && (tk_out_engine == e);

      hw_inf_engine u_engine (
          .clk          (clk),
          .rst_n        (rst_n),
          .en_start     (en_start[e]),
          .en_slot      (tk_out_slot),
          .en_addr      (tk_out_addr),
          .en_len       (tk_out_len),
          .en_limit     (tk_out_limit),
          .en_hdr_off   (tk_out_hdr_off),
          .job_kill     (job_kill),
          .en_idle      (en_idle[e]),
          .en_idle_next (en_idle_next[e]),
          .en_slot_q    (en_slot[e*HW_SLOT_W+:HW_SLOT_W]),
          .rd_req_valid (rd_req_valid[e]),
          .rd_req_ready (rd_req_ready[e]),
          .rd_req_addr  (rd_req_addr[e*HW_ADDR_W+:HW_ADDR_W]),
          .rd_req_beats (rd_req_beats[e*HW_RD_BEATS_W+:HW_RD_BEATS_W]),
          .rd_data_valid(rd_data_valid[e]),
          .rd_data_ready(rd_data_ready[e]),
          .rd_data      (rd_data),
          .pl_valid     (pl_valid[e]),
          .pl_ready     (pl_ready[e]),
          .pl_data      (pl_data[e*HW_LINE_W+:HW_LINE_W]),
          .pl_bytes     (pl_bytes[e*HW_LINE_BYTES_W+:HW_LINE_BYTES_W]),
          .pl_last      (pl_last[e]),
          .en_err_valid (en_err_valid[e]),
          .en_err_code  (en_err_code[e*ERR_CODE_W+:ERR_CODE_W]),
          .en_err_soff  (en_err_soff[e*HW_SOFF_W+:HW_SOFF_W]),
          .en_err_grant (err_grant[e])
      );

      // an engine goes idle only with no request raised, so its slot is the request's slot
      assign rd_req_slot[e*HW_SLOT_W+:HW_SLOT_W] = en_slot[e*HW_SLOT_W+:HW_SLOT_W];
    end
  endgenerate

endmodule
