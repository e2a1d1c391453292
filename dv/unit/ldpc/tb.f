-f rtl/common/common.f
-f rtl/ldpc/ldpc.f
dv/common/pbd_tb_assert_hold.sv
dv/unit/ldpc/pbd_ldpc_tb.sv
