isz_pkg.sv
isz_rue_pkg.sv
isz_rue_recip_rom.sv
isz_rue_div.sv
isz_rue.sv
