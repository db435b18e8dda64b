rtl/chk/crs_regs_chk.sv
rtl/chk/crs_rx_front_chk.sv
