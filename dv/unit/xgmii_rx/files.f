../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_xgmii_rx.sv
../../../rtl/mts_rx_queue.sv
tb_xgmii_rx.sv
