rtl/window/jm_window.sv
