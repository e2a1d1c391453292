rtl/csr/pbd_csr_pkg.sv
rtl/csr/pbd_csr_defaults_pkg.sv
rtl/csr/pbd_csr_stats.sv
rtl/csr/pbd_csr.sv
