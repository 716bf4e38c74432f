`verilator_config

// Testbench, model and PDK models carry no coverage points
coverage_off -file "dv/*"
coverage_off -file "*/sg13g2_sram/*"
coverage_off -file "*/verilated_std.sv"
