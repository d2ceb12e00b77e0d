rtl/common/jm_pkg.sv
rtl/common/jm_ram_pkg.sv
rtl/common/jm_ram_sp.sv
rtl/common/jm_ram_1r1w.sv
rtl/common/jm_fifo.sv
rtl/common/jm_reg_slice.sv
rtl/common/jm_rr_arb.sv
rtl/common/jm_rst_sync.sv
