[options]
timeout 1200
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_sd_dist rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/common/pt_fifo.sv rtl/common/pt_ram_1rw.sv rtl/sd/pt_sd_dist_ctx.sv rtl/sd/pt_sd_dist_cpl.sv rtl/sd/pt_sd_dist.sv dv/formal/fv_sd_dist.sv
prep -top fv_sd_dist
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv rtl/pkg/pt_pkg.sv
rtl/common/pt_rr_arb.sv rtl/common/pt_rr_arb.sv
rtl/common/pt_fifo.sv rtl/common/pt_fifo.sv
rtl/common/pt_ram_1rw.sv rtl/common/pt_ram_1rw.sv
rtl/sd/pt_sd_dist_ctx.sv rtl/sd/pt_sd_dist_ctx.sv
rtl/sd/pt_sd_dist_cpl.sv rtl/sd/pt_sd_dist_cpl.sv
rtl/sd/pt_sd_dist.sv rtl/sd/pt_sd_dist.sv
dv/formal/fv_sd_dist.sv dv/formal/fv_sd_dist.sv
