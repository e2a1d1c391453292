# LLR buffer ownership at 4 buffers and 4 contexts, unbounded by k-induction over 4 cycles with
# the harness's invariants
[options]
mode prove
depth 4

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
