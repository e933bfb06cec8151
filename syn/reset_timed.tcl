# Time the reset from placement on

# The floorplan's SDC still holds the false path from i_rst_n, because the reset was
# unbuffered there. Placement gives it a buffer tree, so the false path is taken back here
# and the reset is timed with the input delays that the SDC gives it.
set ::env(CRL_RESET_TIMED) 1
unset_path_exceptions -from [get_ports i_rst_n]
