// Free list properties in every simulation that holds the unit

bind pbd_pool_freelist pbd_pool_freelist_props #(
    .PAGES(PAGES)
) u_freelist_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .checking    (1'b1),
    .i_pop       (i_pop),
    .o_available (o_available),
    .o_pending   (o_pending),
    .o_page      (o_page),
    .i_push      (i_push),
    .i_push_page (i_push_page),
    .o_free_count(o_free_count)
);
