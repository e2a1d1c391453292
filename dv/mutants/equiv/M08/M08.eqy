# Capacity adder stage, original against mutant M08

[gold]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/timeplan/pbd_timeplan_pkg.sv gold/rtl/timeplan/pbd_timeplan_capacity.sv --top pbd_timeplan_capacity
prep -top pbd_timeplan_capacity
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/timeplan/pbd_timeplan_pkg.sv gate/rtl/timeplan/pbd_timeplan_capacity.sv --top pbd_timeplan_capacity
prep -top pbd_timeplan_capacity
memory_map

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 4
