+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ram_1r1w.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_ecc_ram_sp.sv
../../../rtl/mts_ecc_ram_1r1w.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_cell_count_ram.sv
../../../rtl/mts_cell_flush.sv
../../../rtl/mts_cell_pool.sv
../../../rtl/mts_cell_release.sv
../../../rtl/mts_cell_mgr.sv
tb_cell_mgr.sv
../../bind/mts_cell_mgr_sva.sv
