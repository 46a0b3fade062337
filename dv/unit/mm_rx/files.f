../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_mm_rx.sv
tb_mm_rx.sv
