+incdir+rtl
rtl/sgr_pkg.sv
rtl/sgr_rst_sync.sv
rtl/sgr_ingress.sv
rtl/sgr_repair.sv
rtl/sgr_range_fft.sv
rtl/sgr_cube_writer.sv
rtl/sgr_mem_port.sv
rtl/sgr_doppler.sv
rtl/sgr_cfar.sv
rtl/sgr_det_list.sv
rtl/sgr_angle.sv
rtl/sgr_pcloud.sv
rtl/sgr_ctrl.sv
rtl/sgr_top.sv
