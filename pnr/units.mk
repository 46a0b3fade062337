# Payload variant parameters and equivalence settings of the laid-out units
#
# Only the units whose parameters differ between the variants are listed.
# The values are the payload sizes of mts_pkg: four ports, four buffer lanes,
# 4,096 buffer words, cells of four words, 64 descriptors per queue and the
# XGMII byte time.

PNR_PAYLOAD_UNITS := mts_buffer.payload mts_cell_mgr.payload mts_queue_mgr.payload \
  mts_egress.payload mts_ingress_port.payload mts_port.payload mts_ptp_clock.payload \
  mts_lookup.payload mts_admission.payload mts_csr.payload mts_gcl_store.payload \
  mts_gate_divider.payload

PNR_PARAMETERS.mts_buffer.payload := NUM_PORTS=4 BUF_LANES=4 BUF_DEPTH=4096 CELL_WORDS=4
PNR_PARAMETERS.mts_cell_mgr.payload := NUM_PORTS=4 BUF_LANES=4 CELL_WORDS=4
PNR_PARAMETERS.mts_queue_mgr.payload := NUM_PORTS=4 QUEUE_DEPTH=64
PNR_PARAMETERS.mts_egress.payload := BYTE_TIME_Q16=52429 BUF_LANES=4 CELL_WORDS=4
PNR_PARAMETERS.mts_ingress_port.payload := BUF_LANES=4 CELL_WORDS=4
PNR_PARAMETERS.mts_port.payload := XGMII=1
PNR_PARAMETERS.mts_ptp_clock.payload := NUM_PORTS=4
PNR_PARAMETERS.mts_lookup.payload := NUM_PORTS=4
PNR_PARAMETERS.mts_admission.payload := NUM_PORTS=4
PNR_PARAMETERS.mts_csr.payload := NUM_PORTS=4 BUF_LANES=4 CELL_WORDS=4 QUEUE_DEPTH=64
PNR_PARAMETERS.mts_gcl_store.payload := NUM_PORTS=4
PNR_PARAMETERS.mts_gate_divider.payload := NUM_PORTS=4
