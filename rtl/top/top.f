-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/timeplan/timeplan.f
-f rtl/detect/detect.f
-f rtl/symdp/symdp.f
-f rtl/demap/demap.f
-f rtl/ldpc/ldpc.f
-f rtl/output/output.f
-f rtl/csr/csr.f
-f rtl/debug/debug.f
rtl/top/pbd_top.sv
