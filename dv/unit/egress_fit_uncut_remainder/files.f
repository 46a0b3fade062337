../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_egress_countdown.sv
../../../rtl/mts_egress_projection.sv
../../../rtl/mts_egress_select.sv
tb_egress_fit_uncut_remainder.sv
../../bind/mts_egress_select_sva.sv
