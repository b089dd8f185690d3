rtl/tce_refill_pkg.sv
rtl/tce_refill_jobs.sv
rtl/tce_refill_reader.sv
rtl/tce_refill_front.sv
rtl/tce_refill_interp.sv
rtl/tce_refill_threshold.sv
rtl/tce_refill_excise.sv
rtl/tce_refill_forward.sv
rtl/tce_refill.sv
