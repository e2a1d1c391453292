# Lag correlator, original against mutant M11

[gold]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/detect/pbd_detect_pkg.sv gold/rtl/detect/pbd_detect_mult.sv gold/rtl/detect/pbd_detect_correlator.sv --top pbd_detect_correlator
prep -top pbd_detect_correlator
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/detect/pbd_detect_pkg.sv gate/rtl/detect/pbd_detect_mult.sv gate/rtl/detect/pbd_detect_correlator.sv --top pbd_detect_correlator
prep -top pbd_detect_correlator
memory_map

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
