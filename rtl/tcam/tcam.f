rtl/tcam/jm_tcam_port.sv
rtl/tcam/jm_tcam.sv
