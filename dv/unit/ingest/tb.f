-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/unit/ingest/pbd_ingest_tb.sv
