+incdir+dv/model
dv/model/afl_model_pkg.sv
