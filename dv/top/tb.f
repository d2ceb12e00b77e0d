-f rtl/jm_top.f
+incdir+dv/model
+incdir+dv/top
dv/model/jm_model_pkg.sv
dv/top/jm_tb_if.sv
dv/top/jm_tb_pkg.sv
dv/top/jm_tb_search_probe.sv
dv/top/jm_tb_bank_probe.sv
dv/top/tb_top.sv
-f dv/formal/top/top.f
