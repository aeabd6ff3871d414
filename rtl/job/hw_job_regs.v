module hw_job_regs #(
    parameter INF_ENABLE = 1,
    parameter FLT_ENABLE = 1
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    regs_enable,
    regs_ring_tail,
    regs_abort_valid,
    regs_abort_all,
    regs_abort_index,
    fetch_ram_req,
    fetch_ram_addr,
    fetch_ram_grant,
    regs_ram_rdata,
    fetch_ring_head,
    table_ring_done,
    table_slots_used,
    table_idle,
    table_rec_event_valid,
    table_rec_event_err,
    table_rec_event_fail,
    table_rec_event_index,
    table_abort_ignored_valid,
    table_abort_ignored_index,
    stg_ecc_fixed
);

  // shared include files define more names than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RING_WORDS_W = 8;
  localparam RING_WORD_COUNT = 256;
  localparam WORD_ADDR_W = HW_LITE_ADDR_W - 2;
  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;
  localparam ENGINE_COUNT = (INF_ENABLE != 0) ? HW_ENGINES : 0;

  input wire clk;
  input wire rst_n;
  // the two low address bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HW_LITE_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [HW_LITE_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HW_LITE_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [HW_LITE_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  output wire regs_enable;
  output wire [HW_RING_W-1:0] regs_ring_tail;
  output wire regs_abort_valid;
  output wire regs_abort_all;
  output wire [HW_RING_W-1:0] regs_abort_index;
  input wire fetch_ram_req;
  input wire [RING_WORDS_W-1:0] fetch_ram_addr;
  output wire fetch_ram_grant;
  output wire [HW_LITE_DATA_W-1:0] regs_ram_rdata;
  input wire [HW_RING_W-1:0] fetch_ring_head;
  input wire [HW_RING_W-1:0] table_ring_done;
  input wire [HW_SLOT_W:0] table_slots_used;
  input wire table_idle;
  input wire table_rec_event_valid;
  input wire table_rec_event_err;
  input wire table_rec_event_fail;
  input wire [HW_RING_W-1:0] table_rec_event_index;
  input wire table_abort_ignored_valid;
  input wire [HW_RING_W-1:0] table_abort_ignored_index;
  input wire stg_ecc_fixed;

  reg aw_ready_q;
  reg w_ready_q;
  reg ar_ready_q;

  reg aw_full_q;
  reg [WORD_ADDR_W-1:0] aw_addr_q;
  reg w_full_q;
  reg [HW_LITE_DATA_W-1:0] w_data_q;
  reg [3:0] w_strb_q;
  reg b_valid_q;
  reg [1:0] b_resp_q;

  reg ar_full_q;
  reg [WORD_ADDR_W-1:0] ar_addr_q;
  reg ar_ram_wait_q;
  reg r_valid_q;
  reg [HW_LITE_DATA_W-1:0] r_data_q;

  reg enable_q;
  reg [HW_RING_W-1:0] ring_tail_q;
  reg abort_valid_q;
  reg abort_all_q;
  reg [HW_RING_W-1:0] abort_index_q;
  reg aborting_q;
  reg [IRQ_BITS-1:0] irq_status_q;
  reg [IRQ_BITS-1:0] irq_enable_q;
  reg irq_q;
  reg global_err_valid_q;
  reg [HW_RING_W-1:0] global_err_index_q;
  reg [HW_LITE_DATA_W-1:0] ecc_count_q;
  reg abort_info_valid_q;
  reg [HW_RING_W-1:0] abort_info_index_q;

  wire [HW_LITE_ADDR_W-1:0] write_offset;
  wire [HW_LITE_ADDR_W-1:0] read_offset;
  wire write_go;
  wire write_strobe_ok;
  wire write_to_ring;
  wire [HW_RING_W-1:0] write_ring_slot;
  wire [HW_RING_W-1:0] owned_depth;
  wire [HW_RING_W-1:0] write_slot_depth;
  wire [HW_RING_W-1:0] new_tail_depth;
  wire write_slot_owned;
  wire tail_write;
  wire tail_write_legal;
  wire write_error;
  wire write_accept;
  wire ram_write;
  wire read_go;
  wire read_from_ring;
  wire ram_read;
  wire ram_enable;
  wire [RING_WORDS_W-1:0] ram_address;
  wire idle_reached;
  wire [IRQ_BITS-1:0] irq_set;
  wire [IRQ_BITS-1:0] irq_clear;
  wire ecc_saturated;
  reg [HW_LITE_DATA_W-1:0] register_value;

  // write address and data holding, each ready low in reset and then the inverse of its full flag
  assign s_axil_awready = aw_ready_q;
  assign s_axil_wready = w_ready_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  assign write_offset = {aw_addr_q, 2'b00};
  assign write_go = aw_full_q && w_full_q && !b_valid_q;
  assign write_strobe_ok = (w_strb_q == 4'hf);
  assign write_to_ring = (write_offset >= REG_RING_BASE) && (write_offset <= REG_RING_LIMIT);
  assign write_ring_slot = aw_addr_q[RING_WORDS_W-1-:HW_RING_W];

  // ring ownership, all distances measured from RING_DONE
  assign owned_depth = ring_tail_q - table_ring_done;
  assign write_slot_depth = write_ring_slot - table_ring_done;
  assign new_tail_depth = w_data_q[HW_RING_W-1:0] - table_ring_done;
  assign write_slot_owned = (write_slot_depth < owned_depth);
  assign tail_write = (write_offset == REG_RING_TAIL);
  assign tail_write_legal = (new_tail_depth >= owned_depth);

  assign write_error = !write_strobe_ok ||
                       (write_to_ring && write_slot_owned) ||
                       (tail_write && !tail_write_legal);
  assign write_accept = write_go && !write_error;
  assign ram_write = write_accept && write_to_ring;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      aw_full_q  <= 1'b0;
      w_ready_q  <= 1'b0;
      w_full_q   <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_ready_q <= 1'b0;
        aw_full_q  <= 1'b1;
      end else if (write_go) begin
        aw_ready_q <= 1'b1;
        aw_full_q  <= 1'b0;
      end else begin
        aw_ready_q <= !aw_full_q;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_ready_q <= 1'b0;
        w_full_q  <= 1'b1;
      end else if (write_go) begin
        w_ready_q <= 1'b1;
        w_full_q  <= 1'b0;
      end else begin
        w_ready_q <= !w_full_q;
      end
      if (write_go) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr[HW_LITE_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // read address holding
  assign s_axil_arready = ar_ready_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = RESP_OKAY;

  assign read_offset = {ar_addr_q, 2'b00};
  assign read_from_ring = (read_offset >= REG_RING_BASE) && (read_offset <= REG_RING_LIMIT);
  assign read_go = ar_full_q && !ar_ram_wait_q && !r_valid_q && !(read_from_ring && ram_write);
  assign ram_read = read_go && read_from_ring;

  // ring ram, bus write then bus read then fetch
  assign fetch_ram_grant = !ram_write && !ram_read;
  assign ram_enable = ram_write || ram_read || fetch_ram_req;
  assign ram_address = ram_write ? aw_addr_q[RING_WORDS_W-1:0] :
                       ram_read ? ar_addr_q[RING_WORDS_W-1:0] : fetch_ram_addr;

  hw_ram_1p #(
      .WIDTH (HW_LITE_DATA_W),
      .DEPTH (RING_WORD_COUNT),
      .ADDR_W(RING_WORDS_W)
  ) u_ring_ram (
      .clk      (clk),
      .ram_en   (ram_enable),
      .ram_we   (ram_write),
      .ram_addr (ram_address),
      .ram_wdata(w_data_q),
      .ram_rdata(regs_ram_rdata)
  );

  // register read mux
  always @(*) begin
    register_value = {HW_LITE_DATA_W{1'b0}};
    case (read_offset)
      REG_ID: register_value = REG_ID_VALUE;
      REG_VERSION: register_value = REG_VERSION_VALUE;
      REG_CAP: begin
        register_value[CAP_INF_BIT] = (INF_ENABLE != 0);
        register_value[CAP_FLT_BIT] = (FLT_ENABLE != 0);
        register_value[CAP_SLOTS_LSB+:4] = HW_SLOTS[3:0];
        register_value[CAP_ENGINES_LSB+:4] = ENGINE_COUNT[3:0];
        register_value[CAP_RING_LSB+:5] = HW_RING_SLOTS[4:0];
      end
      REG_CTRL: register_value[CTRL_ENABLE_BIT] = enable_q;
      REG_STATUS: begin
        register_value[STATUS_IDLE_BIT] = table_idle;
        register_value[STATUS_ABORTING_BIT] = aborting_q;
        register_value[STATUS_BUSY_LSB+:HW_SLOT_W+1] = table_slots_used;
      end
      REG_RING_TAIL: register_value[HW_RING_W-1:0] = ring_tail_q;
      REG_RING_HEAD: register_value[HW_RING_W-1:0] = fetch_ring_head;
      REG_RING_DONE: register_value[HW_RING_W-1:0] = table_ring_done;
      REG_IRQ_STATUS: register_value[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: register_value[IRQ_BITS-1:0] = irq_enable_q;
      REG_GLOBAL_ERR: begin
        register_value[GERR_VALID_BIT] = global_err_valid_q;
        register_value[GERR_INDEX_LSB+:HW_RING_W] = global_err_index_q;
      end
      REG_ECC_COUNT: register_value = ecc_count_q;
      REG_ABORT_INFO: begin
        register_value[AINFO_VALID_BIT] = abort_info_valid_q;
        register_value[AINFO_INDEX_LSB+:HW_RING_W] = abort_info_index_q;
      end
      default: register_value = {HW_LITE_DATA_W{1'b0}};
    endcase
  end

  // read response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready_q <= 1'b0;
      ar_full_q <= 1'b0;
      ar_ram_wait_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_ready_q <= 1'b0;
        ar_full_q  <= 1'b1;
      end else if ((read_go && !read_from_ring) || ar_ram_wait_q) begin
        ar_ready_q <= 1'b1;
        ar_full_q  <= 1'b0;
      end else begin
        ar_ready_q <= !ar_full_q;
      end
      ar_ram_wait_q <= ram_read;
      if ((read_go && !read_from_ring) || ar_ram_wait_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr[HW_LITE_ADDR_W-1:2];
    end
    if (ar_ram_wait_q) begin
      r_data_q <= regs_ram_rdata;
    end else if (read_go && !read_from_ring) begin
      r_data_q <= register_value;
    end
  end

  // control, tail and abort
  assign regs_enable = enable_q;
  assign regs_ring_tail = ring_tail_q;
  assign regs_abort_valid = abort_valid_q;
  assign regs_abort_all = abort_all_q;
  assign regs_abort_index = abort_index_q;

  // the pending abort pulse holds off idle because its marks and kills land a cycle later
  assign idle_reached = aborting_q && table_idle && !abort_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      ring_tail_q <= {HW_RING_W{1'b0}};
      abort_valid_q <= 1'b0;
      abort_all_q <= 1'b0;
      abort_index_q <= {HW_RING_W{1'b0}};
      aborting_q <= 1'b0;
    end else begin
      abort_valid_q <= 1'b0;
      if (write_accept && (write_offset == REG_CTRL)) begin
        enable_q <= w_data_q[CTRL_ENABLE_BIT];
      end
      if (write_accept && tail_write) begin
        ring_tail_q <= w_data_q[HW_RING_W-1:0];
      end
      if (write_accept && (write_offset == REG_ABORT)) begin
        abort_valid_q <= 1'b1;
        abort_all_q   <= w_data_q[ABORT_ALL_BIT];
        abort_index_q <= w_data_q[ABORT_INDEX_LSB+:HW_RING_W];
        if (w_data_q[ABORT_ALL_BIT]) begin
          enable_q   <= 1'b0;
          aborting_q <= 1'b1;
        end
      end else if (idle_reached) begin
        aborting_q <= 1'b0;
      end
    end
  end

  // interrupt status, a set event beats a clear
  assign irq_set[IRQ_RECORD_BIT] = table_rec_event_valid && !table_rec_event_err;
  assign irq_set[IRQ_JOB_ERROR_BIT] = table_rec_event_valid && !table_rec_event_err &&
                                      table_rec_event_fail;
  assign irq_set[IRQ_ABORT_IGNORED_BIT] = table_abort_ignored_valid;
  assign irq_set[IRQ_GLOBAL_ERR_BIT] = table_rec_event_valid && table_rec_event_err;
  assign irq_set[IRQ_IDLE_BIT] = idle_reached;
  assign irq_set[IRQ_ECC_BIT] = stg_ecc_fixed;
  assign irq_clear = (write_accept && (write_offset == REG_IRQ_STATUS)) ?
                     w_data_q[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};
  assign irq = irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_BITS{1'b0}};
      irq_enable_q <= {IRQ_BITS{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_accept && (write_offset == REG_IRQ_ENABLE)) begin
        irq_enable_q <= w_data_q[IRQ_BITS-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // global error, ecc count and abort info
  assign ecc_saturated = &ecc_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_err_valid_q <= 1'b0;
      global_err_index_q <= {HW_RING_W{1'b0}};
      ecc_count_q <= {HW_LITE_DATA_W{1'b0}};
      abort_info_valid_q <= 1'b0;
      abort_info_index_q <= {HW_RING_W{1'b0}};
    end else begin
      if (table_rec_event_valid && table_rec_event_err) begin
        global_err_valid_q <= 1'b1;
        global_err_index_q <= table_rec_event_index;
      end else if (write_accept && (write_offset == REG_GLOBAL_ERR) &&
                   w_data_q[GERR_VALID_BIT]) begin
        global_err_valid_q <= 1'b0;
        global_err_index_q <= {HW_RING_W{1'b0}};
      end

      if (write_accept && (write_offset == REG_ECC_COUNT)) begin
        ecc_count_q <= {{(HW_LITE_DATA_W - 1) {1'b0}}, stg_ecc_fixed};
      end else if (stg_ecc_fixed && !ecc_saturated) begin
        ecc_count_q <= ecc_count_q + 1'b1;
      end

      if (table_abort_ignored_valid) begin
        abort_info_valid_q <= 1'b1;
        abort_info_index_q <= table_abort_ignored_index;
      end else if (write_accept && (write_offset == REG_ABORT_INFO) &&
                   w_data_q[AINFO_VALID_BIT]) begin
        abort_info_valid_q <= 1'b0;
        abort_info_index_q <= {HW_RING_W{1'b0}};
      end
    end
  end

endmodule
