rtl/ingest/pbd_ingest_pkg.sv
rtl/ingest/pbd_ingest_frame_start.sv
rtl/ingest/pbd_ingest.sv
rtl/ingest/pbd_pool_freelist.sv
rtl/ingest/pbd_pool_banks.sv
rtl/ingest/pbd_pool_reader.sv
rtl/ingest/pbd_pool_release.sv
rtl/ingest/pbd_pool_gather.sv
rtl/ingest/pbd_pool.sv
