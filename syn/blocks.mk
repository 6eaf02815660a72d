# Blocks that a unit's synthesis links as timing models of their own runs
GB_BLOCKS_gb_twid = gb_modmul
GB_BLOCKS_gb_auto = gb_auto_obuf gb_auto_lanes
GB_BLOCKS_gb_xpose = gb_xpose_slice
GB_BLOCKS_gb_ntt = gb_ntt_bfly gb_xpose gb_twid
GB_BLOCKS_gb_bconv = gb_bconv_mac_group gb_bconv_reduce_group gb_modmul
GB_BLOCKS_gb_kmac_group = gb_modmul
GB_BLOCKS_gb_kmac = gb_kmac_group
GB_BLOCKS_gb_mdown_group = gb_modmul
GB_BLOCKS_gb_mdown = gb_mdown_group gb_modmul
GB_BLOCKS_gb_kexp = gb_kexp_lane
GB_BLOCKS_gb_spad = gb_spad_bank_group gb_spad_slice
# gb_top takes the scratchpad's own logic flat and links its blocks, because OpenSTA
# cannot time or model gb_spad alone: it seeds one tag per constrained port bit and
# sweeps every endpoint per input bit, and gb_spad has 239,878 port bits.
GB_BLOCKS_gb_top = gb_cmd gb_param gb_seq gb_dma gb_auto gb_ntt gb_bconv gb_kmac gb_mdown \
                   gb_kexp gb_spad_bank_group gb_spad_slice

# Units whose model depends on the scratchpad depth
GB_ROWS_UNITS = gb_cmd gb_seq gb_top gb_spad gb_spad_bank_group

# Model files of block 2 at depth 3 in folder 1, without extension
gb_model = $(1)/$(2)$(if $(filter $(2),$(GB_ROWS_UNITS)),.$(3))
