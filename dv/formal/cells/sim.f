-f rtl/common/common.f
rtl/ingress/jm_cell_pool.sv
dv/formal/cells/jm_cells_shadow.sv
dv/formal/cells/jm_cells_sva.sv
dv/formal/cells/tb_cells_sva.sv
