module hw_job_land_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        rd_alloc,
    input wire [15:0] rd_alloc_set,
    input wire [15:0] lnd_alloc,
    input wire [15:0] lnd_dead,
    input wire [15:0] lnd_done,
    input wire [15:0] lnd_release,
    input wire [79:0] lnd_beats,
    input wire        r_valid,
    input wire        r_id_ok,
    input wire        take,
    input wire [ 3:0] take_land,
    input wire        take_last,
    input wire [ 3:0] take_id,
    input wire [ 3:0] take_client,
    input wire        select,
    input wire [ 3:0] select_land,
    input wire [ 3:0] select_count,
    input wire        ram_write,
    input wire        ram_read
);

  localparam LAND_SLOTS = 16;

  // beats taken into and delivered out of every landing slot since it was allocated
  reg [4:0] arrived_q  [LAND_SLOTS];
  reg [4:0] delivered_q[LAND_SLOTS];
  reg       release_ok;

  wire [4:0] take_beats = lnd_beats[take_land*5+:5];
  wire [4:0] select_beats = lnd_beats[select_land*5+:5];
  wire [4:0] select_beats_done = delivered_q[select_land] + 5'(select_count);

  always @(*) begin
    release_ok = 1'b1;
    for (int i = 0; i < LAND_SLOTS; i++) begin
      if (lnd_release[i]) begin
        release_ok &= lnd_done[i] && (arrived_q[i] == lnd_beats[i*5+:5]) &&
            (lnd_dead[i] || (delivered_q[i] == lnd_beats[i*5+:5]));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAND_SLOTS; i++) begin
        arrived_q[i]   <= '0;
        delivered_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < LAND_SLOTS; i++) begin
        if (rd_alloc_set[i]) begin
          arrived_q[i]   <= '0;
          delivered_q[i] <= '0;
        end else begin
          if (take && (take_land == 4'(i))) arrived_q[i] <= arrived_q[i] + 1'b1;
          if (select && (select_land == 4'(i))) delivered_q[i] <= delivered_q[i] + 5'(select_count);
        end
      end
    end
  end

  // a slot is owned by one burst at a time and every accepted request gets one
  alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_alloc_set & lnd_alloc) == '0);

  alloc_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc |-> rd_alloc_set != '0);

  // every returned beat lands in its own burst's slot, within the burst
  beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_id_ok);

  beat_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> lnd_alloc[take_land] && take_id == take_client && arrived_q[take_land] < take_beats);

  burst_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> take_last == (arrived_q[take_land] + 1'b1 == take_beats));

  // beats leave once each, after they arrived, and a slot is freed only when drained
  deliver_arrived :
  assert property (@(posedge clk) disable iff (!rst_n)
    select |-> lnd_alloc[select_land] && select_beats_done <= arrived_q[select_land]);

  deliver_once :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> select_beats_done <= select_beats);

  release_drained :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok);

  ram_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ram_read));

  dead_release_cover :
  cover property (@(posedge clk) disable iff (!rst_n) (lnd_release & lnd_dead) != '0);

endmodule

bind hw_job_rd_land hw_job_land_sva u_land_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_alloc    (rd_alloc),
    .rd_alloc_set(rd_alloc_set),
    .lnd_alloc   (rd_lnd_alloc_q),
    .lnd_dead    (rd_lnd_dead_q),
    .lnd_done    (rd_lnd_done_q),
    .lnd_release (rd_lnd_release),
    .lnd_beats   ({
        rd_lnd_beats_q[15], rd_lnd_beats_q[14], rd_lnd_beats_q[13], rd_lnd_beats_q[12], rd_lnd_beats_q[11],
        rd_lnd_beats_q[10], rd_lnd_beats_q[9], rd_lnd_beats_q[8], rd_lnd_beats_q[7], rd_lnd_beats_q[6], rd_lnd_beats_q[5],
        rd_lnd_beats_q[4], rd_lnd_beats_q[3], rd_lnd_beats_q[2], rd_lnd_beats_q[1], rd_lnd_beats_q[0]
    }),
    .r_valid     (rd_r_valid_q),
    .r_id_ok     (rd_r_id_ok),
    .take        (rd_r_take),
    .take_land   (rd_r_land),
    .take_last   (rd_r_last_q),
    .take_id     (rd_r_id_q),
    .take_client (rd_lnd_client_q[rd_r_land]),
    .select      (rd_sel),
    .select_land (rd_sel_land),
    .select_count(rd_sel_count),
    .ram_write   (rd_wr_valid_q),
    .ram_read    (rd_s1_valid_q)
);
