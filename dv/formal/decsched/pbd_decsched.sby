# Decoder scheduler at 4 queue slots and 2 payload buffers, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_decsched.sv pbd_decsched_formal.sv --top pbd_decsched_formal
prep -top pbd_decsched_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/output/pbd_decsched.sv
pbd_decsched_formal.sv
