rtl/demap/pbd_demap_pkg.sv
rtl/demap/pbd_demap_tables_pkg.sv
rtl/demap/pbd_demap_multiply.sv
rtl/demap/pbd_demap_square.sv
rtl/demap/pbd_demap_symbol.sv
rtl/demap/pbd_demap_scale.sv
rtl/demap/pbd_demap_apsk.sv
rtl/demap/pbd_demap_esn0.sv
rtl/demap/pbd_demap_combined.sv
rtl/demap/pbd_demap_report.sv
rtl/demap/pbd_demap_refit.sv
rtl/demap/pbd_demap_final.sv
rtl/demap/pbd_demap_store.sv
rtl/demap/pbd_demap_decoded.sv
rtl/demap/pbd_demap_fit.sv
rtl/demap/pbd_demap_walk.sv
rtl/demap/pbd_demap.sv
rtl/demap/pbd_raterec_divider.sv
rtl/demap/pbd_raterec_owner.sv
rtl/demap/pbd_raterec_stream.sv
rtl/demap/pbd_raterec_bank.sv
rtl/demap/pbd_raterec.sv
