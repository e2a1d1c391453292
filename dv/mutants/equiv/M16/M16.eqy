# Symbol generator, original against mutant M16

[gold]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/symdp/pbd_symdp_pkg.sv gold/rtl/symdp/pbd_symdp_symgen.sv --top pbd_symdp_symgen
prep -top pbd_symdp_symgen
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/symdp/pbd_symdp_pkg.sv gate/rtl/symdp/pbd_symdp_symgen.sv --top pbd_symdp_symgen
prep -top pbd_symdp_symgen
memory_map

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
