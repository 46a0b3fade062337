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
../../../rtl/mts_gate_divider.sv
../../../rtl/mts_gate_adder.sv
../../../rtl/mts_gate_engine.sv
../../../rtl/mts_gate_ctrl.sv
../../bind/mts_gate_ctrl_sva.sv
../gate_ctrl/tb_gate_ctrl.sv
tb_gate_ctrl_late_arm_increment.sv
