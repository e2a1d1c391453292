# Output order: one report and at most one payload per accepted burst, in acceptance order per
# carrier, at 3 contexts, 2 carriers and 2 payload buffers, unbounded by k-induction over 3 cycles
# with the harness's invariants
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . pbd_pkg.sv pbd_fifo.sv pbd_ram_1r1w.sv pbd_output_pkg.sv pbd_output_order.sv pbd_output_order_props.sv pbd_output_order_formal.sv --top pbd_output_order_formal
prep -top pbd_output_order_formal
flatten
memory_map
opt -fast
# Drop the report data bits that no property reads
splitcells
splitnets -driver
opt_clean

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/common/pbd_fifo.sv
../../../rtl/common/pbd_ram_1r1w.sv
../../../rtl/output/pbd_output_pkg.sv
../../../rtl/output/pbd_output_order.sv
../pbd_formal_defs.svh
pbd_output_order_props.sv
pbd_output_order_formal.sv
