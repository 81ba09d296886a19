rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
rtl/wfec_fifo.sv
rtl/wfec_dmd_trk_interp.sv
rtl/wfec_dmd_trk_loop.sv
rtl/wfec_dmd_trk.sv
