# Lag correlator, original against mutant M11, by Yosys equivalence checking
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/detect/pbd_detect_pkg.sv gold/rtl/detect/pbd_detect_mult.sv gold/rtl/detect/pbd_detect_correlator.sv --top pbd_detect_correlator
prep -top pbd_detect_correlator
flatten
memory_map
opt_clean
rename pbd_detect_correlator gold
design -stash gold
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/detect/pbd_detect_pkg.sv gate/rtl/detect/pbd_detect_mult.sv gate/rtl/detect/pbd_detect_correlator.sv --top pbd_detect_correlator
prep -top pbd_detect_correlator
flatten
memory_map
opt_clean
rename pbd_detect_correlator gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Pair every register and output by name, prove each pair on cones cut at shared logic first,
# then on whole cones, then all pairs together by induction
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -short
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
