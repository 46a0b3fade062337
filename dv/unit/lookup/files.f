+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_lookup_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_ecc_ram_sp.sv
../../../rtl/mts_lookup.sv
tb_lookup.sv
../../bind/mts_lookup_sva.sv
