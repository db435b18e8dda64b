rtl/pkg/crs_pkg.sv
rtl/pkg/crs_gf_pkg.sv
rtl/common/crs_reset_sync.sv
rtl/common/crs_gf_mul.sv
rtl/common/crs_gf_inv.sv
rtl/common/crs_syndrome.sv
rtl/ram/crs_ram_sp.sv
rtl/rx/crs_rx_front.sv
rtl/rx/crs_bm.sv
rtl/rx/crs_chien_forney.sv
rtl/rx/crs_delay_buffer.sv
rtl/rx/crs_soft_queue.sv
rtl/rx/crs_rx_out.sv
rtl/tx/crs_encoder.sv
rtl/regs/crs_regs.sv
rtl/top/crs_rsfec_top.sv
