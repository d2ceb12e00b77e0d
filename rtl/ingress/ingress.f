rtl/ingress/jm_ingress.sv
