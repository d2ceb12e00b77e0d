rtl/tcam/jm_tcam.sv
