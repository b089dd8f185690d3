rtl/tce_seq.sv
