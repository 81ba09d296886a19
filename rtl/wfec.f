rtl/wfec_pkg.sv
rtl/wfec_ram_tile.sv
rtl/wfec_ram_sp.sv
rtl/wfec_ram_2p.sv
rtl/wfec_fifo.sv
rtl/wfec_fifo_ram.sv
rtl/wfec_skid.sv
rtl/wfec_out_client.sv
rtl/wfec_dma_split.sv
rtl/wfec_dma_fifo.sv
rtl/wfec_dma_rdc.sv
rtl/wfec_dma_wrc.sv
rtl/wfec_dma_addr.sv
rtl/wfec_dma_rd.sv
rtl/wfec_dma_wr.sv
rtl/wfec_dma.sv
rtl/wfec_ctrl_fetch.sv
rtl/wfec_ctrl_admit.sv
rtl/wfec_ctrl_err.sv
rtl/wfec_ctrl_seq.sv
rtl/wfec_ctrl_regs.sv
rtl/wfec_ctrl_halt.sv
rtl/wfec_ctrl_cpl.sv
rtl/wfec_ctrl.sv
rtl/wfec_ratedm_client.sv
rtl/wfec_ratedm_trk.sv
rtl/wfec_ratedm_wcb.sv
rtl/wfec_ratedm_grp.sv
rtl/wfec_ratedm_raw.sv
rtl/wfec_ratedm_read.sv
rtl/wfec_ratedm_out.sv
rtl/wfec_ratedm.sv
rtl/wfec_llr_buf.sv
rtl/wfec_arp.sv
rtl/wfec_siso_acs.sv
rtl/wfec_siso_extr.sv
rtl/wfec_siso.sv
rtl/wfec_iter_crc.sv
rtl/wfec_iter_pack.sv
rtl/wfec_iter_step.sv
rtl/wfec_iter.sv
rtl/wfec_vit_acs.sv
rtl/wfec_vit_best.sv
rtl/wfec_vit_wb.sv
rtl/wfec_vit_metric.sv
rtl/wfec_vit.sv
rtl/wfec_enc_circ.sv
rtl/wfec_enc_trellis.sv
rtl/wfec_enc.sv
rtl/wfec_out_merge.sv
rtl/wfec_inject_merge.sv
rtl/wfec_exec_merge.sv
rtl/wfec_gen_sel.sv
rtl/wfec_top.sv
