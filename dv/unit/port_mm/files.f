+incdir+../../../rtl
-F ../../macros/macros.f
-F ../../../rtl/mts_switch_core.f
tb_port_mm_pkg.sv
tb_port_mm_probe.sv
tb_port_mm_env.sv
tb_port_mm.sv
