${PT_ROOT}/dv/unit/sd/tb_sd.sv
