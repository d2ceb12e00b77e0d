rtl/capdma/jm_capdma.sv
