-f rtl/common/common.f
-f rtl/csr/csr.f
dv/unit/csr/tb_csr.sv
