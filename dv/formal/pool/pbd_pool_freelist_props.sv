// Page ownership properties of the pool free list

`include "pbd_formal_defs.svh"

module pbd_pool_freelist_props #(
    parameter  int PAGES   = 128,
    localparam int INDEX_W = $clog2(PAGES),
    localparam int COUNT_W = $clog2(PAGES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic checking,

    input logic               i_pop,
    input logic               o_available,
    input logic               o_pending,
    input logic [INDEX_W-1:0] o_page,

    input logic               i_push,
    input logic [INDEX_W-1:0] i_push_page,

    input logic [COUNT_W-1:0] o_free_count
);

  // Count the pages handed out and not yet returned
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_pop) - COUNT_W'(i_push);
    end
  end

  // Follow ownership of every page in simulation, and of one arbitrary page in a proof, which
  // covers every page and keeps the solver from counting distinct pages
  logic pop_owned;
  logic push_owned;

`ifdef FORMAL
  logic [INDEX_W-1:0] page_r;
  logic owned_r;

  always_ff @(posedge i_clk) page_r <= page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= 1'b0;
    end else if (i_pop && o_page == page_r) begin
      owned_r <= 1'b1;
    end else if (i_push && i_push_page == page_r) begin
      owned_r <= 1'b0;
    end
  end

  assign pop_owned  = (o_page == page_r) && owned_r;
  assign push_owned = (i_push_page != page_r) || owned_r;
`else
  logic [PAGES-1:0] owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (i_push) owned_r[i_push_page] <= 1'b0;
      if (i_pop) owned_r[o_page] <= 1'b1;
    end
  end

  assign pop_owned  = owned_r[o_page];
  assign push_owned = owned_r[i_push_page];
`endif

  // Contract of the pool: take a page only while one is available, return only pages held
  `PBD_ASSUME(m_pop_available, !i_pop || o_available)
  `PBD_ASSUME(m_push_owned, !i_push || push_owned)
  `PBD_ASSUME(m_push_held, !i_push || held_r != '0)

  // No page has two owners
  `PBD_ASSERT(p_page_single_owner, !i_pop || !pop_owned)
  `PBD_ASSERT(p_page_in_range, !o_available || 32'(o_page) < PAGES)

  // Every returned page is counted free exactly once and can be taken again
  `PBD_ASSERT(p_free_count, o_free_count == COUNT_W'(PAGES) - held_r)
  `PBD_ASSERT(p_free_reachable, (held_r == COUNT_W'(PAGES)) || o_available || o_pending)

endmodule
