+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_gcl_pkg.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_gcl_precompute.sv
../../../rtl/mts_gcl_store.sv
../gcl_store/tb_gcl_store.sv
tb_gcl_store_busy_flip.sv
