-f rtl/common/common.f
-f rtl/csr/csr.f
dv/unit/csr/pbd_csr_tb.sv
