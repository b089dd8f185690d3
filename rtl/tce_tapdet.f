rtl/tce_tapdet_div.sv
rtl/tce_tapdet_noise.sv
rtl/tce_tapdet_antenna.sv
rtl/tce_tapdet.sv
