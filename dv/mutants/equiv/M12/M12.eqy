# Coarse frequency search, original against mutant M12

[gold]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/common/pbd_ram_1r1w_asap7.sv gold/rtl/common/pbd_ram_1r1w.sv gold/rtl/common/pbd_fifo.sv gold/rtl/detect/pbd_detect_pkg.sv gold/rtl/detect/pbd_detect_mult.sv gold/rtl/detect/pbd_detect_reader.sv gold/rtl/detect/pbd_detect_recip.sv gold/rtl/detect/pbd_coarse_cordic.sv gold/rtl/detect/pbd_coarse_mf.sv gold/rtl/detect/pbd_coarse_back.sv gold/rtl/detect/pbd_coarse.sv --top pbd_coarse
prep -top pbd_coarse
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/common/pbd_ram_1r1w_asap7.sv gate/rtl/common/pbd_ram_1r1w.sv gate/rtl/common/pbd_fifo.sv gate/rtl/detect/pbd_detect_pkg.sv gate/rtl/detect/pbd_detect_mult.sv gate/rtl/detect/pbd_detect_reader.sv gate/rtl/detect/pbd_detect_recip.sv gate/rtl/detect/pbd_coarse_cordic.sv gate/rtl/detect/pbd_coarse_mf.sv gate/rtl/detect/pbd_coarse_back.sv gate/rtl/detect/pbd_coarse.sv --top pbd_coarse
prep -top pbd_coarse
memory_map

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
