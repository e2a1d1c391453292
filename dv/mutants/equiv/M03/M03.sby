# Free list, original against mutant M03, unbounded with abc pdr at PAGES = 16
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/common/pbd_ram_1r1w.sv gold/rtl/ingest/pbd_pool_freelist.sv --top pbd_pool_freelist -G PAGES=16
rename pbd_pool_freelist gold_freelist
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/common/pbd_ram_1r1w.sv gate/rtl/ingest/pbd_pool_freelist.sv --top pbd_pool_freelist -G PAGES=16
rename pbd_pool_freelist gate_freelist
read_verilog -sv -formal M03_miter.sv
chparam -set PAGES 16 M03_miter
prep -top M03_miter
memory_map
# The mutant's out-of-range read comes in as x, so let it take any value
setundef -anyseq

[files]
gold
gate
M03_miter.sv
