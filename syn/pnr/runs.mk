# LAYOUT RUNS
# name:top:MAX_WIDTH:MAX_DISP:LANES:SPK_ROWS, each under 40,000 cells except
# the whole speckle filter (asg_spk_1024_s4). Units that exceed that at the
# layout build (256, 64, 16, 16) go as their parts or at reduced sizes.
PNR_RUNS = \
  asg_wr:asg_wr:256:64:16:16 \
  asg_regs:asg_regs:256:64:16:16 \
  asg_post:asg_post:256:64:16:16 \
  asg_spk_rows_s8:asg_spk_rows:256:64:16:8 \
  asg_spk_label:asg_spk_label:256:64:16:16 \
  asg_spk_walk:asg_spk_walk:256:64:16:16 \
  asg_rcache:asg_rcache:256:64:16:16 \
  asg_sgm_256_32_4:asg_sgm:256:32:4:16 \
  asg_census_32_64_16:asg_census:32:64:16:16 \
  asg_cost_256_8_2:asg_cost:256:8:2:16 \
  asg_cost_window_256_32_8:asg_cost_window:256:32:8:16 \
  asg_cost_sum:asg_cost_sum:256:64:16:16 \
  asg_warp:asg_warp:256:64:16:16 \
  asg_select:asg_select:256:64:16:16 \
  asg_rd:asg_rd:256:64:16:16 \
  asg_pwr:asg_pwr:256:64:16:16 \
  asg_cost_lines:asg_cost_lines:256:64:16:16 \
  asg_spk_1024_s4:asg_spk:1024:64:16:4

# Runs whose first proof step goes module by module, because the whole unit had
# no answer in 30 minutes and its modules each prove in minutes.
PNR_BY_PARTS = asg_select
