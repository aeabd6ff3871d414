module hw_stg_page #(
    parameter PAGES  = 256,
    parameter PAGE_W = 8
) (
    clk,
    rst_n,
    pg_alloc,
    pg_alloc_page,
    pg_free_count,
    pg_free,
    pg_free_page,
    pg_link_we,
    pg_link_page,
    pg_link_next,
    pg_walk_page,
    pg_walk_next
);

  input wire clk;
  input wire rst_n;
  input wire pg_alloc;
  output wire [PAGE_W-1:0] pg_alloc_page;
  output wire [PAGE_W:0] pg_free_count;
  input wire pg_free;
  input wire [PAGE_W-1:0] pg_free_page;
  input wire pg_link_we;
  input wire [PAGE_W-1:0] pg_link_page;
  input wire [PAGE_W-1:0] pg_link_next;
  input wire [PAGE_W-1:0] pg_walk_page;
  output wire [PAGE_W-1:0] pg_walk_next;

  localparam [PAGE_W:0] PAGE_COUNT = PAGES;

  reg  [  PAGE_W:0] pg_fresh_q;
  reg  [  PAGE_W:0] pg_free_count_q;
  reg  [PAGE_W-1:0] pg_link_mem     [0:PAGES-1];

  wire              pg_fresh_left;
  wire              pg_list_pop;
  wire [PAGE_W-1:0] pg_list_page;

  // free list status is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire              pg_list_valid;
  wire              pg_list_ready;
  wire [  PAGE_W:0] pg_list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // pages never handed out since reset come from a counter, so the free list starts empty
  assign pg_fresh_left = (pg_fresh_q != PAGE_COUNT);
  assign pg_list_pop   = pg_alloc && !pg_fresh_left;
  assign pg_alloc_page = pg_fresh_left ? pg_fresh_q[PAGE_W-1:0] : pg_list_page;
  assign pg_free_count = pg_free_count_q;

  hw_fifo #(
      .WIDTH  (PAGE_W),
      .DEPTH  (PAGES),
      .DEPTH_W(PAGE_W)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_flush(1'b0),
      .in_valid  (pg_free),
      .in_ready  (pg_list_ready),
      .in_data   (pg_free_page),
      .out_valid (pg_list_valid),
      .out_ready (pg_list_pop),
      .out_data  (pg_list_page),
      .fifo_count(pg_list_count)
  );

  // free count and fresh pages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_fresh_q      <= {(PAGE_W + 1) {1'b0}};
      pg_free_count_q <= PAGE_COUNT;
    end else begin
      if (pg_alloc && pg_fresh_left) begin
        pg_fresh_q <= pg_fresh_q + 1'b1;
      end
      pg_free_count_q <= pg_free_count_q + {{PAGE_W{1'b0}}, pg_free} - {{PAGE_W{1'b0}}, pg_alloc};
    end
  end

  // next-page links
  always @(posedge clk) begin
    if (pg_link_we) begin
      pg_link_mem[pg_link_page] <= pg_link_next;
    end
  end

  assign pg_walk_next = pg_link_mem[pg_walk_page];

endmodule
