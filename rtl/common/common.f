rtl/common/pbd_pkg.sv
rtl/common/pbd_reset_pipe.sv
rtl/common/pbd_ram_sp.sv
rtl/common/pbd_ram_sp_asap7.sv
rtl/common/pbd_ram_1r1w.sv
rtl/common/pbd_ram_1r1w_asap7.sv
rtl/common/pbd_fifo.sv
rtl/common/pbd_skid.sv
