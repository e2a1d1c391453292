-f rtl/common/common.f
-f rtl/ldpc/ldpc.f
dv/unit/ldpc/pbd_ldpc_tb.sv
