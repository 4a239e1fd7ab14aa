+incdir+.
rp_pkg.sv
rp_ecc_pkg.sv
rp_dma_pkg.sv
rp_cmd_pkg.sv
rp_cmd_step_pkg.sv
rp_ntt_pkg.sv
rp_bconv_pkg.sv
rp_bconv_ctl_pkg.sv
rp_scale_pkg.sv
rp_ram_pkg.sv
rp_ram_sp.sv
rp_ram_1r1w.sv
rp_fifo.sv
rp_ecc_enc.sv
rp_ecc_dec.sv
rp_spad_arb.sv
rp_spad_bank.sv
rp_spad.sv
rp_dma_split.sv
rp_dma_xor.sv
rp_dma_rowbuf.sv
rp_dma_load.sv
rp_dma_store.sv
rp_dma_client.sv
rp_dma_read_issue.sv
rp_dma_write_issue.sv
rp_dma_port.sv
rp_key_walk.sv
rp_dma_stream.sv
rp_dma.sv
rp_lane_csa.sv
rp_lane_add.sv
rp_lane_add3.sv
rp_lane_mul16.sv
rp_mont.sv
rp_lane_slice.sv
rp_lane.sv
rp_lane_ctrl.sv
rp_uop_table.sv
rp_spad_req_reg.sv
rp_ew.sv
rp_bconv_mul.sv
rp_bconv_padd.sv
rp_bconv_redc.sv
rp_bconv_red.sv
rp_bconv_col.sv
rp_bconv_ip_read.sv
rp_bconv_result.sv
rp_bconv_term.sv
rp_bconv_front.sv
rp_bconv_ctrl.sv
rp_bconv.sv
rp_auto_ctl.sv
rp_auto_net.sv
rp_auto.sv
rp_twf_mul.sv
rp_twf_const.sv
rp_twf_spread.sv
rp_twf_walk.sv
rp_twf_ring.sv
rp_twf_seed.sv
rp_twf.sv
rp_ntt_perm.sv
rp_ntt_buf.sv
rp_ntt_core.sv
rp_ntt_move.sv
rp_ntt_sched.sv
rp_ntt.sv
rp_cmd_fifo.sv
rp_cmd_inc.sv
rp_cmd_fetch.sv
rp_cmd_handles.sv
rp_cmd_check.sv
rp_cmd_geom.sv
rp_cmd_compose.sv
rp_cmd_decode.sv
rp_cmd_sb.sv
rp_cmd_ctx.sv
rp_cmd_walk.sv
rp_cmd_walkers.sv
rp_cmd_program.sv
rp_cmd_ksw_setup.sv
rp_cmd_ksw_uop.sv
rp_cmd_ksw_loop.sv
rp_cmd_ksw_klss.sv
rp_cmd_ksw.sv
rp_cmd_expand.sv
rp_cmd_queue.sv
rp_cmd_queues.sv
rp_cmd_retire.sv
rp_cmd_link.sv
rp_cmd.sv
rp_csr_count.sv
rp_csr_perf.sv
rp_csr_link.sv
rp_csr_regs.sv
rp_csr_part.sv
rp_csr_table_read.sv
rp_csr_basis.sv
rp_csr.sv
rp_scale_store.sv
rp_scale.sv
rp_prng_round.sv
rp_prng_core.sv
rp_prng_sampler.sv
rp_prng_writer.sv
rp_prng_seq.sv
rp_prng.sv
rp_link_ready.sv
rp_link_ctx.sv
rp_link_rx.sv
rp_link_tx.sv
rp_link.sv
rp_top.sv
