rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
rtl/wfec_fifo.sv
rtl/wfec_dmd_acq_cordic.sv
rtl/wfec_dmd_acq_sched.sv
rtl/wfec_dmd_acq_corr.sv
rtl/wfec_dmd_acq_est.sv
rtl/wfec_dmd_acq.sv
