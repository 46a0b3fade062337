+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_csr_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_1r1w.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_ecc_ram_1r1w.sv
../../../rtl/mts_frer_pkg.sv
../../../rtl/mts_frer.sv
../../../rtl/mts_frer_recovery.sv
tb_frer.sv
../../bind/mts_frer_sva.sv
