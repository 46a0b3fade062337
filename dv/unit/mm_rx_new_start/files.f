../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_rx_queue.sv
../../../rtl/mts_gmii_rx.sv
../../../rtl/mts_xgmii_rx.sv
../../../rtl/mts_mm_rx.sv
../mm_rx_gap/mm_rx_line.sv
tb_mm_rx_new_start.sv
