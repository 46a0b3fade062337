/* mts switch transaction-level reference model */
#ifndef MTS_MODEL_H
#define MTS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define MTS_MAX_PORTS 8
#define MTS_CLASSES 8
#define MTS_CELLS 1024
#define MTS_FDB_SETS 128
#define MTS_FDB_WAYS 4
#define MTS_STREAMS 64
#define MTS_HISTORY_MAX 32
#define MTS_GCL_ENTRIES 64
#define MTS_TS_FIFO_DEPTH 4
#define MTS_MAX_FRAME 2000
#define MTS_MIN_FRAME 64
#define MTS_MAX_OUT_FRAME 2006

/* Variants */
#define MTS_VARIANT_BUS 0
#define MTS_VARIANT_PAYLOAD 1

/* MAC status of a received frame */
#define MTS_RX_OK 0
#define MTS_RX_FCS_ERROR 1
#define MTS_RX_RECEIVE_ERROR 2
#define MTS_RX_RUNT 3
#define MTS_RX_OVERSIZE 4
#define MTS_RX_ABORTED 5

/* Drop reasons, one counter each per port, encoded as in the RTL package */
enum mts_drop {
  MTS_DROP_NONE = 0,
  MTS_DROP_FCS,
  MTS_DROP_RECEIVE_ERROR,
  MTS_DROP_RUNT,
  MTS_DROP_OVERSIZE,
  MTS_DROP_BUFFER_FULL,
  MTS_DROP_QUOTA,
  MTS_DROP_NO_DESTINATION,
  MTS_DROP_FRER,
  MTS_DROP_FLUSH,
  MTS_DROP_LINK_DOWN,
  MTS_DROP_UNCORRECTABLE,
  MTS_DROP_REASONS
};

/* R-TAG action on one copy */
#define MTS_RTAG_KEEP 0
#define MTS_RTAG_INSERT 1
#define MTS_RTAG_STRIP 2

/* PTP kind */
#define MTS_PTP_NONE 0
#define MTS_PTP_L2 1
#define MTS_PTP_UDP 2

/* Recovery algorithms */
#define MTS_RECOVERY_VECTOR 0
#define MTS_RECOVERY_MATCH 1

/* FDB command results */
#define MTS_FDB_INSERTED 0
#define MTS_FDB_UPDATED 1
#define MTS_FDB_SET_FULL 2
#define MTS_FDB_NOT_FOUND 3

/* Per-port counters */
enum mts_counter {
  MTS_COUNT_RX_FRAMES = 0,
  MTS_COUNT_TX_FRAMES,
  MTS_COUNT_DROP_BASE,
  MTS_COUNT_RX_BYTES = MTS_COUNT_DROP_BASE + MTS_DROP_REASONS,
  MTS_COUNTERS
};

/* Stream counters */
enum mts_stream_counter {
  MTS_STREAM_PASSED = 0,
  MTS_STREAM_DISCARDED,
  MTS_STREAM_OUT_OF_ORDER,
  MTS_STREAM_ROGUE,
  MTS_STREAM_RESETS,
  MTS_STREAM_GENERATED,
  MTS_STREAM_COUNTERS
};

/* Protected storage, for the error counters */
enum mts_ram {
  MTS_RAM_BUFFER = 0,
  MTS_RAM_LINK,
  MTS_RAM_FRAME_INFO,
  MTS_RAM_REFCOUNT,
  MTS_RAM_DESCRIPTOR,
  MTS_RAM_FDB,
  MTS_RAM_STREAM,
  MTS_RAM_GCL,
  MTS_RAMS
};

enum mts_tmr {
  MTS_TMR_TIME = 0,
  MTS_TMR_RESIDENCE,
  MTS_TMR_GATE,
  MTS_TMR_GCL_PIPE,
  MTS_TMRS
};

/* Parsed header of a frame */
struct mts_header {
  uint64_t destination;
  uint64_t source;
  int ctag;
  int pcp;
  int vid;
  int rtag;
  int rtag_offset;
  int sequence;
  int ethertype;
  int payload_offset;
  int ptp_kind;
  int ptp_offset;
  int correction_offset;
  int checksum_offset;
  int ptp_message_type;
  int ptp_sequence_id;
};

/* One predicted copy of an admitted frame */
struct mts_copy {
  int egress;
  int ingress;
  int traffic_class;
  uint64_t admission;
  int frame_id;
  int rtag_action;
  int sequence;
  int length;
  uint8_t bytes[MTS_MAX_OUT_FRAME];
  int ptp_kind;
  int correction_offset;
  int ptp_message_type;
  int ptp_sequence_id;
  uint64_t ingress_stamp;
  /* Descriptor protection: the head word and the ring word, and the bits flipped in each */
  int entered_empty;
  int is_head;
  int taken;
  int head_bits;
  int ring_bits;
};

/* Where a descriptor upset lands */
#define MTS_DESCRIPTOR_HEAD 0
#define MTS_DESCRIPTOR_RING 1

/* Library API */
void mts_model_init(int variant);
void mts_model_core_reset(void);
int mts_model_ports(void);
uint32_t mts_model_crc32(const uint8_t *bytes, int length);
int mts_model_parse(const uint8_t *bytes, int length, struct mts_header *header);
int mts_model_fdb_hash(uint64_t address, int vid);
int mts_model_cells_for(int length);
int mts_model_build_copy(const uint8_t *bytes, int length, int rtag_action, int sequence,
                         uint8_t *out);
uint64_t mts_model_correction(uint64_t ingress_stamp, uint64_t egress_stamp, uint64_t ingress_latency,
                              uint64_t egress_latency);
void mts_model_apply_correction(uint8_t *bytes, int length, int correction_offset,
                                uint64_t correction);
const struct mts_copy *mts_model_copy(int handle);

#ifdef __cplusplus
}
#endif

#endif
