../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_gmii_tx.sv
../../../rtl/mts_xgmii_tx.sv
../../../rtl/mts_mm_tx.sv
../mm_tx/tb_mm_tx_env.sv
../mm_tx/tb_mm_tx.sv
tb_mm_tx_mpacket_wait.sv
