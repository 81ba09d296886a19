`verilator_config

// The package also carries constants for the Viterbi decoder, the encoders and the register map, which not every build uses.
lint_off -rule UNUSEDPARAM -file "*rtl/wfec_pkg.sv"
