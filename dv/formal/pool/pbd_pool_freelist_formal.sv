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

  // Count where the followed page is free: fresh, stored, in the read pipeline or prefetched
  logic [INDEX_W-1:0] slot;
  logic [  COUNT_W:0] copies;

  always_comb begin
    copies = (COUNT_W + 1)'(COUNT_W'(props.page_r) >= dut.fresh_r);
    for (int i = 0; i < PAGES; i++) begin
      slot = dut.read_pointer_r + INDEX_W'(i);
      if (COUNT_W'(i) < dut.stored_r && dut.u_store.g_array.memory_r[slot] == props.page_r) begin
        copies = copies + 1'b1;
      end
    end
    if (dut.in_flight_r[0] && dut.u_store.read_data_r == props.page_r) begin
      copies = copies + 1'b1;
    end
    if (dut.in_flight_r[1] && dut.u_store.g_output_register.output_r == props.page_r) begin
      copies = copies + 1'b1;
    end
    for (int i = 0; i < PREFETCH; i++) begin
      if (i < 32'(dut.prefetch_count_r) && dut.prefetch_r[i] == props.page_r) begin
        copies = copies + 1'b1;
      end
    end
  end

  // Strengthening invariants, proved with the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (props.held_r <= COUNT_W'(PAGES));
      assert (dut.fresh_r <= COUNT_W'(PAGES));
      assert (dut.stored_r <= COUNT_W'(PAGES));
      assert (dut.write_pointer_r == dut.read_pointer_r + dut.stored_r[INDEX_W-1:0]);
      assert (32'(dut.prefetch_count_r) + 32'(dut.in_flight_r[0]) + 32'(dut.in_flight_r[1])
              <= PREFETCH);
      assert (32'(dut.stored_r) + 32'(dut.prefetch_count_r) + 32'(dut.in_flight_r[0]) +
              32'(dut.in_flight_r[1]) + 32'(props.held_r) == 32'(dut.fresh_r));
      assert (copies + (COUNT_W + 1)'(props.owned_r) == 1);
    end
  end

endmodule
