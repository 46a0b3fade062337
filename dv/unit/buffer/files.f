+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_buffer.sv
tb_buffer.sv
