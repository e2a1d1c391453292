+define+PBD_ASAP7_MACROS
-f rtl/common/common.f
-f syn/asap7/models/models.f
dv/unit/ram/pbd_ram_tb.sv
