rtl/esn_mem.sv
