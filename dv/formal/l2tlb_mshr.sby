[options]
timeout 2400
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_l2tlb_mshr rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/l2tlb/pt_l2tlb_pkg.sv rtl/common/pt_rr_arb.sv rtl/l2tlb/pt_l2tlb_mshr.sv dv/formal/fv_l2tlb_mshr.sv
prep -top fv_l2tlb_mshr
flatten
memory_map
opt -full
opt_dff -sat
opt_clean

[files]
rtl/include/pt_assert.svh     rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv         rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv             rtl/pkg/pt_pkg.sv
rtl/l2tlb/pt_l2tlb_pkg.sv     rtl/l2tlb/pt_l2tlb_pkg.sv
rtl/common/pt_rr_arb.sv       rtl/common/pt_rr_arb.sv
rtl/l2tlb/pt_l2tlb_mshr.sv    rtl/l2tlb/pt_l2tlb_mshr.sv
dv/formal/fv_l2tlb_mshr.sv    dv/formal/fv_l2tlb_mshr.sv
