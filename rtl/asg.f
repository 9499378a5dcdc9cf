rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
rtl/asg_ram_array.v
rtl/asg_ram_flops.v
rtl/asg_ram_macro_1p_cell.v
rtl/asg_ram_macro_2p_cell.v
rtl/asg_ram_macro_1p.v
rtl/asg_ram_macro_2p.v
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
rtl/asg_ram_2p.v
rtl/asg_clock_gate.v
rtl/asg_pwr.v
rtl/asg_regs_queue.v
rtl/asg_regs_count.v
rtl/asg_regs_check.v
rtl/asg_regs_job.v
rtl/asg_regs_pass.v
rtl/asg_regs.v
rtl/asg_sgm_pick.v
rtl/asg_sgm_min.v
rtl/asg_sgm_lr.v
rtl/asg_sgm_p2.v
rtl/asg_sgm_hpath.v
rtl/asg_sgm_rpath.v
rtl/asg_sgm.v
rtl/asg_rcache_data.v
rtl/asg_rcache_stream.v
rtl/asg_rcache_tap.v
rtl/asg_rcache_tag.v
rtl/asg_rcache_fill.v
rtl/asg_rcache_quad.v
rtl/asg_rcache.v
rtl/asg_census_lines.v
rtl/asg_census_window.v
rtl/asg_census.v
rtl/asg_fifo.v
rtl/asg_cost_lines.v
rtl/asg_cost_window.v
rtl/asg_cost_sum.v
rtl/asg_cost.v
rtl/asg_warp_interp.v
rtl/asg_warp.v
rtl/asg_rd_split.v
rtl/asg_rd_align.v
rtl/asg_rd.v
rtl/asg_wr_pack.v
rtl/asg_wr.v
rtl/asg_select_min.v
rtl/asg_select_div.v
rtl/asg_select_wta.v
rtl/asg_select_right.v
rtl/asg_select.v
rtl/asg_post_median.v
rtl/asg_post.v
rtl/asg_spk_label_look.v
rtl/asg_spk_label_exec.v
rtl/asg_spk_label_fix.v
rtl/asg_spk_label_out.v
rtl/asg_spk_label_pool.v
rtl/asg_spk_label.v
rtl/asg_spk_walk.v
rtl/asg_spk_rows.v
rtl/asg_spk.v
rtl/asg_top.v
