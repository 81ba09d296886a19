`verilator_config

// The demodulator package carries the sizes of every unit, and a unit built alone uses only its own.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_dmd_pkg.sv"
