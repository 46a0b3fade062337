-F ../../rtl/mts_switch_bus.f
../../rtl/mts_switch_payload.sv
-F ../macros/macros.f
+incdir+.
mts_tb_upset_sites.sv
mts_tb_flush_probe.sv
mts_tb_ram_probe.sv
mts_tb_known.sv
../bind/mts_gate_ctrl_sva.sv
mts_tb_if.sv
mts_tb_pkg.sv
tb_top.sv
mts_tb_cover.sv
