[options]
timeout 1200
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_xc_recv rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_rr_arb.sv rtl/common/pt_fifo.sv rtl/common/pt_ram_1rw.sv rtl/xc/pt_xc_recv.sv dv/formal/fv_xc_recv.sv
prep -top fv_xc_recv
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
rtl/xc/pt_xc_recv.sv rtl/xc/pt_xc_recv.sv
dv/formal/fv_xc_recv.sv dv/formal/fv_xc_recv.sv
