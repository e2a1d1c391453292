// Free list miter for mutant M03

module M03_miter #(
    parameter int PAGES = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pop,
    input logic i_push,
    input logic [$clog2(PAGES)-1:0] i_push_page
);

  localparam int INDEX_W = $clog2(PAGES);
  localparam int COUNT_W = $clog2(PAGES + 1);

  logic gold_available, gate_available;
  logic gold_pending, gate_pending;
  logic [INDEX_W-1:0] gold_page, gate_page;
  logic [COUNT_W-1:0] gold_free_count, gate_free_count;
  logic reset_seen;

  gold_freelist gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pop       (i_pop),
      .o_available (gold_available),
      .o_pending   (gold_pending),
      .o_page      (gold_page),
      .i_push      (i_push),
      .i_push_page (i_push_page),
      .o_free_count(gold_free_count)
  );

  gate_freelist gate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pop       (i_pop),
      .o_available (gate_available),
      .o_pending   (gate_pending),
      .o_page      (gate_page),
      .i_push      (i_push),
      .i_push_page (i_push_page),
      .o_free_count(gate_free_count)
  );

  // Start in reset
  initial assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  initial reset_seen = 1'b0;

  // Drive the list as the pool does
  always_comb begin
    if (i_rst_n && reset_seen) begin
      assume (!i_pop || gold_available);
      assume (!i_push || gold_free_count < COUNT_W'(PAGES));
    end
  end

  // The page is taken only while one is available
  always @(posedge i_clk) begin
    if (i_rst_n && reset_seen) begin
      assert property (gold_available == gate_available && gold_pending == gate_pending &&
                       gold_free_count == gate_free_count &&
                       (!gold_available || gold_page == gate_page));
    end
  end

endmodule
