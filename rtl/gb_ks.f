+incdir+rtl/include
rtl/common/gb_fifo.v
rtl/common/gb_modmul.v
rtl/common/gb_ram_1r1w.v
rtl/common/gb_ram_sp.v
rtl/units/gb_bconv.v
rtl/units/gb_bconv_const.v
rtl/units/gb_bconv_mac.v
rtl/units/gb_bconv_mac_group.v
rtl/units/gb_bconv_out.v
rtl/units/gb_bconv_reduce.v
rtl/units/gb_bconv_reduce_group.v
rtl/units/gb_cmd.v
rtl/units/gb_cmd_queue.v
rtl/units/gb_cmd_stat.v
rtl/units/gb_crc32.v
rtl/units/gb_dma.v
rtl/units/gb_dma_bgen.v
rtl/units/gb_dma_ct.v
rtl/units/gb_dma_key.v
rtl/units/gb_dma_rd.v
rtl/units/gb_dma_rr.v
rtl/units/gb_dma_spw.v
rtl/units/gb_dma_wr.v
rtl/units/gb_keccak_perm.v
rtl/units/gb_keccak_round.v
rtl/units/gb_kexp.v
rtl/units/gb_kexp_lane.v
rtl/units/gb_kexp_rr.v
rtl/units/gb_kexp_sampler.v
rtl/units/gb_kmac.v
rtl/units/gb_kmac_group.v
rtl/units/gb_mdown.v
rtl/units/gb_mdown_group.v
rtl/units/gb_ntt.v
rtl/units/gb_ntt_bfly.v
rtl/units/gb_ntt_ctx.v
rtl/units/gb_ntt_exp.v
rtl/units/gb_ntt_lead.v
rtl/units/gb_ntt_sched.v
rtl/units/gb_param.v
rtl/units/gb_param_check.v
rtl/units/gb_param_ctrl.v
rtl/units/gb_param_load.v
rtl/units/gb_param_store.v
rtl/units/gb_seq.v
rtl/units/gb_seq_auto_gen.v
rtl/units/gb_seq_bconv_gen.v
rtl/units/gb_seq_board.v
rtl/units/gb_seq_const.v
rtl/units/gb_seq_ctx.v
rtl/units/gb_seq_dma_gen.v
rtl/units/gb_seq_kexp_gen.v
rtl/units/gb_seq_kmac_gen.v
rtl/units/gb_seq_launch.v
rtl/units/gb_seq_mdown_gen.v
rtl/units/gb_seq_ntt_gen.v
rtl/units/gb_seq_overlap.v
rtl/units/gb_seq_pass.v
rtl/units/gb_seq_pick.v
rtl/units/gb_seq_walk.v
rtl/units/gb_spad.v
rtl/units/gb_spad_arb.v
rtl/units/gb_spad_bank_group.v
rtl/units/gb_spad_group.v
rtl/units/gb_spad_row.v
rtl/units/gb_spad_slice.v
rtl/units/gb_twid.v
rtl/units/gb_twid_pow.v
rtl/units/gb_xpose.v
rtl/units/gb_xpose_slice.v
rtl/gb_top.v
