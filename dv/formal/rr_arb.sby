[tasks]
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G N=3 --top fv_rr_arb rtl/common/pt_rr_arb.sv dv/formal/fv_rr_arb.sv
n4: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G N=4 --top fv_rr_arb rtl/common/pt_rr_arb.sv dv/formal/fv_rr_arb.sv
n5: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G N=5 --top fv_rr_arb rtl/common/pt_rr_arb.sv dv/formal/fv_rr_arb.sv
prep -top fv_rr_arb

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/common/pt_rr_arb.sv   rtl/common/pt_rr_arb.sv
dv/formal/fv_rr_arb.sv    dv/formal/fv_rr_arb.sv
