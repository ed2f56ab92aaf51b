[tasks]
order
apply
hold

[options]
timeout 1200
mode bmc
order: depth 10
apply: depth 10
hold: depth 12

[engines]
abc bmc3

[script]
order: read_slang -DCHECK_ORDER -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_sd_agent rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/sd/pt_sd_agent.sv dv/formal/fv_sd_agent.sv
apply: read_slang -DCHECK_APPLY -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_sd_agent rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/sd/pt_sd_agent.sv dv/formal/fv_sd_agent.sv
hold: read_slang -DCHECK_HOLD -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_sd_agent rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/sd/pt_sd_agent.sv dv/formal/fv_sd_agent.sv
prep -top fv_sd_agent
flatten
memory_map
opt -full
opt_clean

[files]
rtl/include/pt_assert.svh   rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv       rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv           rtl/pkg/pt_pkg.sv
rtl/sd/pt_sd_agent.sv       rtl/sd/pt_sd_agent.sv
dv/formal/fv_sd_agent.sv    dv/formal/fv_sd_agent.sv
