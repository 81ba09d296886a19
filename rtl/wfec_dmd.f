rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
rtl/wfec_ram_tile.sv
rtl/wfec_ram_2p.sv
rtl/wfec_fifo.sv
rtl/wfec_dmd_ddc_sine.sv
rtl/wfec_dmd_ddc_load.sv
rtl/wfec_dmd_ddc_lane.sv
rtl/wfec_dmd_ddc.sv
rtl/wfec_dmd_mf.sv
rtl/wfec_dmd_sbuf.sv
