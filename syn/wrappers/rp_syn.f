+incdir+../../rtl
rp_spad_syn.sv
rp_dma_syn.sv
rp_dma_port_syn.sv
rp_lane_syn.sv
rp_lane_ctrl_syn.sv
rp_ew_syn.sv
rp_twf_syn.sv
rp_ntt_syn.sv
rp_cmd_syn.sv
rp_csr_syn.sv
rp_scale_syn.sv
rp_bconv_syn.sv
rp_auto_syn.sv
rp_prng_syn.sv
rp_lane_slice_syn.sv
rp_bconv_col_syn.sv
rp_prng_core_syn.sv
rp_lane_one_syn.sv
rp_bconv_ctrl_syn.sv
rp_prng_sampler_syn.sv
rp_prng_seq_syn.sv
rp_prng_writer_syn.sv
rp_prng_one_syn.sv
rp_bconv_result_syn.sv
rp_link_syn.sv
