rtl/tce_csr.sv
