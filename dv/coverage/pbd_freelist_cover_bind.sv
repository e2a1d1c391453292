// Page reuse cover point in every simulation that holds the free list

bind pbd_pool_freelist pbd_freelist_cover u_freelist_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_pop     (i_pop),
    .fresh_left(fresh_left)
);
