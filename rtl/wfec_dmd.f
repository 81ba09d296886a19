rtl/wfec_pkg.sv
rtl/wfec_dmd_pkg.sv
rtl/wfec_fifo.sv
rtl/wfec_ram_tile.sv
rtl/wfec_ram_2p.sv
rtl/wfec_dmd_car_sin.sv
rtl/wfec_dmd_car_in.sv
rtl/wfec_dmd_car_fit.sv
rtl/wfec_dmd_car_out.sv
rtl/wfec_dmd_car.sv
rtl/wfec_dmd_demap.sv
