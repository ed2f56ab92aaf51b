[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G DEPTH=3 --top fv_fifo rtl/common/pt_fifo.sv dv/formal/fv_fifo.sv
depth4: read_slang -DFORMAL -DPT_NO_ASSERT -I rtl/include -G DEPTH=4 --top fv_fifo rtl/common/pt_fifo.sv dv/formal/fv_fifo.sv
prep -top fv_fifo

[files]
rtl/include/pt_assert.svh rtl/include/pt_assert.svh
rtl/common/pt_fifo.sv     rtl/common/pt_fifo.sv
dv/formal/fv_fifo.sv dv/formal/fv_fifo.sv
