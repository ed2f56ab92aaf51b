[options]
timeout 1200
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include --top fv_xc_track rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_pkg.sv rtl/common/pt_fifo.sv rtl/xc/pt_xc_track.sv dv/formal/fv_xc_track.sv
prep -top fv_xc_track
flatten
memory_map
opt -full
opt_clean

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/pkg/pt_cfg_pkg.sv rtl/pkg/pt_cfg_pkg.sv
rtl/pkg/pt_pkg.sv rtl/pkg/pt_pkg.sv
rtl/common/pt_fifo.sv rtl/common/pt_fifo.sv
rtl/xc/pt_xc_track.sv rtl/xc/pt_xc_track.sv
dv/formal/fv_xc_track.sv dv/formal/fv_xc_track.sv
