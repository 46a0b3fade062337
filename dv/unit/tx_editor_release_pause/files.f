../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_tx_editor_pkg.sv
../../../rtl/mts_tx_editor.sv
../../../rtl/mts_tx_editor_reader.sv
../../../rtl/mts_gmii_tx.sv
../../../rtl/mts_xgmii_tx.sv
../tx_editor/tb_tx_editor_env.sv
../tx_editor/tb_tx_editor.sv
tb_tx_editor_release_pause.sv
