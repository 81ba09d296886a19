`verilator_config

// The package also carries constants for the Viterbi decoder, the encoders and the register map, which not every build uses.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_pkg.sv"

// The demodulator package carries the sizes and types of every demodulator unit, which a build of one unit does not all use.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_dmd_pkg.sv"
