+define+PBD_ASAP7_MACROS
-f rtl/common/common.f
-f syn/asap7/models/models.f
-f rtl/ldpc/ldpc.f
dv/common/pbd_tb_assert_hold.sv
dv/unit/ldpc/pbd_ldpc_tb.sv
