-F ../../macros/macros.f
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ram_1r1w.sv
tb_ram.sv
