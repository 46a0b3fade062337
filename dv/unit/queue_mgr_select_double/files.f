+incdir+../../../rtl
-F ../../macros/macros.f
../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_hsiao_enc.sv
../../../rtl/mts_hsiao_dec.sv
../../../rtl/mts_ram_pkg.sv
../../../rtl/mts_ram_sp.sv
../../../rtl/mts_ecc_codec.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_ecc_ram_sp.sv
../../../rtl/mts_queue_heads.sv
../../../rtl/mts_queue_mgr.sv
../../../rtl/mts_egress_countdown.sv
../../../rtl/mts_egress_projection.sv
../../../rtl/mts_egress_select.sv
tb_queue_mgr_select_double.sv
../../bind/mts_queue_mgr_sva.sv
