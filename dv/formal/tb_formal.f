+incdir+${PT_ROOT}/rtl/include
${PT_ROOT}/dv/formal/fv_fifo.sv
${PT_ROOT}/dv/formal/fv_rr_arb.sv
${PT_ROOT}/dv/formal/fv_err_merge.sv
${PT_ROOT}/dv/formal/tb_formal.sv
