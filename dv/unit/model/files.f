dv/model/dkd_asm_pkg.sv
dv/model/dkd_model_pkg.sv
dv/model/dkd_model_selftest.sv
dv/unit/model/tb_model.sv
