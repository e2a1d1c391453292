rtl/ldpc/pbd_ldpc_pkg.sv
rtl/ldpc/pbd_ldpc_schedule_pkg.sv
rtl/ldpc/pbd_ldpc_shift_reduce.sv
rtl/ldpc/pbd_ldpc_schedule.sv
rtl/ldpc/pbd_ldpc_shifter.sv
rtl/ldpc/pbd_ldpc_subtract.sv
rtl/ldpc/pbd_ldpc_cnu.sv
rtl/ldpc/pbd_ldpc_update.sv
rtl/ldpc/pbd_ldpc_syndrome.sv
rtl/ldpc/pbd_ldpc_check.sv
rtl/ldpc/pbd_ldpc_decoder.sv
rtl/ldpc/pbd_ldpc_esn0.sv
rtl/ldpc/pbd_ldpc.sv
