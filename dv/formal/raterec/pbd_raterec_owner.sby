# LLR buffer ownership at 4 buffers and 4 contexts, bounded: abc pdr did not finish in 15 minutes
[options]
mode bmc
depth 36

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_ram_1r1w.sv pbd_fifo.sv pbd_demap_pkg.sv pbd_raterec_divider.sv pbd_raterec_owner.sv pbd_raterec_owner_formal.sv --top pbd_raterec_owner_formal
prep -top pbd_raterec_owner_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/common/pbd_ram_1r1w.sv
../../../rtl/common/pbd_fifo.sv
../../../rtl/demap/pbd_demap_pkg.sv
../../../rtl/demap/pbd_raterec_divider.sv
../../../rtl/demap/pbd_raterec_owner.sv
pbd_raterec_owner_formal.sv
