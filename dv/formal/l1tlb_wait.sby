[tasks]
release
bound

[options]
timeout 1200
release: mode prove
bound: mode bmc
bound: depth 13

[engines]
release: abc pdr
bound: abc bmc3

[script]
release: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_l1tlb_wait rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/l1tlb/pt_l1tlb_wait.sv dv/formal/fv_l1tlb_wait.sv
bound: read_slang -DCHECK_BOUND -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_l1tlb_wait rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/l1tlb/pt_l1tlb_wait.sv dv/formal/fv_l1tlb_wait.sv
prep -top fv_l1tlb_wait
flatten
memory_map
opt -full
opt_clean

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv rtl/pkg/pt_pkg.sv
rtl/common/pt_rr_arb.sv rtl/common/pt_rr_arb.sv
rtl/l1tlb/pt_l1tlb_wait.sv rtl/l1tlb/pt_l1tlb_wait.sv
dv/formal/fv_l1tlb_wait.sv dv/formal/fv_l1tlb_wait.sv
