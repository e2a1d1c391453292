[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_decsched.sv pbd_decsched_formal.sv --top pbd_decsched_formal
prep -top pbd_decsched_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/output/pbd_decsched.sv
pbd_decsched_formal.sv
