`verilator_config

// The demodulator package carries the sizes and types of every unit, which no single unit uses in full.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_dmd_pkg.sv"
