rtl/esn_binner_regs.sv
rtl/esn_binner_intake.sv
rtl/esn_binner_scan.sv
rtl/esn_binner_sets.sv
rtl/esn_binner_class.sv
rtl/esn_binner_results.sv
rtl/esn_binner.sv
rtl/esn_sensor.sv
