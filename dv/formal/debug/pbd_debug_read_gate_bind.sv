// Read gate properties in every simulation that holds the gate

bind pbd_debug_read_gate pbd_debug_read_gate_props #(
    .DATA_W(DATA_W)
) u_read_gate_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .checking       (1'b1),
    .i_stop         (i_stop),
    .i_continue     (i_continue),
    .i_step         (i_step),
    .i_granularity  (i_granularity),
    .i_address_valid(i_address_valid),
    .o_address_ready(o_address_ready),
    .i_address      (i_address),
    .o_address_valid(o_address_valid),
    .i_address_ready(i_address_ready),
    .i_data_valid   (i_data_valid),
    .i_data_ready   (i_data_ready),
    .i_data_last    (i_data_last),
    .o_closed       (o_closed),
    .o_quiet        (o_quiet),
    .o_held         (o_held),
    .o_waiting      (o_waiting),
    .o_passed       (o_passed),
    .o_unit_passed  (o_unit_passed),
    .o_step_event   (o_step_event)
);
