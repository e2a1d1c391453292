# Coarse estimator, original against mutant M12, by Yosys equivalence checking
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/common/pbd_ram_1r1w_asap7.sv gold/rtl/common/pbd_ram_1r1w.sv gold/rtl/common/pbd_fifo.sv gold/rtl/detect/pbd_detect_pkg.sv gold/rtl/detect/pbd_detect_mult.sv gold/rtl/detect/pbd_detect_reader.sv gold/rtl/detect/pbd_detect_recip.sv gold/rtl/detect/pbd_coarse_cordic.sv gold/rtl/detect/pbd_coarse_mf.sv gold/rtl/detect/pbd_coarse_back.sv gold/rtl/detect/pbd_coarse.sv --top pbd_coarse
prep -top pbd_coarse
flatten
memory_map
opt_clean
rename pbd_coarse gold
design -stash gold
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/common/pbd_ram_1r1w_asap7.sv gate/rtl/common/pbd_ram_1r1w.sv gate/rtl/common/pbd_fifo.sv gate/rtl/detect/pbd_detect_pkg.sv gate/rtl/detect/pbd_detect_mult.sv gate/rtl/detect/pbd_detect_reader.sv gate/rtl/detect/pbd_detect_recip.sv gate/rtl/detect/pbd_coarse_cordic.sv gate/rtl/detect/pbd_coarse_mf.sv gate/rtl/detect/pbd_coarse_back.sv gate/rtl/detect/pbd_coarse.sv --top pbd_coarse
prep -top pbd_coarse
flatten
memory_map
opt_clean
rename pbd_coarse gate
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
