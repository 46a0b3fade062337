../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_egress_countdown.sv
../../../rtl/mts_egress_projection.sv
../../../rtl/mts_egress_select.sv
../../../rtl/mts_egress_reader.sv
../../../rtl/mts_egress_share.sv
../../../rtl/mts_egress.sv
../egress_streams/tb_egress_streams.sv
tb_egress_streams_change_back.sv
../../bind/mts_egress_select_sva.sv
