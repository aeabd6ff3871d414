module hw_dec_seq_miter (
    input wire clk,
    input wire rc_valid,
    input wire [1:0] rc_slot,
    input wire [1:0] rc_type,
    input wire [9:0] rc_len,
    input wire rc_half,
    input wire [63:0] rc_first,
    input wire [63:0] rc_delta,
    input wire rc_fixed,
    input wire rc_eoj,
    input wire [31:0] rc_soff,
    input wire [39:0] rc_doff,
    input wire credit_ok,
    input wire [3:0] job_kill
);

  localparam OUT_W = 296;

  reg rst_n = 1'b0;
  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  // both copies leave reset together after the first cycle
  always @(posedge clk) rst_n <= 1'b1;

  gold u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .rc_valid         (rc_valid),
      .rc_ready         (gold_out[0]),
      .rc_slot          (rc_slot),
      .rc_type          (rc_type),
      .rc_len           (rc_len),
      .rc_half          (rc_half),
      .rc_first         (rc_first),
      .rc_delta         (rc_delta),
      .rc_fixed         (rc_fixed),
      .rc_eoj           (rc_eoj),
      .rc_soff          (rc_soff),
      .rc_doff          (rc_doff),
      .credit_ok        (credit_ok),
      .job_kill         (job_kill),
      .rb_rd_en         (gold_out[1]),
      .rb_rd_half       (gold_out[2]),
      .rb_rd_group      (gold_out[7:3]),
      .rb_release       (gold_out[8]),
      .rb_release_half  (gold_out[9]),
      .issue            (gold_out[10]),
      .issue_slot       (gold_out[12:11]),
      .op_valid_s2      (gold_out[13]),
      .op_slot_s2       (gold_out[15:14]),
      .op_eoj_s2        (gold_out[16]),
      .op_repeat_s2     (gold_out[17]),
      .op_delta_s2      (gold_out[18]),
      .op_patched_s2    (gold_out[19]),
      .op_fixed_s2      (gold_out[20]),
      .op_first_group_s2(gold_out[21]),
      .op_count_s2      (gold_out[26:22]),
      .op_row_s2        (gold_out[58:27]),
      .op_row_end_s2    (gold_out[91:59]),
      .op_value_s2      (gold_out[155:92]),
      .op_step_s2       (gold_out[219:156]),
      .op_soff_s2       (gold_out[251:220]),
      .op_doff_s2       (gold_out[291:252]),
      .seq_busy         (gold_out[295:292])
  );

  gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .rc_valid         (rc_valid),
      .rc_ready         (gate_out[0]),
      .rc_slot          (rc_slot),
      .rc_type          (rc_type),
      .rc_len           (rc_len),
      .rc_half          (rc_half),
      .rc_first         (rc_first),
      .rc_delta         (rc_delta),
      .rc_fixed         (rc_fixed),
      .rc_eoj           (rc_eoj),
      .rc_soff          (rc_soff),
      .rc_doff          (rc_doff),
      .credit_ok        (credit_ok),
      .job_kill         (job_kill),
      .rb_rd_en         (gate_out[1]),
      .rb_rd_half       (gate_out[2]),
      .rb_rd_group      (gate_out[7:3]),
      .rb_release       (gate_out[8]),
      .rb_release_half  (gate_out[9]),
      .issue            (gate_out[10]),
      .issue_slot       (gate_out[12:11]),
      .op_valid_s2      (gate_out[13]),
      .op_slot_s2       (gate_out[15:14]),
      .op_eoj_s2        (gate_out[16]),
      .op_repeat_s2     (gate_out[17]),
      .op_delta_s2      (gate_out[18]),
      .op_patched_s2    (gate_out[19]),
      .op_fixed_s2      (gate_out[20]),
      .op_first_group_s2(gate_out[21]),
      .op_count_s2      (gate_out[26:22]),
      .op_row_s2        (gate_out[58:27]),
      .op_row_end_s2    (gate_out[91:59]),
      .op_value_s2      (gate_out[155:92]),
      .op_step_s2       (gate_out[219:156]),
      .op_soff_s2       (gate_out[251:220]),
      .op_doff_s2       (gate_out[291:252]),
      .seq_busy         (gate_out[295:292])
  );

  // Handshakes and busy flags are compared in every cycle. A field is compared in the cycles
  // its valid is high, because the decode unit loads the stage-one fields only into
  // registers enabled by op_valid_s2 (hw_dec.v, hw_dec_merge.v).
  wire gold_read = gold_out[1];
  wire gold_release = gold_out[8];
  wire gold_issue = gold_out[10];
  wire gold_valid = gold_out[13];

  always @(*) begin
    if (rst_n) begin
      a_control : assert ({gold_out[13], gold_out[10], gold_out[8], gold_out[1:0], gold_out[295:292]} ==
                          {gate_out[13], gate_out[10], gate_out[8], gate_out[1:0], gate_out[295:292]});
      if (gold_read) a_read : assert (gold_out[7:2] == gate_out[7:2]);
      if (gold_release) a_release : assert (gold_out[9] == gate_out[9]);
      if (gold_issue) a_issue : assert (gold_out[12:11] == gate_out[12:11]);
      if (gold_valid) a_stage : assert (gold_out[OUT_W-1:14] == gate_out[OUT_W-1:14]);
    end
  end

endmodule
