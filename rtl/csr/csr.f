rtl/csr/jm_csr_time.sv
rtl/csr/jm_csr_counters.sv
rtl/csr/jm_csr_ring.sv
rtl/csr/jm_csr_bus.sv
rtl/csr/jm_csr_command.sv
rtl/csr/jm_csr_programs.sv
rtl/csr/jm_csr_swap.sv
rtl/csr/jm_csr_registers.sv
rtl/csr/jm_csr.sv
