# Pool free list: one owner a page and every returned page freed once, at 8 pages and 2
# prefetched, unbounded by k-induction over 3 cycles with the harness's invariants
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . pbd_pkg.sv pbd_ram_1r1w.sv pbd_pool_freelist.sv pbd_pool_freelist_props.sv pbd_pool_freelist_formal.sv --top pbd_pool_freelist_formal
prep -top pbd_pool_freelist_formal
memory_map

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/common/pbd_ram_1r1w.sv
../../../rtl/ingest/pbd_pool_freelist.sv
../pbd_formal_defs.svh
pbd_pool_freelist_props.sv
pbd_pool_freelist_formal.sv
