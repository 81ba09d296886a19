rtl/wfec_pkg.sv
rtl/wfec_ram_sp.sv
rtl/wfec_ram_2p.sv
rtl/wfec_fifo.sv
rtl/wfec_dma.sv
rtl/wfec_ctrl.sv
rtl/wfec_ratedm.sv
rtl/wfec_llr_buf.sv
rtl/wfec_arp.sv
rtl/wfec_siso.sv
rtl/wfec_iter.sv
rtl/wfec_top.sv
