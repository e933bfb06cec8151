// RAM tiles of the macro mapping, read by synthesis after a build's list
-DCRL_USE_MACROS
crl_ram_tile_1p.sv
crl_ram_tile_1r1w.sv
