rtl/tce_mem_banks.sv
rtl/tce_mem.sv
