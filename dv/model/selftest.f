rtl/common/jm_pkg.sv
+incdir+dv/model
dv/model/jm_model_pkg.sv
dv/model/tb_model.sv
