rtl/common/pbd_reset_pipe.sv
syn/asap7/reset_fanout/pbd_reset_fanout_bank.sv
syn/asap7/reset_fanout/pbd_reset_fanout.sv
