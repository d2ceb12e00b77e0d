rtl/ingress/jm_cell_pool.sv
rtl/ingress/jm_id_pool.sv
rtl/ingress/jm_ingress_owned.sv
rtl/ingress/jm_ingress_port.sv
rtl/ingress/jm_ingress.sv
