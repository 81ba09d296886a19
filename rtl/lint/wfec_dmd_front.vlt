`verilator_config

// The demodulator package carries the sizes and types of every unit, so a front-end build leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_dmd_pkg.sv"
