// Port cover points in every simulation that holds the instance

bind pbd_top pbd_port_cover u_port_cover (.*);
