+define+PT_NATIVE
+incdir+${PT_ROOT}/rtl/include
${PT_ROOT}/rtl/pkg/pt_cfg_pkg.sv
${PT_ROOT}/rtl/pkg/pt_pkg.sv
${PT_ROOT}/rtl/common/pt_fifo.sv
${PT_ROOT}/rtl/common/pt_rr_arb.sv
${PT_ROOT}/rtl/common/pt_prefix_or.sv
${PT_ROOT}/rtl/common/pt_rr_pick.sv
${PT_ROOT}/rtl/common/pt_plru_tree.sv
${PT_ROOT}/rtl/common/pt_plru_tree_reg.sv
${PT_ROOT}/rtl/common/pt_ram_1rw.sv
${PT_ROOT}/rtl/common/pt_reset_sync.sv
${PT_ROOT}/rtl/common/pt_err_merge.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb_check.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb_array.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb_purge.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb_miss.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb_wait.sv
${PT_ROOT}/rtl/l1tlb/pt_l1tlb.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_pkg.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_array.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_compare.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_mshr.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_rsp.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_answer.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_purge.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb_census.sv
${PT_ROOT}/rtl/l2tlb/pt_l2tlb.sv
${PT_ROOT}/rtl/walker/pt_walker_pkg.sv
${PT_ROOT}/rtl/walker/pt_pwc_bank.sv
${PT_ROOT}/rtl/walker/pt_pwc.sv
${PT_ROOT}/rtl/walker/pt_walker_check.sv
${PT_ROOT}/rtl/walker/pt_walker_step.sv
${PT_ROOT}/rtl/walker/pt_walk_skid.sv
${PT_ROOT}/rtl/walker/pt_walker.sv
${PT_ROOT}/rtl/axi/pt_axi.sv
${PT_ROOT}/rtl/sd/pt_sd_init.sv
${PT_ROOT}/rtl/sd/pt_sd_dist_cpl.sv
${PT_ROOT}/rtl/sd/pt_sd_dist_ctx.sv
${PT_ROOT}/rtl/sd/pt_sd_dist.sv
${PT_ROOT}/rtl/sd/pt_sd_agent.sv
${PT_ROOT}/rtl/xc/pt_xc_rx.sv
${PT_ROOT}/rtl/xc/pt_xc_tx.sv
${PT_ROOT}/rtl/xc/pt_xc_send.sv
${PT_ROOT}/rtl/xc/pt_xc_track.sv
${PT_ROOT}/rtl/xc/pt_xc_recv.sv
${PT_ROOT}/rtl/xc/pt_xc.sv
${PT_ROOT}/rtl/regs/pt_errlog.sv
${PT_ROOT}/rtl/regs/pt_event_sum.sv
${PT_ROOT}/rtl/regs/pt_counters.sv
${PT_ROOT}/rtl/regs/pt_regs.sv
${PT_ROOT}/rtl/top/pt_top.sv
