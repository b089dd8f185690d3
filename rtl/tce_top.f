rtl/tce_pkg.sv
rtl/tce_ram_sp.sv
rtl/tce_rf_2p.sv
-f rtl/tce_xform.f
-f rtl/tce_ingest.f
-f rtl/tce_mem.f
-f rtl/tce_refill.f
-f rtl/tce_tapdet.f
-f rtl/tce_seq.f
-f rtl/tce_out.f
-f rtl/tce_csr.f
rtl/tce_top.sv
