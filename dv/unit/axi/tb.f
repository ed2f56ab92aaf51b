${PT_ROOT}/dv/unit/axi/tb_axi.sv
