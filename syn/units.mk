# units that crs_rsfec_top instantiates, synthesized one by one for the block
BLOCK_UNITS = crs_regs crs_rx_front crs_syndrome crs_ers_queue crs_erasure crs_bm crs_key_equation \
  crs_chien_forney crs_delay_buffer \
  crs_soft_queue crs_lrs_select crs_chase crs_hdr_dec crs_rx_out crs_encoder

# modules repeated inside a unit, mapped once and linked into every instance
LEAVES_crs_chase = crs_chase_lane
LEAVES_crs_hdr_dec = crs_hdr_ctx
LEAF_UNITS = $(LEAVES_crs_chase) $(LEAVES_crs_hdr_dec)
