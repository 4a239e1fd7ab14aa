rp_pkg.sv
rp_cmd_pkg.sv
rp_cmd_step_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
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
