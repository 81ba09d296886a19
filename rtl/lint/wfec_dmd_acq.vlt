`verilator_config

// The demodulator package holds the sizes and fields of every unit, and a build of one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_dmd_pkg.sv"
