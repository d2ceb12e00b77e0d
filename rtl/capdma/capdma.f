rtl/capdma/jm_capdma_pkg.sv
rtl/capdma/jm_capdma_source.sv
rtl/capdma/jm_capdma_admit.sv
rtl/capdma/jm_capdma_stats.sv
rtl/capdma/jm_capdma_release.sv
rtl/capdma/jm_capdma_blocks.sv
rtl/capdma/jm_capdma_copy.sv
rtl/capdma/jm_capdma_desc.sv
rtl/capdma/jm_capdma_host.sv
rtl/capdma/jm_capdma.sv
