+incdir+dv/model
dv/model/alk_model_pkg.sv
dv/model/tb_model.sv
