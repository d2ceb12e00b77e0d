rtl/capdma/jm_capdma_pkg.sv
rtl/capdma/jm_capdma_copy.sv
rtl/capdma/jm_capdma_host.sv
rtl/capdma/jm_capdma.sv
