dv/model/dkd_model_pkg.sv
dv/model/dkd_model_run.sv
