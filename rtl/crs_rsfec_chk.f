rtl/chk/crs_regs_chk.sv
