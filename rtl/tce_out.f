rtl/tce_out.sv
