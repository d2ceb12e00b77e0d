# =============================================================================
# jm_block.sdc : reset exception of the block before placement
# =============================================================================

# The synchronized reset reaches every register of the block and is not
# buffered before placement, so it is taken as an ideal network here and
# its paths are listed apart. Layout buffers it and times it in each unit
# from the unit's rst_n port with jm_top.sdc.
set_false_path -from [get_cells u_rst_sync.*]
