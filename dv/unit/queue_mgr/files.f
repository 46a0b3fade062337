+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_ecc_ram_sp.sv
../../../rtl/mts_queue_mgr.sv
tb_queue_mgr.sv
../../bind/mts_queue_mgr_sva.sv
