-f rtl/common/common.f
-f rtl/symdp/symdp.f
dv/unit/symdp/pbd_symdp_tb.sv
