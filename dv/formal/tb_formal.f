+incdir+${PT_ROOT}/rtl/include
${PT_ROOT}/dv/formal/fv_fifo.sv
${PT_ROOT}/dv/formal/fv_rr_arb.sv
${PT_ROOT}/dv/formal/fv_err_merge.sv
${PT_ROOT}/dv/formal/fv_l2tlb_mshr.sv
${PT_ROOT}/dv/formal/fv_l1tlb_miss.sv
${PT_ROOT}/dv/formal/fv_sd_agent.sv
${PT_ROOT}/dv/formal/fv_sd_dist.sv
${PT_ROOT}/dv/formal/fv_l1tlb_wait.sv
${PT_ROOT}/dv/formal/fv_xc_track.sv
${PT_ROOT}/dv/formal/fv_xc_recv.sv
${PT_ROOT}/dv/formal/tb_formal.sv
