// Pool free list proof harness

module pbd_pool_freelist_formal #(
    parameter int PAGES = 8,
    parameter int PREFETCH = 2,
    localparam int INDEX_W = $clog2(PAGES)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_pop,
    input logic               i_push,
    input logic [INDEX_W-1:0] i_push_page
);

  localparam int COUNT_W = $clog2(PAGES + 1);

  logic available;
  logic pending;
  logic [INDEX_W-1:0] page;
  logic [COUNT_W-1:0] free_count;
  logic started_r = 1'b0;

  pbd_pool_freelist #(
      .PAGES   (PAGES),
      .PREFETCH(PREFETCH)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pop       (i_pop),
      .o_available (available),
      .o_pending   (pending),
      .o_page      (page),
      .i_push      (i_push),
      .i_push_page (i_push_page),
      .o_free_count(free_count)
  );

  pbd_pool_freelist_props #(
      .PAGES(PAGES)
  ) props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .checking    (started_r),
      .i_pop       (i_pop),
      .o_available (available),
      .o_pending   (pending),
      .o_page      (page),
      .i_push      (i_push),
      .i_push_page (i_push_page),
      .o_free_count(free_count)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

endmodule
