[options]
timeout 2400
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_l1tlb_miss rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/l1tlb/pt_l1tlb_miss.sv dv/formal/fv_l1tlb_miss.sv
prep -top fv_l1tlb_miss
flatten
memory_map
opt -full
opt_clean

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv rtl/pkg/pt_pkg.sv
rtl/common/pt_rr_arb.sv rtl/common/pt_rr_arb.sv
rtl/l1tlb/pt_l1tlb_miss.sv rtl/l1tlb/pt_l1tlb_miss.sv
dv/formal/fv_l1tlb_miss.sv dv/formal/fv_l1tlb_miss.sv
