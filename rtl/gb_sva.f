rtl/sva/gb_chk_pkg.sv
rtl/sva/gb_axi_chk.sv
rtl/sva/gb_axil_chk.sv
rtl/sva/gb_bconv_chk.sv
rtl/sva/gb_cmd_chk.sv
rtl/sva/gb_dma_chk.sv
rtl/sva/gb_fifo_chk.sv
rtl/sva/gb_handshake_chk.sv
rtl/sva/gb_limb_chk.sv
rtl/sva/gb_kexp_chk.sv
rtl/sva/gb_kmac_chk.sv
rtl/sva/gb_mdown_chk.sv
rtl/sva/gb_modmul_chk.sv
rtl/sva/gb_ntt_chk.sv
rtl/sva/gb_param_chk.sv
rtl/sva/gb_perf_chk.sv
rtl/sva/gb_quarter_chk.sv
rtl/sva/gb_seq_chk.sv
rtl/sva/gb_spad_chk.sv
rtl/sva/gb_cov_cmd.sv
rtl/sva/gb_cov_launch.sv
rtl/sva/gb_cov_param.sv
rtl/sva/gb_cov_seq.sv
rtl/sva/gb_cov_spad.sv
