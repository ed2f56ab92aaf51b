[tasks]
n2
n3

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G N=2 --top fv_err_merge rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/common/pt_err_merge.sv dv/formal/fv_err_merge.sv
n3: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G N=3 --top fv_err_merge rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/common/pt_err_merge.sv dv/formal/fv_err_merge.sv
prep -top fv_err_merge

[files]
rtl/include/pt_assert.svh   rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv       rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv           rtl/pkg/pt_pkg.sv
rtl/common/pt_rr_arb.sv     rtl/common/pt_rr_arb.sv
rtl/common/pt_err_merge.sv  rtl/common/pt_err_merge.sv
dv/formal/fv_err_merge.sv   dv/formal/fv_err_merge.sv
