`verilator_config

// The PDK's SRAM models are read only by make ram-map. They are third-party code, so their warnings are left as they are.
lint_off -file "*/sg13g2_sram/verilog/*"
