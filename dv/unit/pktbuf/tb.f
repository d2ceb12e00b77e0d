-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/pktbuf/pktbuf.f
dv/unit/pktbuf/tb_pktbuf.sv
