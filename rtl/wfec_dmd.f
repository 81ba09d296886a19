rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
rtl/wfec_ram_tile.sv
rtl/wfec_ram_sp.sv
rtl/wfec_ram_2p.sv
rtl/wfec_fifo.sv
rtl/wfec_fifo_ram.sv
rtl/wfec_dmd_ddc_sine.sv
rtl/wfec_dmd_ddc_load.sv
rtl/wfec_dmd_ddc_lane.sv
rtl/wfec_dmd_ddc.sv
rtl/wfec_dmd_mf.sv
rtl/wfec_dmd_sbuf.sv
rtl/wfec_dmd_acq_cordic.sv
rtl/wfec_dmd_acq_sched.sv
rtl/wfec_dmd_acq_corr.sv
rtl/wfec_dmd_acq_est.sv
rtl/wfec_dmd_acq.sv
rtl/wfec_dmd_trk_interp.sv
rtl/wfec_dmd_trk_loop.sv
rtl/wfec_dmd_trk_fetch.sv
rtl/wfec_dmd_trk.sv
rtl/wfec_dmd_car_sin.sv
rtl/wfec_dmd_car_in.sv
rtl/wfec_dmd_car_fit.sv
rtl/wfec_dmd_car_out.sv
rtl/wfec_dmd_car.sv
rtl/wfec_dmd_demap.sv
rtl/wfec_dmd_ctrl_regs.sv
rtl/wfec_dmd_ctrl_conv.sv
rtl/wfec_dmd_ctrl_fetch.sv
rtl/wfec_dmd_ctrl_chan.sv
rtl/wfec_dmd_ctrl_rpt.sv
rtl/wfec_dmd_ctrl_halt.sv
rtl/wfec_dmd_ctrl.sv
rtl/wfec_dma_split.sv
rtl/wfec_dma_addr.sv
rtl/wfec_dmd_dma_rd.sv
rtl/wfec_dmd_dma_wr.sv
rtl/wfec_dmd_dma.sv
rtl/wfec_dmd_top.sv
