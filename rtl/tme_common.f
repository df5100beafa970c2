// Sources of both builds, paths from the repository root
rtl/tme_pkg.sv
rtl/common/tme_ram_pkg.sv
rtl/common/tme_ram_sp.sv
rtl/common/tme_ram_1r1w.sv
rtl/common/tme_fifo.sv
rtl/common/tme_skid.sv
rtl/common/tme_fork.sv
rtl/common/tme_join.sv
rtl/tme_rd.sv
rtl/tme_win_fetch.sv
rtl/tme_win_ring.sv
rtl/tme_win_src.sv
rtl/tme_win_strips.sv
rtl/tme_win_read.sv
rtl/tme_win_lane.sv
rtl/tme_win.sv
rtl/tme_hv_pkg.sv
rtl/tme_hv_addr.sv
rtl/tme_hv_array.sv
rtl/tme_hv_cmd.sv
rtl/tme_hv_hring.sv
rtl/tme_hv_intake.sv
rtl/tme_hv_src.sv
rtl/tme_hv_vring.sv
rtl/tme_hv.sv
rtl/tme_sad_pus.sv
rtl/tme_sad.sv
rtl/tme_seq_walk.sv
rtl/tme_seq_move.sv
rtl/tme_seq.sv
rtl/tme_mvp_track.sv
rtl/tme_mvp.sv
rtl/tme_fme_pkg.sv
rtl/tme_fme_interp.sv
rtl/tme_fme_satd.sv
rtl/tme_fme_patch_ram.sv
rtl/tme_fme_patches.sv
rtl/tme_fme_slot.sv
rtl/tme_fme_load.sv
rtl/tme_fme_track.sv
rtl/tme_fme_final.sv
rtl/tme_fme_table.sv
rtl/tme_fme_issue.sv
rtl/tme_fme_result.sv
rtl/tme_fme.sv
rtl/tme_bi_block.sv
rtl/tme_bi.sv
rtl/tme_regs_check.sv
rtl/tme_regs_queue.sv
rtl/tme_regs_stats.sv
rtl/tme_regs_job.sv
rtl/tme_regs_tables.sv
rtl/tme_regs_int.sv
rtl/tme_regs.sv
rtl/tme_out_rec.sv
rtl/tme_out_field.sv
rtl/tme_out.sv
rtl/tme_top.sv
