-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/unit/pool/pbd_pool_tb.sv
