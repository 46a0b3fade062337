../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_tmr_vote.sv
../../../rtl/mts_tmr_copy.sv
../../../rtl/mts_tmr_reg.sv
../../../rtl/mts_egress_countdown.sv
../../../rtl/mts_egress_projection.sv
../../../rtl/mts_egress_select.sv
../egress_fit/egress_fit_env.sv
../egress_fit/tb_egress_fit.sv
tb_egress_fit_held_release.sv
../../bind/mts_egress_select_sva.sv
