+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ram_1r1w.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_ecc_ram_sp.sv
../../../rtl/mts_ecc_ram_1r1w.sv
tb_ecc_ram.sv
