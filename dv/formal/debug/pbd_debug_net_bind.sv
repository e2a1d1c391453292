// Event network properties in every simulation that holds the network

bind pbd_debug_net pbd_debug_net_props #(
    .GATES(GATES)
) u_net_props (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_port_rst_n      (i_port_rst_n),
    .checking          (1'b1),
    .i_monitor_hit     (i_monitor_hit),
    .i_monitor_stop    (i_monitor_stop),
    .i_command_stop    (i_command_stop),
    .i_command_continue(i_command_continue),
    .i_command_step    (i_command_step),
    .i_step_end        (i_step_end),
    .i_external        (i_external),
    .i_external_enable (i_external_enable),
    .i_event_out_select(i_event_out_select),
    .i_step_gate       (i_step_gate),
    .o_cause           (o_cause),
    .o_stop            (o_stop),
    .o_continue        (o_continue),
    .o_step            (o_step),
    .o_stop_status     (o_stop_status),
    .o_continue_status (o_continue_status),
    .o_debug_event     (o_debug_event)
);
