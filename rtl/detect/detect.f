rtl/detect/pbd_detect_pkg.sv
rtl/detect/pbd_detect_reader.sv
rtl/detect/pbd_detect_recip.sv
rtl/detect/pbd_detect_mult.sv
rtl/detect/pbd_coarse_mult.sv
rtl/detect/pbd_detect_lag_bank.sv
rtl/detect/pbd_detect_correlator.sv
rtl/detect/pbd_detect_peak.sv
rtl/detect/pbd_detect.sv
rtl/detect/pbd_coarse_bias_pkg.sv
rtl/detect/pbd_coarse_mf.sv
rtl/detect/pbd_coarse_cordic.sv
rtl/detect/pbd_coarse_back.sv
rtl/detect/pbd_coarse.sv
