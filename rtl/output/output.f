rtl/output/pbd_output_pkg.sv
rtl/output/pbd_decsched.sv
rtl/output/pbd_output_intake.sv
rtl/output/pbd_output_verdict.sv
rtl/output/pbd_output_order.sv
rtl/output/pbd_output_writer.sv
rtl/output/pbd_output_stream.sv
rtl/output/pbd_output.sv
