/* mts switch reference model: configuration, admission, queues, FRER and frame editing */
#include "mts_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

struct port_config {
  int default_mask;
  int default_class;
  int default_vid;
  int pcp_map[8];
  int quota;
  int queue_limit[MTS_CLASSES];
  int tx_reset;
  int rx_reset;
  int enabled;
};

struct fdb_entry {
  int valid;
  uint64_t address;
  int vid;
  int mask;
  int stream_valid;
  int stream;
};

struct stream_state {
  int generation;
  int recovery;
  int algorithm;
  int history_length;
  uint32_t reset_timeout;
  int rtag_mask;
  int next_sequence;
  int recovered_sequence;
  uint32_t history;
  int take_any;
  uint32_t last_pass;
  uint64_t counters[MTS_STREAM_COUNTERS];
  int uncorrectable;
};

struct frame_state {
  int ingress;
  int cells;
  int copies;
};

struct ts_entry {
  int message_type;
  int sequence_id;
};

struct ts_fifo {
  struct ts_entry entry[MTS_TS_FIFO_DEPTH];
  int count;
  uint64_t overflows;
};

/* Model state */
static int variant;
static int ports;
static int cell_bytes;
static int queue_depth;
static struct port_config port_config[MTS_MAX_PORTS];
static struct fdb_entry fdb[MTS_FDB_SETS][MTS_FDB_WAYS];
static struct stream_state streams[MTS_STREAMS];
static int queue_used[MTS_MAX_PORTS][MTS_CLASSES];
static uint64_t queue_drops[MTS_MAX_PORTS][MTS_CLASSES];
static uint64_t counters[MTS_MAX_PORTS][MTS_COUNTERS];
static uint64_t ram_single[MTS_RAMS];
static uint64_t ram_double[MTS_RAMS];
static uint64_t tmr_corrections[MTS_TMRS];
static uint64_t flush_count;
static uint64_t flush_lost;
static uint32_t int_status;
static int free_cells;
static int quota_used[MTS_MAX_PORTS];
static uint64_t admissions;
static struct ts_fifo rx_stamps[MTS_MAX_PORTS];
static struct ts_fifo tx_stamps[MTS_MAX_PORTS];

/* Frames and copies in flight */
#define MAX_FRAMES 4096
#define MAX_COPIES 8192
static struct frame_state frames[MAX_FRAMES];
static int frame_free[MAX_FRAMES];
static int frame_free_count;
static struct mts_copy *copies[MAX_COPIES];
static int copy_free[MAX_COPIES];
static int copy_free_count;
static int pending[MAX_COPIES];
static int pending_head;
static int pending_tail;

/* Copies of each queue in enqueue order, the head first */
#define QUEUE_SLOTS 256
static int queue_order[MTS_MAX_PORTS][MTS_CLASSES][QUEUE_SLOTS];
static int queue_first[MTS_MAX_PORTS][MTS_CLASSES];
static int queue_count[MTS_MAX_PORTS][MTS_CLASSES];

/* Receive assembly */
static uint8_t rx_bytes[MTS_MAX_PORTS][MTS_MAX_FRAME + 64];
static int rx_length[MTS_MAX_PORTS];

/* Last admission result */
static int last_drop_reason;

static uint16_t get16(const uint8_t *bytes) { return (uint16_t)((bytes[0] << 8) | bytes[1]); }

static uint64_t get48(const uint8_t *bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 6; i++) value = (value << 8) | bytes[i];
  return value;
}

uint32_t mts_model_crc32(const uint8_t *bytes, int length) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), bytes, (uInt)length);
}

int mts_model_ports(void) { return ports; }

int mts_model_cells_for(int length) { return (length + cell_bytes - 1) / cell_bytes; }

/* Configuration */
static void clear_tables(void) {
  memset(fdb, 0, sizeof fdb);
  memset(streams, 0, sizeof streams);
  /* After init every stream entry reads as after a RESET command */
  for (int s = 0; s < MTS_STREAMS; s++) {
    streams[s].history_length = 1;
    streams[s].take_any = 1;
    streams[s].recovered_sequence = 0xffff;
  }
  for (int p = 0; p < MTS_MAX_PORTS; p++) {
    struct port_config *config = &port_config[p];
    memset(config, 0, sizeof *config);
    config->default_mask = (1 << ports) - 1;
    config->quota = MTS_CELLS;
    for (int c = 0; c < MTS_CLASSES; c++) config->queue_limit[c] = queue_depth;
    for (int pcp = 0; pcp < 8; pcp++) config->pcp_map[pcp] = pcp;
  }
}

static void clear_flight(void) {
  for (int i = 0; i < MAX_COPIES; i++) {
    free(copies[i]);
    copies[i] = NULL;
    copy_free[i] = MAX_COPIES - 1 - i;
  }
  copy_free_count = MAX_COPIES;
  for (int i = 0; i < MAX_FRAMES; i++) frame_free[i] = MAX_FRAMES - 1 - i;
  frame_free_count = MAX_FRAMES;
  pending_head = pending_tail = 0;
  memset(queue_used, 0, sizeof queue_used);
  memset(queue_first, 0, sizeof queue_first);
  memset(queue_count, 0, sizeof queue_count);
  memset(quota_used, 0, sizeof quota_used);
  free_cells = MTS_CELLS;
  memset(rx_length, 0, sizeof rx_length);
  memset(rx_stamps, 0, sizeof rx_stamps);
  memset(tx_stamps, 0, sizeof tx_stamps);
}

void mts_model_init(int which) {
  variant = which;
  ports = which == MTS_VARIANT_BUS ? 8 : 4;
  cell_bytes = which == MTS_VARIANT_BUS ? 64 : 128;
  queue_depth = which == MTS_VARIANT_BUS ? 32 : 64;
  memset(queue_drops, 0, sizeof queue_drops);
  memset(counters, 0, sizeof counters);
  memset(ram_single, 0, sizeof ram_single);
  memset(ram_double, 0, sizeof ram_double);
  memset(tmr_corrections, 0, sizeof tmr_corrections);
  flush_count = 0;
  flush_lost = 0;
  int_status = 0;
  admissions = 0;
  clear_tables();
  clear_flight();
}

/* A core reset loses every buffered frame and returns tables and counters to reset. */
void mts_model_core_reset(void) { mts_model_init(variant); }

void mts_port_default(int port, int mask, int traffic_class, int vid) {
  port_config[port].default_mask = mask & ((1 << ports) - 1);
  port_config[port].default_class = traffic_class & 7;
  port_config[port].default_vid = vid & 0xfff;
}

/* A disabled port discards the frames it receives and is left out of every destination set. */
void mts_port_enable(int port, int enabled) { port_config[port].enabled = enabled; }

void mts_port_pcp_map(int port, int pcp, int traffic_class) {
  port_config[port].pcp_map[pcp & 7] = traffic_class & 7;
}

void mts_port_quota(int port, int cells) { port_config[port].quota = cells; }

void mts_queue_limit(int port, int traffic_class, int depth) {
  port_config[port].queue_limit[traffic_class & 7] = depth > queue_depth ? queue_depth : depth;
}

int mts_queue_used(int port, int traffic_class) { return queue_used[port][traffic_class & 7]; }

int mts_free_cells(void) { return free_cells; }

/* FDB */
int mts_model_fdb_hash(uint64_t address, int vid) {
  uint64_t key = (address << 12) | (uint64_t)(vid & 0xfff);
  int hash = 0;
  for (int i = 0; i < 60; i += 7) hash ^= (int)((key >> i) & 0x7f);
  return hash;
}

int mts_fdb_hash(long long address, int vid) { return mts_model_fdb_hash((uint64_t)address, vid); }

int mts_fdb_insert(long long address, int vid, int mask, int stream_valid, int stream) {
  int set = mts_model_fdb_hash((uint64_t)address, vid);
  int free_way = -1;
  for (int way = 0; way < MTS_FDB_WAYS; way++) {
    struct fdb_entry *entry = &fdb[set][way];
    if (entry->valid && entry->address == (uint64_t)address && entry->vid == (vid & 0xfff)) {
      entry->mask = mask;
      entry->stream_valid = stream_valid;
      entry->stream = stream & (MTS_STREAMS - 1);
      return MTS_FDB_UPDATED;
    }
    if (!entry->valid && free_way < 0) free_way = way;
  }
  if (free_way < 0) return MTS_FDB_SET_FULL;
  fdb[set][free_way] = (struct fdb_entry){1, (uint64_t)address & 0xffffffffffffull, vid & 0xfff,
                                          mask, stream_valid, stream & (MTS_STREAMS - 1)};
  return MTS_FDB_INSERTED;
}

int mts_fdb_delete(long long address, int vid) {
  int set = mts_model_fdb_hash((uint64_t)address, vid);
  for (int way = 0; way < MTS_FDB_WAYS; way++) {
    struct fdb_entry *entry = &fdb[set][way];
    if (entry->valid && entry->address == (uint64_t)address && entry->vid == (vid & 0xfff)) {
      entry->valid = 0;
      return MTS_FDB_INSERTED;
    }
  }
  return MTS_FDB_NOT_FOUND;
}

/* An entry whose word took an uncorrectable error misses from then on. */
void mts_fdb_poison(long long address, int vid) { mts_fdb_delete(address, vid); }

static const struct fdb_entry *fdb_lookup(uint64_t address, int vid) {
  int set = mts_model_fdb_hash(address, vid);
  for (int way = 0; way < MTS_FDB_WAYS; way++) {
    const struct fdb_entry *entry = &fdb[set][way];
    if (entry->valid && entry->address == address && entry->vid == vid) return entry;
  }
  return NULL;
}

/* Streams */
/* The reset timeout is in units of 2^20 ns, 0 turns it off. */
void mts_stream_config(int stream, int generation, int recovery, int algorithm, int history_length,
                       long long reset_timeout, int rtag_mask) {
  struct stream_state *state = &streams[stream & (MTS_STREAMS - 1)];
  state->generation = generation;
  state->recovery = recovery;
  state->algorithm = algorithm;
  state->history_length = history_length < 1 ? 1 : history_length > 32 ? 32 : history_length;
  state->reset_timeout = (uint32_t)reset_timeout;
  state->rtag_mask = rtag_mask;
  /* A WRITE repairs an uncorrectable entry with the state that a RESET gives */
  if (state->uncorrectable) {
    state->uncorrectable = 0;
    state->take_any = 1;
    state->history = 0;
    state->recovered_sequence = 0xffff;
    state->next_sequence = 0;
    state->last_pass = 0;
    memset(state->counters, 0, sizeof state->counters);
  }
}

/* A RESET of an uncorrectable entry writes nothing, so the entry stays bad */
void mts_stream_reset(int stream) {
  struct stream_state *state = &streams[stream & (MTS_STREAMS - 1)];
  if (state->uncorrectable) return;
  state->take_any = 1;
  state->history = 0;
  state->recovered_sequence = 0xffff;
  state->next_sequence = 0;
  memset(state->counters, 0, sizeof state->counters);
}

/* An entry with an uncorrectable error counts as no stream until a WRITE */
void mts_stream_poison(int stream) { streams[stream & (MTS_STREAMS - 1)].uncorrectable = 1; }

int mts_stream_uncorrectable(int stream) { return streams[stream & (MTS_STREAMS - 1)].uncorrectable; }

long long mts_stream_counter(int stream, int which) {
  return (long long)streams[stream & (MTS_STREAMS - 1)].counters[which];
}

/* Recovery state as STREAM_HISTORY, RECOV_SEQ and TAKE_ANY show it */
long long mts_stream_recovery(int stream, int which) {
  const struct stream_state *state = &streams[stream & (MTS_STREAMS - 1)];
  switch (which) {
    case 0: return state->history;
    case 1: return state->recovered_sequence;
    default: return state->take_any;
  }
}

static void recovery_reset(struct stream_state *state) {
  state->history = 0;
  state->take_any = 1;
  state->recovered_sequence = 0xffff;
  state->counters[MTS_STREAM_RESETS]++;
}

/*
 * Vector and match recovery as in IEEE 802.1CB, 7.4.3.4 and 7.4.3.5, with the reset timeout
 * checked first on bits 51:20 of the residence clock. Returns 1 to pass.
 */
static int recover(struct stream_state *state, int sequence, uint64_t now) {
  uint32_t ticks = (uint32_t)(now >> 20);
  if (state->reset_timeout && !state->take_any && (uint32_t)(ticks - state->last_pass) >= state->reset_timeout)
    recovery_reset(state);

  int pass;
  if (state->take_any) {
    state->take_any = 0;
    state->recovered_sequence = sequence;
    if (state->algorithm != MTS_RECOVERY_MATCH) state->history = 1;
    pass = 1;
  } else {
    int delta = (int16_t)(uint16_t)(sequence - state->recovered_sequence);
    if (state->algorithm == MTS_RECOVERY_MATCH) {
      if (delta == 0) {
        pass = 0;
      } else {
        if (delta != 1) state->counters[MTS_STREAM_OUT_OF_ORDER]++;
        state->recovered_sequence = sequence;
        pass = 1;
      }
    } else if (delta >= state->history_length || delta <= -state->history_length) {
      state->counters[MTS_STREAM_ROGUE]++;
      state->counters[MTS_STREAM_DISCARDED]++;
      return 0;
    } else if (delta == 0) {
      /* Bit 0 is not consulted, because a WRITE from match to vector leaves the history empty */
      pass = 0;
    } else if (delta < 0) {
      if (state->history & (1u << -delta)) {
        pass = 0;
      } else {
        state->history |= 1u << -delta;
        state->counters[MTS_STREAM_OUT_OF_ORDER]++;
        pass = 1;
      }
    } else {
      if (delta != 1) state->counters[MTS_STREAM_OUT_OF_ORDER]++;
      state->history = delta >= 32 ? 0 : state->history << delta;
      state->history |= 1;
      if (state->history_length < 32) state->history &= (1u << state->history_length) - 1;
      state->recovered_sequence = sequence;
      pass = 1;
    }
  }

  if (pass) {
    state->counters[MTS_STREAM_PASSED]++;
    state->last_pass = ticks;
  } else {
    state->counters[MTS_STREAM_DISCARDED]++;
  }
  return pass;
}

/* Header parser */
int mts_model_parse(const uint8_t *bytes, int length, struct mts_header *header) {
  memset(header, 0, sizeof *header);
  header->rtag_offset = -1;
  header->correction_offset = -1;
  header->checksum_offset = -1;
  if (length < 14) return -1;
  header->destination = get48(bytes);
  header->source = get48(bytes + 6);
  int offset = 12;
  int type = get16(bytes + offset);
  if (type == 0x8100 && length >= offset + 6) {
    header->ctag = 1;
    header->pcp = bytes[offset + 2] >> 5;
    header->vid = get16(bytes + offset + 2) & 0xfff;
    offset += 4;
    type = get16(bytes + offset);
  }
  if (type == 0xf1c1 && length >= offset + 8) {
    header->rtag = 1;
    header->rtag_offset = offset;
    header->sequence = get16(bytes + offset + 4);
    offset += 6;
    type = get16(bytes + offset);
  }
  header->ethertype = type;
  offset += 2;
  header->payload_offset = offset;

  int ptp = -1;
  if (type == 0x88f7) {
    ptp = offset;
    header->ptp_kind = MTS_PTP_L2;
  } else if (type == 0x0800 && length >= offset + 28 && bytes[offset] == 0x45 &&
             (get16(bytes + offset + 6) & 0x3fff) == 0 && bytes[offset + 9] == 17 &&
             get16(bytes + offset + 22) == 319) {
    ptp = offset + 28;
    header->ptp_kind = MTS_PTP_UDP;
    header->checksum_offset = offset + 26;
  }
  if (ptp >= 0 && length >= ptp + 34 && (bytes[ptp] & 0xf) <= 3 && (bytes[ptp + 1] & 0xf) == 2) {
    header->ptp_offset = ptp;
    header->correction_offset = ptp + 8;
    header->ptp_message_type = bytes[ptp] & 0xf;
    header->ptp_sequence_id = get16(bytes + ptp + 30);
  } else {
    header->ptp_kind = MTS_PTP_NONE;
    header->checksum_offset = -1;
  }
  return 0;
}

/*
 * Build one copy from the received bytes (FCS included): R-TAG insert or strip after the C-tag,
 * UDP checksum cleared for PTP over UDP, padding to 64 bytes and a fresh FCS. The correctionField
 * is left as received and added later, once the egress timestamp is known.
 */
int mts_model_build_copy(const uint8_t *bytes, int length, int rtag_action, int sequence,
                         uint8_t *out) {
  struct mts_header header;
  mts_model_parse(bytes, length - 4, &header);
  int body = length - 4;
  int tag_at = header.ctag ? 16 : 12;
  int size = 0;

  if (rtag_action == MTS_RTAG_INSERT && !header.rtag) {
    memcpy(out, bytes, tag_at);
    out[tag_at] = 0xf1;
    out[tag_at + 1] = 0xc1;
    out[tag_at + 2] = 0;
    out[tag_at + 3] = 0;
    out[tag_at + 4] = (uint8_t)(sequence >> 8);
    out[tag_at + 5] = (uint8_t)sequence;
    memcpy(out + tag_at + 6, bytes + tag_at, body - tag_at);
    size = body + 6;
  } else if (rtag_action == MTS_RTAG_STRIP && header.rtag) {
    memcpy(out, bytes, header.rtag_offset);
    memcpy(out + header.rtag_offset, bytes + header.rtag_offset + 6,
           body - header.rtag_offset - 6);
    size = body - 6;
  } else {
    memcpy(out, bytes, body);
    size = body;
  }

  struct mts_header edited;
  mts_model_parse(out, size, &edited);
  if (edited.ptp_kind == MTS_PTP_UDP) {
    out[edited.checksum_offset] = 0;
    out[edited.checksum_offset + 1] = 0;
  }

  while (size < MTS_MIN_FRAME - 4) out[size++] = 0;
  uint32_t fcs = mts_model_crc32(out, size);
  for (int i = 0; i < 4; i++) out[size++] = (uint8_t)(fcs >> (8 * i));
  return size;
}

/* Residence time in ns with 16 fraction bits, modulo 2^32 ns. */
uint64_t mts_model_correction(uint64_t ingress_stamp, uint64_t egress_stamp, uint64_t ingress_latency,
                              uint64_t egress_latency) {
  uint64_t mask = (1ull << 48) - 1;
  return ((egress_stamp + egress_latency) - (ingress_stamp + ingress_latency)) & mask;
}

void mts_model_apply_correction(uint8_t *bytes, int length, int correction_offset,
                                uint64_t correction) {
  uint64_t field = 0;
  for (int i = 0; i < 8; i++) field = (field << 8) | bytes[correction_offset + i];
  field += correction;
  for (int i = 7; i >= 0; i--) {
    bytes[correction_offset + i] = (uint8_t)field;
    field >>= 8;
  }
  uint32_t fcs = mts_model_crc32(bytes, length - 4);
  for (int i = 0; i < 4; i++) bytes[length - 4 + i] = (uint8_t)(fcs >> (8 * i));
}

long long mts_correction(long long ingress_stamp, long long egress_stamp, long long ingress_latency,
                         long long egress_latency) {
  return (long long)mts_model_correction((uint64_t)ingress_stamp, (uint64_t)egress_stamp,
                                         (uint64_t)ingress_latency, (uint64_t)egress_latency);
}

/* Timestamp FIFOs keep the oldest entries and count what did not fit. */
static void stamp_push(struct ts_fifo *fifo, int message_type, int sequence_id) {
  if (fifo->count == MTS_TS_FIFO_DEPTH) {
    fifo->overflows++;
    return;
  }
  fifo->entry[fifo->count++] = (struct ts_entry){message_type, sequence_id};
}

int mts_stamp_pop(int port, int transmit, int *message_type, int *sequence_id) {
  struct ts_fifo *fifo = transmit ? &tx_stamps[port] : &rx_stamps[port];
  if (!fifo->count) return 0;
  *message_type = fifo->entry[0].message_type;
  *sequence_id = fifo->entry[0].sequence_id;
  memmove(fifo->entry, fifo->entry + 1, sizeof fifo->entry[0] * (size_t)--fifo->count);
  return 1;
}

int mts_stamp_count(int port, int transmit) {
  return transmit ? tx_stamps[port].count : rx_stamps[port].count;
}

/* Frames and copies */
static int pending_push(int handle) {
  pending[pending_tail] = handle;
  pending_tail = (pending_tail + 1) % MAX_COPIES;
  return handle;
}

static void drop(int port, int reason) {
  counters[port][MTS_COUNT_DROP_BASE + reason]++;
  if (reason == MTS_DROP_FLUSH) flush_lost++;
  last_drop_reason = reason;
}

void mts_rx_start(int port) { rx_length[port] = 0; }

void mts_rx_byte(int port, int value) {
  if (rx_length[port] < (int)sizeof rx_bytes[port]) rx_bytes[port][rx_length[port]++] = (uint8_t)value;
}

int mts_rx_status(const uint8_t *bytes, int length, int receive_error) {
  if (receive_error) return MTS_RX_RECEIVE_ERROR;
  if (length > MTS_MAX_FRAME) return MTS_RX_OVERSIZE;
  if (length < MTS_MIN_FRAME) return MTS_RX_RUNT;
  uint32_t fcs = mts_model_crc32(bytes, length - 4);
  uint32_t seen = (uint32_t)bytes[length - 4] | (uint32_t)bytes[length - 3] << 8 |
                  (uint32_t)bytes[length - 2] << 16 | (uint32_t)bytes[length - 1] << 24;
  return fcs == seen ? MTS_RX_OK : MTS_RX_FCS_ERROR;
}

/*
 * End of a received frame: settles it in the admission order (MAC status, truncation,
 * destination set with queue slot reservation, FRER) and queues one predicted copy per
 * destination. Returns the number of copies, 0 for a drop (reason from mts_last_drop).
 */
int mts_rx_end(int port, int receive_error, long long now) {
  uint8_t *bytes = rx_bytes[port];
  int length = rx_length[port];
  last_drop_reason = MTS_DROP_NONE;
  if (!port_config[port].enabled) return 0;
  if (length > MTS_MAX_FRAME + 1) length = MTS_MAX_FRAME + 1;
  counters[port][MTS_COUNT_RX_FRAMES]++;
  counters[port][MTS_COUNT_RX_BYTES] += (uint64_t)length;

  switch (mts_rx_status(bytes, length, receive_error)) {
    case MTS_RX_RECEIVE_ERROR: drop(port, MTS_DROP_RECEIVE_ERROR); return 0;
    case MTS_RX_OVERSIZE: drop(port, MTS_DROP_OVERSIZE); return 0;
    case MTS_RX_RUNT: drop(port, MTS_DROP_RUNT); return 0;
    case MTS_RX_FCS_ERROR: drop(port, MTS_DROP_FCS); return 0;
    default: break;
  }

  int cells = mts_model_cells_for(length);
  if (quota_used[port] + cells > port_config[port].quota) {
    drop(port, MTS_DROP_QUOTA);
    return 0;
  }
  if (cells > free_cells) {
    drop(port, MTS_DROP_BUFFER_FULL);
    return 0;
  }

  struct mts_header header;
  mts_model_parse(bytes, length - 4, &header);
  int vid = header.ctag ? header.vid : port_config[port].default_vid;
  int traffic_class = header.ctag ? port_config[port].pcp_map[header.pcp] : port_config[port].default_class;
  const struct fdb_entry *entry = fdb_lookup(header.destination, vid);
  int mask = entry ? entry->mask : port_config[port].default_mask;
  mask &= ~(1 << port) & ((1 << ports) - 1);
  for (int egress = 0; egress < ports; egress++)
    if (!port_config[egress].enabled) mask &= ~(1 << egress);

  int destinations = 0;
  for (int egress = 0; egress < ports; egress++) {
    if (!(mask >> egress & 1)) continue;
    if (queue_used[egress][traffic_class] >= port_config[egress].queue_limit[traffic_class]) {
      queue_drops[egress][traffic_class]++;
      continue;
    }
    destinations |= 1 << egress;
  }
  if (!destinations) {
    drop(port, MTS_DROP_NO_DESTINATION);
    return 0;
  }

  int sequence = header.sequence;
  int sequenced = header.rtag;
  struct stream_state *stream = entry && entry->stream_valid ? &streams[entry->stream] : NULL;
  if (stream && stream->uncorrectable) stream = NULL;
  if (stream && header.rtag && stream->recovery && !recover(stream, header.sequence, (uint64_t)now)) {
    drop(port, MTS_DROP_FRER);
    return 0;
  }
  if (stream && !header.rtag && stream->generation) {
    sequence = stream->next_sequence;
    stream->next_sequence = (stream->next_sequence + 1) & 0xffff;
    stream->counters[MTS_STREAM_GENERATED]++;
    sequenced = 1;
  }

  /* Admitted */
  free_cells -= cells;
  quota_used[port] += cells;
  int frame = frame_free[--frame_free_count];
  frames[frame] = (struct frame_state){port, cells, 0};
  admissions++;
  if (header.ptp_kind != MTS_PTP_NONE) stamp_push(&rx_stamps[port], header.ptp_message_type, header.ptp_sequence_id);

  int count = 0;
  for (int egress = 0; egress < ports; egress++) {
    if (!(destinations >> egress & 1)) continue;
    int action = MTS_RTAG_KEEP;
    if (stream) {
      if (stream->rtag_mask >> egress & 1)
        action = sequenced ? MTS_RTAG_INSERT : MTS_RTAG_KEEP;
      else
        action = MTS_RTAG_STRIP;
    }
    int handle = copy_free[--copy_free_count];
    struct mts_copy *copy = copies[handle] ? copies[handle] : malloc(sizeof *copy);
    copies[handle] = copy;
    copy->egress = egress;
    copy->ingress = port;
    copy->traffic_class = traffic_class;
    copy->admission = admissions;
    copy->frame_id = frame;
    copy->rtag_action = action;
    copy->sequence = sequence;
    copy->length = mts_model_build_copy(bytes, length, action, sequence, copy->bytes);
    struct mts_header edited;
    mts_model_parse(copy->bytes, copy->length - 4, &edited);
    copy->ptp_kind = edited.ptp_kind;
    copy->correction_offset = edited.correction_offset;
    copy->ptp_message_type = edited.ptp_message_type;
    copy->ptp_sequence_id = edited.ptp_sequence_id;
    copy->ingress_stamp = 0;
    int *count_of = &queue_count[egress][traffic_class];
    copy->entered_empty = *count_of == 0;
    copy->is_head = copy->entered_empty;
    copy->taken = 0;
    copy->head_bits = 0;
    copy->ring_bits = 0;
    queue_order[egress][traffic_class][(queue_first[egress][traffic_class] + *count_of) % QUEUE_SLOTS] =
        handle;
    (*count_of)++;
    queue_used[egress][traffic_class]++;
    frames[frame].copies++;
    pending_push(handle);
    count++;
  }
  return count;
}

int mts_last_drop(void) { return last_drop_reason; }

/* Predicted copies, drained by the scoreboard in admission order */
int mts_next_copy(void) {
  if (pending_head == pending_tail) return -1;
  int handle = pending[pending_head];
  pending_head = (pending_head + 1) % MAX_COPIES;
  return handle;
}

const struct mts_copy *mts_model_copy(int handle) { return copies[handle]; }
int mts_copy_egress(int handle) { return copies[handle]->egress; }
int mts_copy_ingress(int handle) { return copies[handle]->ingress; }
int mts_copy_class(int handle) { return copies[handle]->traffic_class; }
int mts_copy_length(int handle) { return copies[handle]->length; }
int mts_copy_byte(int handle, int index) { return copies[handle]->bytes[index]; }
int mts_copy_ptp(int handle) { return copies[handle]->ptp_kind; }
int mts_copy_correction_offset(int handle) { return copies[handle]->correction_offset; }
int mts_copy_rtag_action(int handle) { return copies[handle]->rtag_action; }
long long mts_copy_admission(int handle) { return (long long)copies[handle]->admission; }

/*
 * Descriptor reads. The head of each queue waits as a code word of its own. A copy that enters an
 * empty queue is encoded into the head from the enqueue, and its ring word is read again at the
 * take. A later copy is copied into the head from its ring word, with any error in it, once the
 * copy ahead of it has been taken. The take counts once, for the worse of the words it checks.
 */
static void queue_remove(struct mts_copy *copy, int handle) {
  int egress = copy->egress;
  int traffic_class = copy->traffic_class;
  int first = queue_first[egress][traffic_class];
  int count = queue_count[egress][traffic_class];
  int at = -1;
  for (int i = 0; i < count; i++)
    if (queue_order[egress][traffic_class][(first + i) % QUEUE_SLOTS] == handle) at = i;
  if (at < 0) return;
  for (int i = at; i > 0; i--)
    queue_order[egress][traffic_class][(first + i) % QUEUE_SLOTS] =
        queue_order[egress][traffic_class][(first + i - 1) % QUEUE_SLOTS];
  queue_first[egress][traffic_class] = (first + 1) % QUEUE_SLOTS;
  queue_count[egress][traffic_class] = count - 1;
  if (count > 1) {
    struct mts_copy *next = copies[queue_order[egress][traffic_class][queue_first[egress][traffic_class]]];
    next->is_head = 1;
  }
}

int mts_queue_head(int port, int traffic_class) {
  if (!queue_count[port][traffic_class & 7]) return -1;
  return queue_order[port][traffic_class & 7][queue_first[port][traffic_class & 7]];
}

/* Returns the bits that the read of the take found, 0, 1 or 2 for uncorrectable */
int mts_copy_taken(int handle) {
  struct mts_copy *copy = copies[handle];
  if (copy->taken) return 0;
  copy->taken = 1;
  int bits = copy->head_bits;
  if (copy->entered_empty && copy->ring_bits > bits) bits = copy->ring_bits;
  if (bits > 2) bits = 2;
  if (bits == 1) ram_single[MTS_RAM_DESCRIPTOR]++;
  if (bits == 2 && copy->head_bits < 2) ram_double[MTS_RAM_DESCRIPTOR]++;
  queue_remove(copy, handle);
  return bits;
}

/*
 * One upset of bits in the head flops of a waiting copy, or in its ring word. A ring word upset is
 * never seen once the copy has been copied into the head. A head word that becomes uncorrectable
 * counts at once and is never taken. Returns 1 when the upset makes the head word uncorrectable.
 */
int mts_descriptor_upset(int handle, int site, int bits) {
  struct mts_copy *copy = copies[handle];
  if (site == MTS_DESCRIPTOR_HEAD || (!copy->entered_empty && !copy->is_head)) {
    int before = copy->head_bits;
    copy->head_bits += bits;
    if (before < 2 && copy->head_bits >= 2) {
      ram_double[MTS_RAM_DESCRIPTOR]++;
      return 1;
    }
  } else if (copy->entered_empty) {
    copy->ring_bits += bits;
  }
  return 0;
}

/*
 * Copies of one queue that leave whole ahead of the flush of an uncorrectable word written for the
 * copy at a position in it (0 for the head), when the queue sends in order and alone. A flush cuts
 * only the copy committed last, so every copy ahead of the one being read goes out whole. LINK and
 * FRAME_INFO are read while the faulty copy is being read, and REFCOUNT at its release, once it
 * has been read out. A DESCRIPTOR ring word is read at the take when its copy entered an empty
 * queue, and otherwise found as it enters the head, just after the take of the copy ahead, which
 * the flush then cuts. Returns -1 for a RAM whose error starts no flush.
 */
int mts_flush_whole(int ram, int port, int traffic_class, int position) {
  int queue = traffic_class & 7;
  if (position < 0 || position >= queue_count[port][queue]) return -1;
  int handle = queue_order[port][queue][(queue_first[port][queue] + position) % QUEUE_SLOTS];
  switch (ram) {
    case MTS_RAM_LINK:
    case MTS_RAM_FRAME_INFO: return position;
    case MTS_RAM_REFCOUNT: return position + 1;
    case MTS_RAM_DESCRIPTOR:
      return copies[handle]->entered_empty || position == 0 ? position : position - 1;
    default: return -1;
  }
}

/*
 * The scoreboard retires a copy when it leaves the port (sent) or is discarded by a transmit
 * reset (link down) or a flush. The queue slot and, with the last copy, the cells come back.
 */
void mts_copy_retire(int handle, int outcome) {
  struct mts_copy *copy = copies[handle];
  struct frame_state *frame = &frames[copy->frame_id];
  if (outcome == 2)
    queue_remove(copy, handle);
  else
    mts_copy_taken(handle);
  queue_used[copy->egress][copy->traffic_class]--;
  if (outcome == 0) {
    counters[copy->egress][MTS_COUNT_TX_FRAMES]++;
    if (copy->ptp_kind != MTS_PTP_NONE)
      stamp_push(&tx_stamps[copy->egress], copy->ptp_message_type, copy->ptp_sequence_id);
  } else if (outcome == 1) {
    drop(copy->egress, MTS_DROP_LINK_DOWN);
  } else if (outcome == 2) {
    drop(copy->egress, MTS_DROP_FLUSH);
  } else {
    counters[copy->egress][MTS_COUNT_TX_FRAMES]++;
    drop(copy->egress, MTS_DROP_UNCORRECTABLE);
    if (copy->ptp_kind != MTS_PTP_NONE)
      stamp_push(&tx_stamps[copy->egress], copy->ptp_message_type, copy->ptp_sequence_id);
  }
  if (--frame->copies == 0) {
    free_cells += frame->cells;
    quota_used[frame->ingress] -= frame->cells;
    frame_free[frame_free_count++] = copy->frame_id;
  }
  copy_free[copy_free_count++] = handle;
}

void mts_tx_reset(int port, int asserted) { port_config[port].tx_reset = asserted; }
/* A frame cut by a receive reset reaches the core as a receive error. */
void mts_rx_cut(int port, int bytes) {
  counters[port][MTS_COUNT_RX_FRAMES]++;
  (void)bytes; /* no RX_BYTES, since the bytes that crossed before the cut depend on timing */
  drop(port, MTS_DROP_RECEIVE_ERROR);
  rx_length[port] = 0;
}

/* A frame under reception when a flush starts is handed to the core whole and dropped there */
void mts_rx_flushed(int port) {
  int length = rx_length[port] > MTS_MAX_FRAME + 1 ? MTS_MAX_FRAME + 1 : rx_length[port];
  counters[port][MTS_COUNT_RX_FRAMES]++;
  counters[port][MTS_COUNT_RX_BYTES] += (uint64_t)length;
  drop(port, MTS_DROP_FLUSH);
  rx_length[port] = 0;
}

void mts_rx_reset(int port, int asserted) {
  port_config[port].rx_reset = asserted;
  rx_length[port] = 0;
}

/* Counters */
long long mts_counter(int port, int which) { return (long long)counters[port][which]; }
long long mts_queue_drops(int port, int traffic_class) { return (long long)queue_drops[port][traffic_class]; }
long long mts_ram_single(int ram) { return (long long)ram_single[ram]; }
long long mts_ram_double(int ram) { return (long long)ram_double[ram]; }
long long mts_tmr_corrections(int which) { return (long long)tmr_corrections[which]; }

/* Upsets: one flipped bit is corrected and counted once, two make the word uncorrectable. */
void mts_upset_ram(int ram, int bits) {
  if (bits == 1)
    ram_single[ram]++;
  else
    ram_double[ram]++;
}

void mts_upset_tmr(int which) { tmr_corrections[which]++; }

/* Interrupt status, the sources that the model follows */
#define MTS_INT_ECC_CORRECTED 0x001u
#define MTS_INT_ECC_UNCORRECTED 0x002u
#define MTS_INT_FLUSH_DONE 0x004u

int mts_int_status(void) { return (int)int_status; }
void mts_int_clear(int bits) { int_status &= ~(uint32_t)bits; }

/*
 * One read that found an error in a protected RAM. An uncorrectable one has the effect of its RAM:
 * the copy goes out aborted (buffer), the entry misses (FDB, stream) or a flush starts. The
 * caller settles the copies and the entry, and reports the flush with mts_flush_done.
 */
void mts_ecc_read(int ram, int uncorrectable) {
  if (uncorrectable) {
    ram_double[ram]++;
    int_status |= MTS_INT_ECC_UNCORRECTED;
  } else {
    ram_single[ram]++;
    int_status |= MTS_INT_ECC_CORRECTED;
  }
}

/* The end of a flush: the buffer is empty again, with every queued or cut copy counted lost */
void mts_flush_done(void) {
  flush_count++;
  int_status |= MTS_INT_FLUSH_DONE;
}

long long mts_flush_count(void) { return (long long)flush_count; }
long long mts_flush_lost(void) { return (long long)flush_lost; }
