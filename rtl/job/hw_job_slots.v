module hw_job_slots (
    clk,
    rst_n,
    fetch_alloc_valid,
    fetch_alloc_index,
    fetch_alloc_aborted,
    fetch_alloc_code,
    fetch_alloc_desc,
    fetch_abort_marked,
    fetch_busy,
    fetch_marked_any,
    regs_abort_valid,
    regs_abort_all,
    regs_abort_index,
    table_alloc_slot,
    job_zlib,
    job_kill,
    job_kill_next,
    js_valid,
    js_ready,
    js_slot,
    chk_busy,
    inf_busy,
    stg_busy,
    hdr_busy,
    dec_busy,
    flt_busy,
    rd_busy,
    wr_busy,
    chk_err_valid,
    chk_err_slot,
    chk_err_code,
    chk_err_soff,
    inf_err_valid,
    inf_err_slot,
    inf_err_code,
    inf_err_soff,
    stg_err_valid,
    stg_err_slot,
    stg_err_code,
    stg_err_soff,
    stg_err_doff,
    hdr_err_valid,
    hdr_err_slot,
    hdr_err_code,
    hdr_err_soff,
    hdr_err_doff,
    dec_err_valid,
    dec_err_slot,
    dec_err_code,
    dec_err_soff,
    dec_err_doff,
    rd_err_valid,
    rd_err_slot,
    wr_err_valid,
    wr_err_slot,
    wr_err_code,
    stg_ecc_fixed,
    stg_ecc_fixed_slot,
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
    rd_bmi_open,
    table_ring_done,
    table_slots_used,
    table_slot_free,
    table_idle,
    table_rec_event_valid,
    table_rec_event_err,
    table_rec_event_fail,
    table_rec_event_index,
    table_abort_ignored_valid,
    table_abort_ignored_index
);

  // shared include files define more names than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hw_orc_defs.vh"
  `include "hw_desc.vh"
  `include "hw_err.vh"
  `include "hw_rec.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_W = DESC_WORDS * 32;
  localparam PTR_W = HW_SLOT_W + 1;

  localparam SLOT_FREE = 2'd0;
  localparam SLOT_ACTIVE = 2'd1;
  localparam SLOT_DRAINING = 2'd2;
  localparam SLOT_RETIRING = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire fetch_alloc_valid;
  input wire [HW_RING_W-1:0] fetch_alloc_index;
  input wire fetch_alloc_aborted;
  input wire [ERR_CODE_W-1:0] fetch_alloc_code;
  // reserved descriptor bits and the ignored low address bits are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DESC_W-1:0] fetch_alloc_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire fetch_abort_marked;
  input wire fetch_busy;
  input wire fetch_marked_any;
  input wire regs_abort_valid;
  input wire regs_abort_all;
  input wire [HW_RING_W-1:0] regs_abort_index;
  output wire [HW_SLOT_W-1:0] table_alloc_slot;
  input wire [HW_SLOTS-1:0] job_zlib;
  output wire [HW_SLOTS-1:0] job_kill;
  output wire [HW_SLOTS-1:0] job_kill_next;
  output wire js_valid;
  input wire js_ready;
  output wire [HW_SLOT_W-1:0] js_slot;
  input wire [HW_SLOTS-1:0] chk_busy;
  input wire [HW_SLOTS-1:0] inf_busy;
  input wire [HW_SLOTS-1:0] stg_busy;
  input wire [HW_SLOTS-1:0] hdr_busy;
  input wire [HW_SLOTS-1:0] dec_busy;
  input wire [HW_SLOTS-1:0] flt_busy;
  input wire [HW_SLOTS-1:0] rd_busy;
  input wire [HW_SLOTS-1:0] wr_busy;
  input wire chk_err_valid;
  input wire [HW_SLOT_W-1:0] chk_err_slot;
  input wire [ERR_CODE_W-1:0] chk_err_code;
  input wire [HW_SOFF_W-1:0] chk_err_soff;
  input wire inf_err_valid;
  input wire [HW_SLOT_W-1:0] inf_err_slot;
  input wire [ERR_CODE_W-1:0] inf_err_code;
  input wire [HW_SOFF_W-1:0] inf_err_soff;
  input wire stg_err_valid;
  input wire [HW_SLOT_W-1:0] stg_err_slot;
  input wire [ERR_CODE_W-1:0] stg_err_code;
  input wire [HW_SOFF_W-1:0] stg_err_soff;
  input wire [HW_DOFF_W-1:0] stg_err_doff;
  input wire hdr_err_valid;
  input wire [HW_SLOT_W-1:0] hdr_err_slot;
  input wire [ERR_CODE_W-1:0] hdr_err_code;
  input wire [HW_SOFF_W-1:0] hdr_err_soff;
  input wire [HW_DOFF_W-1:0] hdr_err_doff;
  input wire dec_err_valid;
  input wire [HW_SLOT_W-1:0] dec_err_slot;
  input wire [ERR_CODE_W-1:0] dec_err_code;
  input wire [HW_SOFF_W-1:0] dec_err_soff;
  input wire [HW_DOFF_W-1:0] dec_err_doff;
  input wire rd_err_valid;
  input wire [HW_SLOT_W-1:0] rd_err_slot;
  input wire wr_err_valid;
  input wire [HW_SLOT_W-1:0] wr_err_slot;
  input wire [ERR_CODE_W-1:0] wr_err_code;
  input wire stg_ecc_fixed;
  input wire [HW_SLOT_W-1:0] stg_ecc_fixed_slot;
  input wire wr_eoj_valid;
  input wire [HW_SLOT_W-1:0] wr_eoj_slot;
  input wire [HW_COUNT_W-1:0] wr_eoj_values;
  input wire [HW_COUNT_W-1:0] wr_eoj_rows;
  input wire [HW_COUNT_W-1:0] wr_eoj_out_bytes;
  input wire [HW_COUNT_W-1:0] wr_eoj_bmo_bytes;
  output wire rec_valid;
  input wire rec_ready;
  output wire [HW_ALIGN_ADDR_W-1:0] rec_addr;
  output wire [HW_DATA_W-1:0] rec_data;
  output wire [HW_SLOT_W-1:0] rec_slot;
  input wire rec_done_valid;
  input wire [HW_SLOT_W-1:0] rec_done_slot;
  input wire rec_done_err;
  output wire [HW_SLOTS-1:0] rd_bmi_open;
  output wire [HW_RING_W-1:0] table_ring_done;
  output wire [HW_SLOT_W:0] table_slots_used;
  output wire table_slot_free;
  output wire table_idle;
  output wire table_rec_event_valid;
  output wire table_rec_event_err;
  output wire table_rec_event_fail;
  output wire [HW_RING_W-1:0] table_rec_event_index;
  output wire table_abort_ignored_valid;
  output wire [HW_RING_W-1:0] table_abort_ignored_index;

  // record address and ring index per slot
  reg [HW_ALIGN_ADDR_W-1:0] record_addr_q[0:HW_SLOTS-1];
  reg [HW_RING_W-1:0] ring_index_q[0:HW_SLOTS-1];

  // per-slot results
  reg [ERR_CODE_W-1:0] code_q[0:HW_SLOTS-1];
  reg [HW_SOFF_W-1:0] soff_q[0:HW_SLOTS-1];
  reg [HW_DOFF_W-1:0] doff_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] values_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] rows_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] out_bytes_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] bmo_bytes_q[0:HW_SLOTS-1];
  reg [HW_COUNT_W-1:0] ecc_q[0:HW_SLOTS-1];

  // per-slot control
  reg [HW_SLOTS*2-1:0] state_q;
  reg [HW_SLOTS*REC_ST_STATUS_W-1:0] status_q;
  reg [HW_SLOTS-1:0] doomed_q;
  reg [HW_SLOTS-1:0] resolved_q;
  reg [HW_SLOTS-1:0] started_q;
  reg [HW_SLOTS-1:0] kill_q;
  reg [HW_SLOTS-1:0] torn_q;
  reg [HW_SLOTS-1:0] issued_q;
  reg [HW_SLOTS-1:0] bmi_open_q;

  // queue pointers, all slots are taken and freed in submission order
  reg [PTR_W-1:0] alloc_ptr_q;
  reg [PTR_W-1:0] free_ptr_q;
  reg [HW_SLOT_W-1:0] js_ptr_q;
  reg [HW_SLOT_W-1:0] rec_ptr_q;
  reg [HW_RING_W-1:0] ring_done_q;

  reg js_valid_q;
  reg rec_valid_q;
  reg [HW_SLOT_W-1:0] rec_slot_q;
  reg [HW_ALIGN_ADDR_W-1:0] rec_addr_q;
  reg [HW_DATA_W-1:0] rec_data_q;

  reg event_valid_q;
  reg event_err_q;
  reg event_fail_q;
  reg [HW_RING_W-1:0] event_index_q;
  reg ignored_valid_q;
  reg [HW_RING_W-1:0] ignored_index_q;

  wire [HW_SLOT_W-1:0] alloc_slot;
  wire [HW_SLOT_W-1:0] free_slot;
  wire [PTR_W-1:0] slots_used;
  wire [7:0] alloc_record_hi;
  wire alloc_rejected;
  wire alloc_doomed;
  wire js_fire;
  wire js_pending;
  wire js_skip;
  wire js_offer;
  wire rec_fire;
  wire rec_launch;
  wire free_fire;
  wire abort_one_taken;
  wire [HW_SLOTS-1:0] any_busy;
  reg [HW_SLOTS-1:0] err_hit;
  reg [HW_SLOTS*ERR_CODE_W-1:0] err_code;
  reg [HW_SLOTS*HW_SOFF_W-1:0] err_soff;
  reg [HW_SLOTS*HW_DOFF_W-1:0] err_doff;
  reg [HW_SLOTS-1:0] abort_kill;
  reg [HW_SLOTS-1:0] teardown_clear;
  reg [HW_SLOTS-1:0] writes_clear;
  reg [HW_SLOTS-1:0] bmi_open_next;
  reg [HW_DATA_W-1:0] record_beat;
  reg [HW_SLOT_W-1:0] age_t;
  reg [HW_SLOT_W-1:0] age_s;
  integer s;
  integer t;

  assign job_kill = kill_q;

  // set whenever kill_q will be set at the next edge, and while it is set
  assign job_kill_next = kill_q | (doomed_q & started_q & ~torn_q);

  // occupancy
  assign alloc_slot = alloc_ptr_q[HW_SLOT_W-1:0];
  assign free_slot = free_ptr_q[HW_SLOT_W-1:0];
  assign table_alloc_slot = alloc_slot;
  assign slots_used = alloc_ptr_q - free_ptr_q;
  assign table_slots_used = slots_used;
  assign table_slot_free = !slots_used[HW_SLOT_W];
  assign table_ring_done = ring_done_q;
  assign table_idle = (slots_used == {PTR_W{1'b0}}) && !fetch_busy && !fetch_marked_any &&
                      !(|rd_busy) && !(|wr_busy);

  assign alloc_rejected = (fetch_alloc_code != ERR_NONE);
  assign alloc_doomed = alloc_rejected || fetch_alloc_aborted;

  // record address and ring index at allocation
  assign alloc_record_hi = fetch_alloc_desc[DESC_W_ADDR_HI*32+DESC_HI_REC_LSB+:8];

  always @(posedge clk) begin
    if (fetch_alloc_valid) begin
      record_addr_q[alloc_slot] <= {alloc_record_hi, fetch_alloc_desc[DESC_W_REC_LO*32+6+:26]};
      ring_index_q[alloc_slot]  <= fetch_alloc_index;
    end
  end

  // error collection, first source in priority order wins within a cycle
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      err_hit[s] = 1'b1;
      err_code[s*ERR_CODE_W+:ERR_CODE_W] = ERR_NONE;
      err_soff[s*HW_SOFF_W+:HW_SOFF_W] = {HW_SOFF_W{1'b0}};
      err_doff[s*HW_DOFF_W+:HW_DOFF_W] = {HW_DOFF_W{1'b0}};
      if (rd_err_valid && (rd_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = ERR_BUS_READ;
      end else if (wr_err_valid && (wr_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = wr_err_code;
      end else if (chk_err_valid && (chk_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = chk_err_code;
        err_soff[s*HW_SOFF_W+:HW_SOFF_W]   = chk_err_soff;
      end else if (inf_err_valid && (inf_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = inf_err_code;
        err_soff[s*HW_SOFF_W+:HW_SOFF_W]   = inf_err_soff;
      end else if (stg_err_valid && (stg_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = stg_err_code;
        err_soff[s*HW_SOFF_W+:HW_SOFF_W] = job_zlib[s] ? stg_err_soff : stg_err_doff[HW_SOFF_W-1:0];
        err_doff[s*HW_DOFF_W+:HW_DOFF_W] = stg_err_doff;
      end else if (hdr_err_valid && (hdr_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = hdr_err_code;
        err_soff[s*HW_SOFF_W+:HW_SOFF_W] = job_zlib[s] ? hdr_err_soff : hdr_err_doff[HW_SOFF_W-1:0];
        err_doff[s*HW_DOFF_W+:HW_DOFF_W] = hdr_err_doff;
      end else if (dec_err_valid && (dec_err_slot == s[HW_SLOT_W-1:0])) begin
        err_code[s*ERR_CODE_W+:ERR_CODE_W] = dec_err_code;
        err_soff[s*HW_SOFF_W+:HW_SOFF_W] = job_zlib[s] ? dec_err_soff : dec_err_doff[HW_SOFF_W-1:0];
        err_doff[s*HW_DOFF_W+:HW_DOFF_W] = dec_err_doff;
      end else begin
        err_hit[s] = 1'b0;
      end
    end
  end

  // aborts, marks on unfetched slots are taken by the fetch unit
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      abort_kill[s] = regs_abort_valid && (state_q[s*2+:2] == SLOT_ACTIVE) &&
                      (regs_abort_all || (ring_index_q[s] == regs_abort_index));
    end
  end

  assign abort_one_taken = fetch_abort_marked || (|abort_kill);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignored_valid_q <= 1'b0;
      ignored_index_q <= {HW_RING_W{1'b0}};
    end else begin
      ignored_valid_q <= regs_abort_valid && !regs_abort_all && !abort_one_taken;
      if (regs_abort_valid && !regs_abort_all && !abort_one_taken) begin
        ignored_index_q <= regs_abort_index;
      end
    end
  end

  assign table_abort_ignored_valid = ignored_valid_q;
  assign table_abort_ignored_index = ignored_index_q;

  // job start in submission order
  // A job aborted while it is offered stays offered, so js_valid never drops without a
  // transfer. It is killed once taken. Jobs doomed before the offer are passed over.
  assign js_valid = js_valid_q;
  assign js_slot = js_ptr_q;
  assign js_fire = js_valid_q && js_ready;
  assign js_pending = (state_q[js_ptr_q*2+:2] != SLOT_FREE) && !resolved_q[js_ptr_q];
  assign js_offer = !js_valid_q && js_pending && !doomed_q[js_ptr_q];
  assign js_skip = !js_valid_q && js_pending && doomed_q[js_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      js_valid_q <= 1'b0;
      js_ptr_q   <= {HW_SLOT_W{1'b0}};
    end else begin
      if (js_offer) begin
        js_valid_q <= 1'b1;
      end else if (js_fire) begin
        js_valid_q <= 1'b0;
      end
      if (js_fire || js_skip) begin
        js_ptr_q <= js_ptr_q + 1'b1;
      end
    end
  end

  // teardown and write completion per slot
  assign any_busy = chk_busy | inf_busy | stg_busy | hdr_busy | dec_busy | flt_busy | rd_busy | wr_busy;

  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      teardown_clear[s] = !doomed_q[s] || !started_q[s] || torn_q[s];
      writes_clear[s] = (state_q[s*2+:2] == SLOT_RETIRING) && resolved_q[s] && teardown_clear[s] &&
                        !wr_busy[s];
    end
  end

  // bitmap-in of a slot opens once every older slot has finished writing
  always @(*) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      bmi_open_next[s] = (state_q[s*2+:2] != SLOT_FREE);
      age_s = s[HW_SLOT_W-1:0] - free_slot;
      for (t = 0; t < HW_SLOTS; t = t + 1) begin
        age_t = t[HW_SLOT_W-1:0] - free_slot;
        if ((age_t < age_s) && !writes_clear[t]) begin
          bmi_open_next[s] = 1'b0;
        end
      end
    end
  end

  assign rd_bmi_open = bmi_open_q;

  // record issue, oldest unrecorded slot first
  assign rec_valid = rec_valid_q;
  assign rec_slot = rec_slot_q;
  assign rec_addr = rec_addr_q;
  assign rec_data = rec_data_q;
  assign rec_fire = rec_valid_q && rec_ready;
  assign rec_launch = !rec_valid_q && (state_q[rec_ptr_q*2+:2] == SLOT_RETIRING) &&
                      !issued_q[rec_ptr_q] && resolved_q[rec_ptr_q] && teardown_clear[rec_ptr_q] &&
                      !kill_q[rec_ptr_q];
  assign free_fire = rec_done_valid;

  always @(*) begin
    record_beat = {HW_DATA_W{1'b0}};
    record_beat[REC_W_STATUS*32+REC_ST_INDEX_LSB+:REC_ST_INDEX_W] = ring_index_q[rec_ptr_q];
    record_beat[REC_W_STATUS*32+REC_ST_STATUS_LSB+:REC_ST_STATUS_W] =
        status_q[rec_ptr_q*REC_ST_STATUS_W+:REC_ST_STATUS_W];
    record_beat[REC_W_STATUS*32+REC_ST_CODE_LSB+:REC_ST_CODE_W] = code_q[rec_ptr_q];
    record_beat[REC_W_STATUS*32+REC_ST_VALID_BIT] = 1'b1;
    record_beat[REC_W_ERR_OFF*32+:32] = soff_q[rec_ptr_q];
    record_beat[REC_W_DEC_OFF_LO*32+:32] = doff_q[rec_ptr_q][31:0];
    record_beat[REC_W_DEC_OFF_HI*32+:HW_DOFF_W-32] = doff_q[rec_ptr_q][HW_DOFF_W-1:32];
    if (status_q[rec_ptr_q*REC_ST_STATUS_W+:REC_ST_STATUS_W] == STATUS_DONE) begin
      record_beat[REC_W_VALUES*32+:32] = values_q[rec_ptr_q];
      record_beat[REC_W_ROWS*32+:32] = rows_q[rec_ptr_q];
      record_beat[REC_W_OUT_BYTES*32+:32] = out_bytes_q[rec_ptr_q];
      record_beat[REC_W_BMO_BYTES*32+:32] = bmo_bytes_q[rec_ptr_q];
    end
    record_beat[REC_W_ECC_FIXED*32+:32] = ecc_q[rec_ptr_q];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_ptr_q   <= {HW_SLOT_W{1'b0}};
      rec_slot_q  <= {HW_SLOT_W{1'b0}};
    end else begin
      if (rec_launch) begin
        rec_valid_q <= 1'b1;
        rec_slot_q  <= rec_ptr_q;
      end else if (rec_fire) begin
        rec_valid_q <= 1'b0;
        rec_ptr_q   <= rec_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_launch) begin
      rec_addr_q <= record_addr_q[rec_ptr_q];
      rec_data_q <= record_beat;
    end
  end

  // record completion and ring hand-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= {PTR_W{1'b0}};
      free_ptr_q <= {PTR_W{1'b0}};
      ring_done_q <= {HW_RING_W{1'b0}};
      event_valid_q <= 1'b0;
      event_err_q <= 1'b0;
      event_fail_q <= 1'b0;
      event_index_q <= {HW_RING_W{1'b0}};
      bmi_open_q <= {HW_SLOTS{1'b0}};
    end else begin
      if (fetch_alloc_valid) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      event_valid_q <= free_fire;
      if (free_fire) begin
        free_ptr_q <= free_ptr_q + 1'b1;
        ring_done_q <= ring_done_q + 1'b1;
        event_err_q <= rec_done_err;
        event_fail_q <= (status_q[rec_done_slot*REC_ST_STATUS_W+:REC_ST_STATUS_W] != STATUS_DONE);
        event_index_q <= ring_index_q[rec_done_slot];
      end
      bmi_open_q <= bmi_open_next;
    end
  end

  assign table_rec_event_valid = event_valid_q;
  assign table_rec_event_err   = event_err_q;
  assign table_rec_event_fail  = event_fail_q;
  assign table_rec_event_index = event_index_q;

  // slot state machines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {(HW_SLOTS * 2) {1'b0}};
      status_q <= {(HW_SLOTS * REC_ST_STATUS_W) {1'b0}};
      doomed_q <= {HW_SLOTS{1'b0}};
      resolved_q <= {HW_SLOTS{1'b0}};
      started_q <= {HW_SLOTS{1'b0}};
      kill_q <= {HW_SLOTS{1'b0}};
      torn_q <= {HW_SLOTS{1'b0}};
      issued_q <= {HW_SLOTS{1'b0}};
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        code_q[s] <= ERR_NONE;
      end
    end else begin
      for (s = 0; s < HW_SLOTS; s = s + 1) begin
        if (fetch_alloc_valid && (alloc_slot == s[HW_SLOT_W-1:0])) begin
          state_q[s*2+:2] <= alloc_doomed ? SLOT_RETIRING : SLOT_ACTIVE;
          status_q[s*REC_ST_STATUS_W+:REC_ST_STATUS_W] <=
              fetch_alloc_aborted ? STATUS_ABORTED : alloc_rejected ? STATUS_ERROR : STATUS_DONE;
          code_q[s] <= fetch_alloc_aborted ? ERR_NONE : fetch_alloc_code;
          doomed_q[s] <= alloc_doomed;
          resolved_q[s] <= 1'b0;
          started_q[s] <= 1'b0;
          torn_q[s] <= 1'b0;
          issued_q[s] <= 1'b0;
        end else begin
          case (state_q[s*2+:2])
            SLOT_ACTIVE, SLOT_DRAINING: begin
              if (err_hit[s]) begin
                state_q[s*2+:2] <= SLOT_RETIRING;
                status_q[s*REC_ST_STATUS_W+:REC_ST_STATUS_W] <= STATUS_ERROR;
                code_q[s] <= err_code[s*ERR_CODE_W+:ERR_CODE_W];
                doomed_q[s] <= 1'b1;
              end else if (abort_kill[s]) begin
                state_q[s*2+:2] <= SLOT_RETIRING;
                status_q[s*REC_ST_STATUS_W+:REC_ST_STATUS_W] <= STATUS_ABORTED;
                doomed_q[s] <= 1'b1;
              end else if ((state_q[s*2+:2] == SLOT_ACTIVE) && wr_eoj_valid &&
                           (wr_eoj_slot == s[HW_SLOT_W-1:0])) begin
                state_q[s*2+:2] <= SLOT_DRAINING;
              end else if ((state_q[s*2+:2] == SLOT_DRAINING) && !wr_busy[s]) begin
                state_q[s*2+:2] <= SLOT_RETIRING;
              end
            end
            SLOT_RETIRING: begin
              if (free_fire && (rec_done_slot == s[HW_SLOT_W-1:0])) begin
                state_q[s*2+:2] <= SLOT_FREE;
              end
            end
            default: begin
            end
          endcase

          if ((js_fire || js_skip) && (js_ptr_q == s[HW_SLOT_W-1:0])) begin
            resolved_q[s] <= 1'b1;
          end
          if (js_fire && (js_ptr_q == s[HW_SLOT_W-1:0])) begin
            started_q[s] <= 1'b1;
          end
          if (rec_fire && (rec_slot_q == s[HW_SLOT_W-1:0])) begin
            issued_q[s] <= 1'b1;
          end
        end

        // the kill is raised once a doomed job has started and held until nothing of it is left
        if (kill_q[s]) begin
          if (!any_busy[s]) begin
            kill_q[s] <= 1'b0;
            torn_q[s] <= 1'b1;
          end
        end else if (doomed_q[s] && started_q[s] && !torn_q[s]) begin
          kill_q[s] <= 1'b1;
        end
      end
    end
  end

  // offsets, counts and corrected errors
  always @(posedge clk) begin
    for (s = 0; s < HW_SLOTS; s = s + 1) begin
      if (fetch_alloc_valid && (alloc_slot == s[HW_SLOT_W-1:0])) begin
        soff_q[s] <= {HW_SOFF_W{1'b0}};
        doff_q[s] <= {HW_DOFF_W{1'b0}};
        values_q[s] <= {HW_COUNT_W{1'b0}};
        rows_q[s] <= {HW_COUNT_W{1'b0}};
        out_bytes_q[s] <= {HW_COUNT_W{1'b0}};
        bmo_bytes_q[s] <= {HW_COUNT_W{1'b0}};
        ecc_q[s] <= {HW_COUNT_W{1'b0}};
      end else begin
        if (err_hit[s] && ((state_q[s*2+:2] == SLOT_ACTIVE) ||
                           (state_q[s*2+:2] == SLOT_DRAINING))) begin
          soff_q[s] <= err_soff[s*HW_SOFF_W+:HW_SOFF_W];
          doff_q[s] <= err_doff[s*HW_DOFF_W+:HW_DOFF_W];
        end
        if (wr_eoj_valid && (wr_eoj_slot == s[HW_SLOT_W-1:0]) &&
            (state_q[s*2+:2] == SLOT_ACTIVE)) begin
          values_q[s] <= wr_eoj_values;
          rows_q[s] <= wr_eoj_rows;
          out_bytes_q[s] <= wr_eoj_out_bytes;
          bmo_bytes_q[s] <= wr_eoj_bmo_bytes;
        end
        if (stg_ecc_fixed && (stg_ecc_fixed_slot == s[HW_SLOT_W-1:0]) && !(&ecc_q[s])) begin
          ecc_q[s] <= ecc_q[s] + 1'b1;
        end
      end
    end
  end

endmodule
