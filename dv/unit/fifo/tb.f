rtl/common/pbd_fifo.sv
dv/unit/fifo/pbd_fifo_tb.sv
