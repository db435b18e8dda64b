rtl/pkg/crs_pkg.sv
rtl/pkg/crs_gf_pkg.sv
rtl/common/crs_reset_sync.sv
rtl/common/crs_gf_mul.sv
rtl/common/crs_gf_inv.sv
rtl/common/crs_syndrome.sv
rtl/ram/crs_ram_sp.sv
rtl/ram/crs_ram_tp.sv
rtl/rx/crs_rx_front.sv
rtl/rx/crs_erasure_pow.sv
rtl/rx/crs_erasure.sv
rtl/rx/crs_ers_queue.sv
rtl/rx/crs_bm.sv
rtl/rx/crs_key_equation.sv
rtl/rx/crs_chien_start.sv
rtl/rx/crs_chien_replay.sv
rtl/rx/crs_chien_lane.sv
rtl/rx/crs_chien_roots.sv
rtl/rx/crs_chien_compact.sv
rtl/rx/crs_chien_desc.sv
rtl/rx/crs_chien_forney.sv
rtl/rx/crs_delay_buffer.sv
rtl/rx/crs_soft_queue.sv
rtl/rx/crs_rx_out.sv
rtl/rx/crs_lrs_select.sv
rtl/rx/crs_chase_pow.sv
rtl/rx/crs_chase_eval.sv
rtl/rx/crs_chase_rows.sv
rtl/rx/crs_chase_store.sv
rtl/rx/crs_chase_pre.sv
rtl/rx/crs_chase_lane.sv
rtl/rx/crs_chase_lanes.sv
rtl/rx/crs_chase_forney.sv
rtl/rx/crs_chase_check.sv
rtl/rx/crs_chase_win.sv
rtl/rx/crs_chase.sv
rtl/rx/crs_hdr_check.sv
rtl/rx/crs_hdr_rank_lane.sv
rtl/rx/crs_hdr_rank.sv
rtl/rx/crs_hdr_perm.sv
rtl/rx/crs_hdr_ctx.sv
rtl/rx/crs_hdr_search.sv
rtl/rx/crs_hdr_result.sv
rtl/rx/crs_hdr_dec.sv
rtl/tx/crs_enc_frame.sv
rtl/tx/crs_enc_solve.sv
rtl/tx/crs_enc_insert.sv
rtl/tx/crs_encoder.sv
rtl/regs/crs_hbank.sv
rtl/regs/crs_regs.sv
rtl/top/crs_rsfec_top.sv
rtl/rx/crs_rx_marks.sv
rtl/rx/crs_rx_runs.sv
rtl/rx/crs_chien_errata_horner.sv
rtl/rx/crs_chien_errata.sv
