+incdir+dv/model
dv/model/glj_model_pkg.sv
