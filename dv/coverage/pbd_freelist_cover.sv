// Free list cover point

module pbd_freelist_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pop,
    input logic fresh_left
);

  // A page returned by a burst is handed out again
  c_page_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !fresh_left);

endmodule
