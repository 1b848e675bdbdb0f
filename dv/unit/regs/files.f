rtl/esn_pkg.sv
rtl/esn_regs.sv
