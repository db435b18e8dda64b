rtl/chk/crs_regs_chk.sv
rtl/chk/crs_rx_front_chk.sv
rtl/chk/crs_delay_buffer_chk.sv
rtl/chk/crs_soft_queue_chk.sv
rtl/chk/crs_rx_out_chk.sv
rtl/chk/crs_chien_forney_chk.sv
rtl/chk/crs_syndrome_chk.sv
rtl/chk/crs_ers_queue_chk.sv
rtl/chk/crs_bm_chk.sv
rtl/chk/crs_hdr_ctx_chk.sv
rtl/chk/crs_hdr_dec_chk.sv
rtl/chk/crs_hbank_chk.sv
rtl/chk/crs_encoder_chk.sv
rtl/chk/crs_lrs_select_chk.sv
rtl/chk/crs_chase_chk.sv
rtl/chk/crs_erasure_chk.sv
rtl/chk/crs_key_equation_chk.sv
rtl/chk/crs_rx_marks_chk.sv
rtl/chk/crs_rx_runs_chk.sv
rtl/chk/crs_chien_errata_chk.sv
