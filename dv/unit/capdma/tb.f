-f rtl/common/common.f
-f rtl/capdma/capdma.f
dv/unit/capdma/tb_capdma.sv
