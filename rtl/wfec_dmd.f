rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
