/* Unit tests of the reference model */
#include <stdio.h>
#include <string.h>

#include "mts_merge.h"
#include "mts_model.h"

/* DPI entry points used below */
void mts_port_default(int port, int mask, int traffic_class, int vid);
void mts_port_pcp_map(int port, int pcp, int traffic_class);
void mts_port_quota(int port, int cells);
void mts_queue_limit(int port, int traffic_class, int depth);
int mts_queue_used(int port, int traffic_class);
int mts_free_cells(void);
int mts_fdb_insert(long long address, int vid, int mask, int stream_valid, int stream);
int mts_fdb_hash(long long address, int vid);
void mts_stream_config(int stream, int generation, int recovery, int algorithm, int history_length,
                       long long reset_timeout, int rtag_mask);
void mts_stream_reset(int stream);
void mts_port_enable(int port, int enabled);
long long mts_stream_counter(int stream, int which);
void mts_rx_start(int port);
void mts_rx_byte(int port, int value);
int mts_rx_end(int port, int receive_error, long long now);
int mts_last_drop(void);
int mts_next_copy(void);
void mts_copy_retire(int handle, int outcome);
long long mts_counter(int port, int which);
long long mts_queue_drops(int port, int traffic_class);
int mts_stamp_pop(int port, int transmit, int *message_type, int *sequence_id);
void mts_gate_clear(void);
void mts_gate_entry(int port, int index, int gates, long long interval);
void mts_gate_admin(int port, long long base, long long cycle, int length);
void mts_gate_activate(int port, long long change_time);
void mts_gate_extension(int port, long long extension);
int mts_gate_open(int port, int traffic_class, long long time);
long long mts_gate_change_time(long long base, long long cycle, long long earliest);
int mts_gate_check(int port, int traffic_class, long long start, long long wire, long long guard,
                   long long slack);
long long mts_gate_earliest(int port, int traffic_class, long long from, long long need,
                            long long horizon);
void mts_fdb_poison(long long address, int vid);
void mts_stream_poison(int stream);
int mts_stream_uncorrectable(int stream);
void mts_rx_flushed(int port);
void mts_ecc_read(int ram, int uncorrectable);
void mts_flush_done(void);
long long mts_flush_count(void);
long long mts_flush_lost(void);
int mts_int_status(void);
void mts_int_clear(int bits);
int mts_queue_head(int port, int traffic_class);
int mts_copy_taken(int handle);
int mts_descriptor_upset(int handle, int site, int bits);
long long mts_ram_single(int ram);
long long mts_ram_double(int ram);
int mts_flush_whole(int ram, int port, int traffic_class, int position);

static int passed;
static int failed;

#define CHECK(condition)                                           \
  do {                                                             \
    if (condition) {                                               \
      passed++;                                                    \
    } else {                                                       \
      failed++;                                                    \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #condition); \
    }                                                              \
  } while (0)

/* Bitwise CRC-32 (reflected, polynomial 0xEDB88320), independent of zlib */
static unsigned reference_crc(const unsigned char *bytes, int length) {
  unsigned crc = 0xffffffffu;
  for (int i = 0; i < length; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = crc & 1 ? (crc >> 1) ^ 0xedb88320u : crc >> 1;
  }
  return ~crc;
}

static int make_frame(unsigned char *frame, unsigned long long destination, int ctag, int pcp,
                      int ethertype, int length, int fill) {
  for (int i = 0; i < 6; i++) frame[i] = (unsigned char)(destination >> (40 - 8 * i));
  for (int i = 0; i < 6; i++) frame[6 + i] = (unsigned char)(0x02 + i);
  int offset = 12;
  if (ctag) {
    frame[12] = 0x81;
    frame[13] = 0x00;
    frame[14] = (unsigned char)(pcp << 5);
    frame[15] = 0x05;
    offset = 16;
  }
  frame[offset] = (unsigned char)(ethertype >> 8);
  frame[offset + 1] = (unsigned char)ethertype;
  for (int i = offset + 2; i < length - 4; i++) frame[i] = (unsigned char)(fill + i);
  unsigned fcs = reference_crc(frame, length - 4);
  for (int i = 0; i < 4; i++) frame[length - 4 + i] = (unsigned char)(fcs >> (8 * i));
  return length;
}

static int receive(int port, const unsigned char *frame, int length, long long now) {
  mts_rx_start(port);
  for (int i = 0; i < length; i++) mts_rx_byte(port, frame[i]);
  return mts_rx_end(port, 0, now);
}

static void drain(void) {
  for (int handle = mts_next_copy(); handle >= 0; handle = mts_next_copy()) mts_copy_retire(handle, 0);
}

/* PORT_CTRL.ENABLE resets to 0, so every test enables its ports as software does */
static void start_model(int variant) {
  mts_model_init(variant);
  for (int port = 0; port < MTS_MAX_PORTS; port++) mts_port_enable(port, 1);
}

static void test_crc(void) {
  const unsigned char check[] = "123456789";
  CHECK(mts_model_crc32(check, 9) == 0xcbf43926u);
  CHECK(reference_crc(check, 9) == 0xcbf43926u);

  unsigned char frame[2000];
  for (int length = 64; length <= 2000; length += 97) {
    make_frame(frame, 0xffffffffffffull, length & 1, 3, 0x0800, length, length);
    CHECK(mts_model_crc32(frame, length - 4) == reference_crc(frame, length - 4));
    /* CRC over a frame with its own FCS leaves the fixed residue */
    CHECK(mts_model_crc32(frame, length) == 0x2144df1cu);
  }
}

static void test_rtag(void) {
  unsigned char frame[2100];
  unsigned char out[2100];
  make_frame(frame, 0x0a0000000001ull, 0, 0, 0x1234, 100, 7);

  int length = mts_model_build_copy(frame, 100, MTS_RTAG_INSERT, 0xabcd, out);
  CHECK(length == 106);
  CHECK(out[12] == 0xf1 && out[13] == 0xc1 && out[14] == 0 && out[15] == 0);
  CHECK(out[16] == 0xab && out[17] == 0xcd && out[18] == 0x12 && out[19] == 0x34);
  CHECK(memcmp(out + 20, frame + 14, 82) == 0);
  CHECK(mts_model_crc32(out, length) == 0x2144df1cu);

  struct mts_header header;
  mts_model_parse(out, length - 4, &header);
  CHECK(header.rtag && header.rtag_offset == 12 && header.sequence == 0xabcd && header.ethertype == 0x1234);

  /* After the C-tag */
  make_frame(frame, 0x0a0000000001ull, 1, 5, 0x1234, 100, 7);
  length = mts_model_build_copy(frame, 100, MTS_RTAG_INSERT, 2, out);
  CHECK(length == 106 && out[12] == 0x81 && out[16] == 0xf1 && out[17] == 0xc1 && out[21] == 2);

  /* Strip back to the original */
  unsigned char back[2100];
  int stripped = mts_model_build_copy(out, length, MTS_RTAG_STRIP, 0, back);
  CHECK(stripped == 100 && memcmp(back, frame, 100) == 0);

  /* A minimum tagged frame stripped is padded back to 64 bytes with zeros */
  unsigned char small[64];
  make_frame(small, 0x0a0000000001ull, 0, 0, 0xf1c1, 64, 1);
  small[14] = small[15] = 0;
  small[16] = 0;
  small[17] = 9;
  small[18] = 0x12;
  small[19] = 0x34;
  unsigned fcs = reference_crc(small, 60);
  for (int i = 0; i < 4; i++) small[60 + i] = (unsigned char)(fcs >> (8 * i));
  stripped = mts_model_build_copy(small, 64, MTS_RTAG_STRIP, 0, back);
  CHECK(stripped == 64);
  CHECK(back[12] == 0x12 && back[13] == 0x34 && back[54] == 0 && back[59] == 0);
  CHECK(memcmp(back + 14, small + 20, 40) == 0);

  /* Largest frame grows to 2,006 bytes */
  make_frame(frame, 0x0a0000000001ull, 0, 0, 0x1234, 2000, 3);
  CHECK(mts_model_build_copy(frame, 2000, MTS_RTAG_INSERT, 1, out) == 2006);
}

static int make_sync(unsigned char *frame, int udp, int ctag, int sequence_id) {
  int length = udp ? 90 : 64 + 10;
  make_frame(frame, 0x011b19000000ull, ctag, 0, udp ? 0x0800 : 0x88f7, length, 0);
  int offset = ctag ? 18 : 14;
  int ptp = offset;
  if (udp) {
    memset(frame + offset, 0, 28);
    frame[offset] = 0x45;
    frame[offset + 9] = 17;
    frame[offset + 22] = 0x01;
    frame[offset + 23] = 0x3f;
    frame[offset + 26] = 0x5a;
    frame[offset + 27] = 0xa5;
    ptp = offset + 28;
  }
  memset(frame + ptp, 0, 34);
  frame[ptp] = 0x00;
  frame[ptp + 1] = 0x02;
  frame[ptp + 15] = 0x10;
  frame[ptp + 30] = (unsigned char)(sequence_id >> 8);
  frame[ptp + 31] = (unsigned char)sequence_id;
  unsigned fcs = reference_crc(frame, length - 4);
  for (int i = 0; i < 4; i++) frame[length - 4 + i] = (unsigned char)(fcs >> (8 * i));
  return length;
}

static void test_ptp(void) {
  unsigned char frame[200];
  unsigned char out[200];
  struct mts_header header;

  int length = make_sync(frame, 0, 0, 77);
  mts_model_parse(frame, length - 4, &header);
  CHECK(header.ptp_kind == MTS_PTP_L2 && header.correction_offset == 22 && header.ptp_sequence_id == 77);

  length = make_sync(frame, 0, 1, 78);
  mts_model_parse(frame, length - 4, &header);
  CHECK(header.correction_offset == 26 && header.ptp_message_type == 0);

  length = make_sync(frame, 1, 0, 79);
  mts_model_parse(frame, length - 4, &header);
  CHECK(header.ptp_kind == MTS_PTP_UDP && header.correction_offset == 50 && header.checksum_offset == 40);

  /* UDP checksum cleared, correction added in ns and 16 fraction bits */
  int size = mts_model_build_copy(frame, length, MTS_RTAG_KEEP, 0, out);
  CHECK(size == length && out[40] == 0 && out[41] == 0);
  uint64_t correction = mts_model_correction(0x100000000ull, 0x100000000ull + (1000ull << 16) + 5, 0, 0);
  CHECK(correction == (1000ull << 16) + 5);
  mts_model_apply_correction(out, size, 50, correction);
  CHECK(out[54] == 0x03 && out[55] == 0xe8 && out[56] == 0 && out[57] == 0x10 + 5);
  CHECK(mts_model_crc32(out, size) == 0x2144df1cu);

  /* Residence clock wraps at 2^32 ns */
  correction = mts_model_correction(0xffffff000000ull, 0x000001000000ull, 0, 0);
  CHECK(correction == 0x000002000000ull);
  correction = mts_model_correction(0x10000, 0x20000, 0x8000, 0x18000);
  CHECK(correction == 0x20000);

  /* messageType 8 (Follow_Up) is no event */
  frame[14] = 0x08;
  mts_model_parse(frame, 60, &header);
  CHECK(header.ptp_kind == MTS_PTP_NONE);
}

static void test_disabled(void) {
  unsigned char frame[100];
  mts_model_init(MTS_VARIANT_BUS);
  make_frame(frame, 0x0a0000000002ull, 0, 0, 0x0800, 64, 0);
  CHECK(receive(0, frame, 64, 0) == 0 && mts_counter(0, MTS_COUNT_RX_FRAMES) == 0);
  mts_port_enable(0, 1);
  CHECK(receive(0, frame, 64, 0) == 0 && mts_last_drop() == MTS_DROP_NO_DESTINATION);
  CHECK(mts_counter(0, MTS_COUNT_RX_FRAMES) == 1);

  /* A copy lost in a flush counts at its egress port */
  mts_port_enable(2, 1);
  CHECK(receive(0, frame, 64, 0) == 1);
  mts_copy_retire(mts_next_copy(), 2);
  CHECK(mts_counter(2, MTS_COUNT_DROP_BASE + MTS_DROP_FLUSH) == 1);
  CHECK(mts_counter(0, MTS_COUNT_DROP_BASE + MTS_DROP_FLUSH) == 0);
  CHECK(mts_free_cells() == MTS_CELLS);
}

static void test_forwarding(void) {
  unsigned char frame[2100];
  start_model(MTS_VARIANT_BUS);

  /* Set examples of the FDB hash */
  CHECK(mts_fdb_hash(0x0180c200000ell, 0) == 72);
  CHECK(mts_fdb_hash(0x001b21000001ll, 100) == 106);

  /* Miss: default mask without the ingress port */
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 64, 0);
  CHECK(receive(2, frame, 64, 0) == 7);
  int seen = 0;
  for (int handle = mts_next_copy(); handle >= 0; handle = mts_next_copy()) {
    const struct mts_copy *copy = mts_model_copy(handle);
    seen |= 1 << copy->egress;
    CHECK(copy->length == 64 && memcmp(copy->bytes, frame, 64) == 0 && copy->traffic_class == 0);
    mts_copy_retire(handle, 0);
  }
  CHECK(seen == 0xfb);

  /* Hit with the PCP map */
  CHECK(mts_fdb_insert(0x0a0000000005ll, 5, 0x10, 0, 0) == MTS_FDB_INSERTED);
  CHECK(mts_fdb_insert(0x0a0000000005ll, 5, 0x20, 0, 0) == MTS_FDB_UPDATED);
  mts_port_pcp_map(0, 6, 2);
  make_frame(frame, 0x0a0000000005ull, 1, 6, 0x0800, 128, 0);
  CHECK(receive(0, frame, 128, 0) == 1);
  int handle = mts_next_copy();
  CHECK(mts_model_copy(handle)->egress == 5 && mts_model_copy(handle)->traffic_class == 2);
  CHECK(mts_queue_used(5, 2) == 1);
  mts_copy_retire(handle, 0);
  CHECK(mts_queue_used(5, 2) == 0 && mts_free_cells() == MTS_CELLS);

  /* Ingress port only: no destination */
  mts_port_default(3, 0x08, 0, 0);
  make_frame(frame, 0x0a00000000ffull, 0, 0, 0x0800, 64, 0);
  CHECK(receive(3, frame, 64, 0) == 0 && mts_last_drop() == MTS_DROP_NO_DESTINATION);

  /* A fifth address in a full set is refused */
  int set = mts_fdb_hash(0x0a0000001000ll, 1);
  int inserted = 0;
  for (long long address = 0x0a0000001000ll; inserted < 5 && address < 0x0a0000100000ll; address++) {
    if (mts_fdb_hash(address, 1) != set) continue;
    int result = mts_fdb_insert(address, 1, 1, 0, 0);
    CHECK(result == (inserted < 4 ? MTS_FDB_INSERTED : MTS_FDB_SET_FULL));
    inserted++;
  }
  CHECK(inserted == 5);

  /* A disabled port leaves every destination set and drops its own frames uncounted */
  mts_port_enable(6, 0);
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 64, 0);
  CHECK(receive(0, frame, 64, 0) == 6);
  drain();
  CHECK(receive(6, frame, 64, 0) == 0 && mts_counter(6, MTS_COUNT_RX_FRAMES) == 0);
  mts_port_enable(6, 1);

  /* MAC status */
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 64, 0);
  frame[20] ^= 1;
  CHECK(receive(1, frame, 64, 0) == 0 && mts_last_drop() == MTS_DROP_FCS);
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 63, 0);
  CHECK(receive(1, frame, 63, 0) == 0 && mts_last_drop() == MTS_DROP_RUNT);
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 2001, 0);
  CHECK(receive(1, frame, 2001, 0) == 0 && mts_last_drop() == MTS_DROP_OVERSIZE);
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 64, 0);
  mts_rx_start(1);
  for (int i = 0; i < 64; i++) mts_rx_byte(1, frame[i]);
  CHECK(mts_rx_end(1, 1, 0) == 0 && mts_last_drop() == MTS_DROP_RECEIVE_ERROR);
  CHECK(mts_counter(1, MTS_COUNT_DROP_BASE + MTS_DROP_FCS) == 1);
  CHECK(mts_counter(1, MTS_COUNT_RX_FRAMES) == 4);
}

static void test_resources(void) {
  unsigned char frame[2100];
  start_model(MTS_VARIANT_BUS);
  mts_fdb_insert(0x0a0000000007ll, 0, 0x80, 0, 0);
  make_frame(frame, 0x0a0000000007ull, 0, 0, 0x0800, 1500, 0);

  /* Queue depth: the 33rd frame into one queue finds no room */
  for (int i = 0; i < 32; i++) CHECK(receive(0, frame, 1500, 0) == 1);
  CHECK(receive(0, frame, 1500, 0) == 0 && mts_last_drop() == MTS_DROP_NO_DESTINATION);
  CHECK(mts_queue_drops(7, 0) == 1);
  CHECK(mts_free_cells() == MTS_CELLS - 32 * 24);
  drain();
  CHECK(mts_free_cells() == MTS_CELLS);

  /* Quota truncation comes before the destination set */
  mts_port_quota(1, 50);
  CHECK(receive(1, frame, 1500, 0) == 1);
  CHECK(receive(1, frame, 1500, 0) == 1);
  CHECK(receive(1, frame, 1500, 0) == 0 && mts_last_drop() == MTS_DROP_QUOTA);
  drain();

  /* Buffer exhaustion */
  for (int c = 0; c < 8; c++) mts_queue_limit(7, c, 32);
  int admitted = 0;
  for (int i = 0; i < 64; i++) {
    make_frame(frame, 0x0a0000000007ull, 1, i & 7, 0x0800, 2000, i);
    admitted += receive(2 + (i & 3), frame, 2000, 0) > 0;
  }
  CHECK(admitted == MTS_CELLS / 32);
  CHECK(mts_counter(2, MTS_COUNT_DROP_BASE + MTS_DROP_BUFFER_FULL) > 0);
  drain();
  CHECK(mts_free_cells() == MTS_CELLS);

  /* Replicated copies free the cells after the last one */
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 200, 0);
  CHECK(receive(0, frame, 200, 0) == 7);
  int handles[7];
  for (int i = 0; i < 7; i++) handles[i] = mts_next_copy();
  for (int i = 0; i < 6; i++) mts_copy_retire(handles[i], i == 3 ? 1 : 0);
  CHECK(mts_free_cells() == MTS_CELLS - 4);
  mts_copy_retire(handles[6], 0);
  CHECK(mts_free_cells() == MTS_CELLS);
  CHECK(mts_counter(4, MTS_COUNT_DROP_BASE + MTS_DROP_LINK_DOWN) == 1);
}

static int tagged(unsigned char *frame, int sequence) {
  make_frame(frame, 0x0a0000000009ull, 0, 0, 0xf1c1, 80, sequence);
  frame[14] = frame[15] = 0;
  frame[16] = (unsigned char)(sequence >> 8);
  frame[17] = (unsigned char)sequence;
  unsigned fcs = reference_crc(frame, 76);
  for (int i = 0; i < 4; i++) frame[76 + i] = (unsigned char)(fcs >> (8 * i));
  return 80;
}

static void test_frer(void) {
  unsigned char frame[2100];
  start_model(MTS_VARIANT_BUS);
  mts_fdb_insert(0x0a0000000009ll, 0, 0x03, 1, 4);
  mts_stream_config(4, 0, 1, MTS_RECOVERY_VECTOR, 8, 10, 0x01);

  /* After init the entry reads as after a RESET: 0 is taken as the first, 9 is rogue and discarded */
  tagged(frame, 0);
  CHECK(receive(2, frame, 80, 0) == 2);
  tagged(frame, 9);
  CHECK(receive(2, frame, 80, 0) == 0);
  CHECK(mts_stream_counter(4, MTS_STREAM_OUT_OF_ORDER) == 0 && mts_stream_counter(4, MTS_STREAM_ROGUE) == 1);
  CHECK(mts_stream_counter(4, MTS_STREAM_DISCARDED) == 1);
  drain();
  mts_stream_reset(4);

  /* Vector recovery: take any, duplicate, out of order, rogue */
  int sequences[] = {10, 10, 12, 11, 11, 9, 30, 13, 5};
  int expect[] = {1, 0, 1, 1, 0, 1, 0, 1, 0};
  for (int i = 0; i < 9; i++) {
    tagged(frame, sequences[i]);
    int copies = receive(2, frame, 80, (100ll + i) << 20);
    CHECK(copies == (expect[i] ? 2 : 0));
    if (!expect[i]) CHECK(mts_last_drop() == MTS_DROP_FRER);
  }
  CHECK(mts_stream_counter(4, MTS_STREAM_PASSED) == 5);
  CHECK(mts_stream_counter(4, MTS_STREAM_DISCARDED) == 4);
  CHECK(mts_stream_counter(4, MTS_STREAM_ROGUE) == 2);
  CHECK(mts_stream_counter(4, MTS_STREAM_OUT_OF_ORDER) == 3);

  /* Egress mask: port 0 keeps the R-TAG, port 1 gets it stripped */
  int handle = mts_next_copy();
  CHECK(mts_model_copy(handle)->egress == 0 && mts_model_copy(handle)->length == 80);
  handle = mts_next_copy();
  CHECK(mts_model_copy(handle)->egress == 1 && mts_model_copy(handle)->length == 74);
  drain();

  /* Reset timeout: a frame past it is taken whatever its number */
  tagged(frame, 13);
  CHECK(receive(2, frame, 80, 5000ll << 20) == 2);
  CHECK(mts_stream_counter(4, MTS_STREAM_RESETS) == 1);
  drain();

  /* The timeout resets recovery once exactly STREAM_TIMEOUT units have passed */
  tagged(frame, 13);
  CHECK(receive(2, frame, 80, 5009ll << 20) == 0);
  CHECK(receive(2, frame, 80, 5010ll << 20) == 2);
  CHECK(mts_stream_counter(4, MTS_STREAM_RESETS) == 2);
  drain();

  /* Match recovery */
  mts_stream_config(4, 0, 1, MTS_RECOVERY_MATCH, 8, 0, 0x03);
  tagged(frame, 13);
  CHECK(receive(2, frame, 80, 5001ll << 20) == 0);
  tagged(frame, 200);
  CHECK(receive(2, frame, 80, 5002ll << 20) == 2);
  CHECK(mts_stream_counter(4, MTS_STREAM_OUT_OF_ORDER) == 4);
  drain();

  /* A copy truncated by its quota never reaches recovery */
  mts_port_quota(3, 1);
  tagged(frame, 201);
  frame[70] = 0;
  make_frame(frame, 0x0a0000000009ull, 0, 0, 0xf1c1, 200, 0);
  frame[14] = frame[15] = 0;
  frame[16] = 0;
  frame[17] = 201;
  unsigned fcs = reference_crc(frame, 196);
  for (int i = 0; i < 4; i++) frame[196 + i] = (unsigned char)(fcs >> (8 * i));
  CHECK(receive(3, frame, 200, 5003) == 0 && mts_last_drop() == MTS_DROP_QUOTA);
  CHECK(receive(2, frame, 200, 5004) == 2);
  drain();

  /* Match keeps no history, so after a WRITE to vector alone 201 again is discarded by its delta */
  mts_stream_reset(4);
  CHECK(receive(2, frame, 200, 5005) == 2);
  mts_stream_config(4, 0, 1, MTS_RECOVERY_VECTOR, 8, 0, 0x03);
  CHECK(receive(2, frame, 200, 5005) == 0 && mts_last_drop() == MTS_DROP_FRER);
  tagged(frame, 202);
  CHECK(receive(2, frame, 80, 5005) == 2);
  tagged(frame, 200);
  CHECK(receive(2, frame, 80, 5005) == 2);
  CHECK(mts_stream_counter(4, MTS_STREAM_PASSED) == 3 && mts_stream_counter(4, MTS_STREAM_DISCARDED) == 1);
  drain();

  /* Generation numbers untagged frames and inserts on the masked ports */
  mts_fdb_insert(0x0a000000000all, 0, 0x06, 1, 5);
  mts_stream_config(5, 1, 0, MTS_RECOVERY_VECTOR, 8, 0, 0x02);
  for (int i = 0; i < 3; i++) {
    make_frame(frame, 0x0a000000000aull, 0, 0, 0x0800, 64, i);
    CHECK(receive(0, frame, 64, 0) == 2);
    handle = mts_next_copy();
    const struct mts_copy *copy = mts_model_copy(handle);
    CHECK(copy->egress == 1 && copy->length == 70 && copy->bytes[12] == 0xf1 && copy->bytes[17] == i);
    mts_copy_retire(handle, 0);
    handle = mts_next_copy();
    CHECK(mts_model_copy(handle)->egress == 2 && mts_model_copy(handle)->length == 64);
    mts_copy_retire(handle, 0);
  }

  /* A WRITE from match to vector keeps the state, and a copy of RecovSeqNum is still discarded */
  mts_stream_reset(4);
  mts_stream_config(4, 0, 1, MTS_RECOVERY_MATCH, 8, 0, 0x03);
  for (int sequence = 10; sequence < 13; sequence++) {
    tagged(frame, sequence);
    CHECK(receive(2, frame, 80, 6000ll << 20) == 2);
  }
  drain();
  mts_stream_config(4, 0, 1, MTS_RECOVERY_VECTOR, 8, 0, 0x03);
  tagged(frame, 12);
  CHECK(receive(2, frame, 80, 6001ll << 20) == 0 && mts_last_drop() == MTS_DROP_FRER);
  CHECK(mts_stream_counter(4, MTS_STREAM_PASSED) == 3);
  CHECK(mts_stream_counter(4, MTS_STREAM_DISCARDED) == 1);
  drain();
}

static void test_stamps(void) {
  unsigned char frame[200];
  start_model(MTS_VARIANT_BUS);
  mts_fdb_insert(0x011b19000000ll, 0, 0x02, 0, 0);
  for (int i = 0; i < 6; i++) {
    int length = make_sync(frame, i & 1, 0, 100 + i);
    CHECK(receive(0, frame, length, 0) == 1);
  }
  int message;
  int sequence;
  for (int i = 0; i < 4; i++) CHECK(mts_stamp_pop(0, 0, &message, &sequence) && sequence == 100 + i);
  CHECK(!mts_stamp_pop(0, 0, &message, &sequence));
  drain();
  CHECK(mts_stamp_pop(1, 1, &message, &sequence) && sequence == 100 && message == 0);
}

static void test_gates(void) {
  mts_gate_clear();
  CHECK(mts_gate_check(0, 0, 12345, 12000, 100, 0) == 0);

  /* Class 0 open through seven 5 us entries, class 7 in the eighth */
  for (int i = 0; i < 7; i++) mts_gate_entry(1, i, 0x01, 5000);
  mts_gate_entry(1, 7, 0x80, 5000);
  mts_gate_admin(1, 0, 40000, 8);
  mts_gate_activate(1, 0);
  long long wire = (1518 + 20) * 8;
  CHECK(mts_gate_check(1, 0, 0, wire, 200, 0) == 0);
  CHECK(mts_gate_check(1, 0, 35000 - wire - 200, wire, 200, 0) == 0);
  CHECK(mts_gate_check(1, 0, 35000 - wire - 199, wire, 200, 0) == 2);
  CHECK(mts_gate_check(1, 0, 36000, 800, 0, 0) == 1);
  CHECK(mts_gate_earliest(1, 0, 30000, wire + 200, 200000) == 40000);
  CHECK(mts_gate_earliest(1, 7, 1000, 800, 200000) == 35000);
  CHECK(mts_gate_earliest(1, 7, 1000, 6000, 200000) == -1);

  /* List shorter than its cycle holds the last entry */
  mts_gate_entry(2, 0, 0x02, 1000);
  mts_gate_entry(2, 1, 0x04, 1000);
  mts_gate_admin(2, 100, 10000, 2);
  mts_gate_activate(2, mts_gate_change_time(100, 10000, 25000));
  CHECK(mts_gate_check(2, 2, 20000, 8000, 0, 0) == 0);
  CHECK(mts_gate_check(2, 2, 30101, 800, 0, 0) == 1);
  CHECK(mts_gate_check(2, 2, 31100, 9000, 0, 0) == 0);
  CHECK(mts_gate_check(2, 1, 30100, 1000, 0, 0) == 0);
  CHECK(mts_gate_check(2, 1, 30100, 1001, 0, 0) == 2);
  CHECK(mts_gate_earliest(2, 1, 30200, 1000, 100000) == 40100);

  /* Hold of the specification's example: set in entries 3 and 0, clear in 1 and 2 */
  static const int ops[4] = {0, 2, 0, 1};
  for (int i = 0; i < 4; i++) {
    mts_gate_entry(3, i, 0xff, 3000);
    mts_gate_entry_op(3, i, ops[i]);
  }
  mts_gate_admin(3, 0, 12000, 4);
  mts_gate_activate(3, 12000);
  CHECK(!mts_gate_hold(3, 11999));
  CHECK(mts_gate_hold(3, 12000) && !mts_gate_hold(3, 15000) && !mts_gate_hold(3, 20999));
  CHECK(mts_gate_hold(3, 21000) && mts_gate_hold(3, 26999) && !mts_gate_hold(3, 27000));
  CHECK(mts_gate_next_hold(3, 13000, 100000) == 21000);
  CHECK(mts_gate_next_hold(3, 22000, 100000) == 33000);
  CHECK(mts_gate_hold_since(3, 25000, 100000) == 21000);
  CHECK(mts_gate_hold_since(3, 16000, 100000) == -1);
  CHECK(mts_gate_hold_count(3, 0, 12000) == 1 && mts_gate_hold_count(3, 0, 33000) == 3);

  /* A list without hold or release operations never holds */
  mts_gate_entry(4, 0, 0xff, 1000);
  mts_gate_entry_op(4, 0, 3);
  mts_gate_admin(4, 0, 1000, 1);
  mts_gate_activate(4, 0);
  CHECK(!mts_gate_hold(4, 500) && mts_gate_next_hold(4, 0, 100000) == -1);

  /* The last old cycle extended to the change time runs the list on past the cycle time. With a
     cycle of 562 and an extension of 1,542, a change 1,735 after the cycle start at 5,620 ends
     that cycle: entry 1 (class 2 open) runs from 6,504 to the change at 7,355. */
  mts_gate_entry(5, 0, 0x8a, 884);
  mts_gate_entry(5, 1, 0x7c, 290);
  mts_gate_admin(5, 0, 562, 2);
  mts_gate_extension(5, 1542);
  mts_gate_activate(5, 0);
  mts_gate_entry(5, 0, 0x01, 5000);
  mts_gate_admin(5, 7355, 5000, 1);
  mts_gate_activate(5, 7355);
  CHECK(!mts_gate_open(5, 2, 5061) && mts_gate_open(5, 1, 5061));
  CHECK(!mts_gate_open(5, 2, 5620) && !mts_gate_open(5, 2, 6503) && mts_gate_open(5, 7, 6503));
  CHECK(mts_gate_open(5, 2, 6504) && mts_gate_open(5, 2, 7354) && !mts_gate_open(5, 1, 7000));
  CHECK(!mts_gate_open(5, 2, 7355) && mts_gate_open(5, 0, 7355));
  CHECK(mts_gate_check(5, 2, 6504, 800, 0, 0) == 0 && mts_gate_check(5, 2, 6504, 852, 0, 0) == 2);

  /* Without the extension the same change cuts the cycle that holds it */
  mts_gate_entry(6, 0, 0x8a, 884);
  mts_gate_entry(6, 1, 0x7c, 290);
  mts_gate_admin(6, 0, 562, 2);
  mts_gate_activate(6, 0);
  mts_gate_entry(6, 0, 0x01, 5000);
  mts_gate_admin(6, 7355, 5000, 1);
  mts_gate_activate(6, 7355);
  CHECK(!mts_gate_open(6, 2, 6504) && !mts_gate_open(6, 2, 7354) && mts_gate_open(6, 7, 7306));
}

/* Uncorrectable FDB and stream entries, frames cut by a flush, and the error interrupts */
static void test_uncorrectable(void) {
  unsigned char frame[2100];
  start_model(MTS_VARIANT_BUS);

  /* A bad FDB way misses, the frame floods, and a new INSERT takes the way again */
  mts_fdb_insert(0x0a0000000009ll, 0, 0x02, 0, 0);
  mts_fdb_poison(0x0a0000000009ll, 0);
  mts_ecc_read(MTS_RAM_FDB, 1);
  make_frame(frame, 0x0a0000000009ull, 0, 0, 0x0800, 100, 1);
  CHECK(receive(0, frame, 100, 0) == 7);
  drain();
  CHECK(mts_fdb_insert(0x0a0000000009ll, 0, 0x02, 0, 0) == MTS_FDB_INSERTED);
  CHECK(receive(0, frame, 100, 0) == 1);
  drain();
  CHECK(mts_ram_double(MTS_RAM_FDB) == 1 && mts_int_status() == 0x2);

  /* A bad stream entry is no stream: neither recovered nor stripped */
  mts_fdb_insert(0x0a0000000007ll, 0, 0x06, 1, 3);
  mts_stream_config(3, 0, 1, MTS_RECOVERY_VECTOR, 8, 0, 0x00);
  mts_stream_poison(3);
  tagged(frame, 0);
  frame[5] = 0x07;
  unsigned fcs = reference_crc(frame, 76);
  for (int i = 0; i < 4; i++) frame[76 + i] = (unsigned char)(fcs >> (8 * i));
  for (int i = 0; i < 2; i++) {
    CHECK(receive(0, frame, 80, 0) == 2);
    int handle = mts_next_copy();
    CHECK(mts_model_copy(handle)->length == 80 && mts_model_copy(handle)->rtag_action == MTS_RTAG_KEEP);
    mts_copy_retire(handle, 0);
    drain();
  }
  CHECK(mts_stream_counter(3, MTS_STREAM_PASSED) == 0);

  /* RESET leaves it bad, WRITE repairs it with the state of a RESET */
  mts_stream_reset(3);
  CHECK(mts_stream_uncorrectable(3));
  mts_stream_config(3, 0, 1, MTS_RECOVERY_VECTOR, 8, 0, 0x00);
  CHECK(!mts_stream_uncorrectable(3));
  CHECK(receive(0, frame, 80, 0) == 2);
  int stripped = mts_next_copy();
  CHECK(mts_model_copy(stripped)->length == 74);
  mts_copy_retire(stripped, 0);
  CHECK(receive(0, frame, 80, 0) == 0 && mts_last_drop() == MTS_DROP_FRER);
  CHECK(mts_stream_counter(3, MTS_STREAM_PASSED) == 1 && mts_stream_counter(3, MTS_STREAM_DISCARDED) == 1);
  drain();

  /* A buffer read error aborts the copy, which still counts in TX_FRAMES */
  make_frame(frame, 0x0a0000000009ull, 0, 0, 0x0800, 300, 2);
  CHECK(receive(0, frame, 300, 0) == 1);
  mts_ecc_read(MTS_RAM_BUFFER, 1);
  mts_copy_retire(mts_next_copy(), 3);
  CHECK(mts_counter(1, MTS_COUNT_DROP_BASE + MTS_DROP_UNCORRECTABLE) == 1);
  CHECK(mts_counter(1, MTS_COUNT_TX_FRAMES) == 6);

  /* A flush: one frame cut under reception, two copies lost from the queues */
  mts_int_clear(0x7);
  CHECK(receive(2, frame, 300, 0) == 1);
  make_frame(frame, 0xffffffffffffull, 0, 0, 0x0800, 1000, 3);
  mts_rx_start(3);
  for (int i = 0; i < 1000; i++) mts_rx_byte(3, frame[i]);
  mts_rx_flushed(3);
  mts_ecc_read(MTS_RAM_DESCRIPTOR, 1);
  mts_copy_retire(mts_next_copy(), 2);
  mts_flush_done();
  CHECK(mts_counter(3, MTS_COUNT_DROP_BASE + MTS_DROP_FLUSH) == 1);
  CHECK(mts_counter(3, MTS_COUNT_RX_FRAMES) == 1 && mts_counter(3, MTS_COUNT_RX_BYTES) == 1000);
  CHECK(mts_counter(1, MTS_COUNT_DROP_BASE + MTS_DROP_FLUSH) == 1);
  CHECK(mts_flush_count() == 1 && mts_flush_lost() == 2 && mts_free_cells() == MTS_CELLS);
  CHECK(mts_int_status() == 0x6);
}

/* Descriptor reads with protected heads: one count per take, for the worse of its words */
static void test_descriptors(void) {
  unsigned char frame[128];
  int handle[4];
  start_model(MTS_VARIANT_BUS);
  mts_fdb_insert(0x0a0000000002ll, 0, 1 << 1, 0, 0);
  for (int i = 0; i < 3; i++) {
    make_frame(frame, 0x0a0000000002ull, 0, 0, 0x88b5, 100 + i, i);
    CHECK(receive(0, frame, 100 + i, 0) == 1);
    handle[i] = mts_next_copy();
  }
  CHECK(mts_queue_head(1, 0) == handle[0]);

  /* Head and ring word of a copy from an empty queue count once, a ring word before its refill
     counts, and one after its refill never does */
  CHECK(mts_descriptor_upset(handle[0], MTS_DESCRIPTOR_HEAD, 1) == 0);
  CHECK(mts_descriptor_upset(handle[0], MTS_DESCRIPTOR_RING, 1) == 0);
  CHECK(mts_descriptor_upset(handle[1], MTS_DESCRIPTOR_RING, 1) == 0);
  CHECK(mts_copy_taken(handle[0]) == 1);
  mts_copy_retire(handle[0], 0);
  CHECK(mts_ram_single(MTS_RAM_DESCRIPTOR) == 1);
  CHECK(mts_queue_head(1, 0) == handle[1]);
  mts_copy_retire(handle[1], 0);
  CHECK(mts_ram_single(MTS_RAM_DESCRIPTOR) == 2);
  CHECK(mts_queue_head(1, 0) == handle[2]);
  CHECK(mts_descriptor_upset(handle[2], MTS_DESCRIPTOR_RING, 1) == 0);
  mts_copy_retire(handle[2], 0);
  CHECK(mts_ram_single(MTS_RAM_DESCRIPTOR) == 2 && mts_queue_head(1, 0) == -1);

  /* Copies left whole by a flush of an error in the third of five held copies */
  for (int i = 0; i < 5; i++) {
    make_frame(frame, 0x0a0000000002ull, 0, 0, 0x88b5, 100, 16 + i);
    CHECK(receive(0, frame, 100, 0) == 1);
  }
  CHECK(mts_flush_whole(MTS_RAM_LINK, 1, 0, 2) == 2);
  CHECK(mts_flush_whole(MTS_RAM_FRAME_INFO, 1, 0, 2) == 2);
  CHECK(mts_flush_whole(MTS_RAM_REFCOUNT, 1, 0, 2) == 3);
  CHECK(mts_flush_whole(MTS_RAM_DESCRIPTOR, 1, 0, 2) == 1);
  CHECK(mts_flush_whole(MTS_RAM_DESCRIPTOR, 1, 0, 0) == 0);
  CHECK(mts_flush_whole(MTS_RAM_BUFFER, 1, 0, 2) == -1);
  CHECK(mts_flush_whole(MTS_RAM_LINK, 1, 0, 5) == -1);
  drain();

  /* Two bits in one head count one uncorrectable error at once, and the flush reads nothing */
  make_frame(frame, 0x0a0000000002ull, 0, 0, 0x88b5, 64, 9);
  CHECK(receive(0, frame, 64, 0) == 1);
  handle[3] = mts_next_copy();
  CHECK(mts_descriptor_upset(handle[3], MTS_DESCRIPTOR_HEAD, 1) == 0);
  CHECK(mts_descriptor_upset(handle[3], MTS_DESCRIPTOR_HEAD, 1) == 1);
  CHECK(mts_ram_double(MTS_RAM_DESCRIPTOR) == 1);
  mts_copy_retire(handle[3], 2);
  CHECK(mts_ram_double(MTS_RAM_DESCRIPTOR) == 1 && mts_ram_single(MTS_RAM_DESCRIPTOR) == 2);
  CHECK(mts_counter(1, MTS_COUNT_DROP_BASE + MTS_DROP_FLUSH) == 1 && mts_free_cells() == MTS_CELLS);
}

/* MAC merge line format, from the tables of Frame preemption */
static int encoded_packets;

static void encode(int length, int kind, int frame_count, int first_frag, const int *cuts, int cut_count,
                   int bad_fcs) {
  mts_mm_enc_clear();
  for (int i = 0; i < length - 4; i++) mts_mm_enc_byte((i * 7 + 3) & 0xff);
  for (int i = 0; i < cut_count; i++) mts_mm_enc_cut(cuts[i]);
  encoded_packets = mts_mm_enc_build(kind, frame_count, first_frag, bad_fcs);
}

static void feed_line(int line, int packet, int skip_preamble) {
  for (int i = skip_preamble; i < mts_mm_enc_length(packet); i++) mts_mm_line_octet(line, mts_mm_enc_octet(packet, i));
}

/* An mPacket sent aborted: its last four octets inverted */
static void feed_line_inverted(int line, int packet) {
  int length = mts_mm_enc_length(packet);
  for (int i = 0; i < length; i++)
    mts_mm_line_octet(line, mts_mm_enc_octet(packet, i) ^ (i >= length - 4 ? 0xff : 0));
}

static void feed_rx(int rx, int packet) {
  for (int i = 0; i < mts_mm_enc_length(packet); i++) mts_mm_rx_octet(rx, mts_mm_enc_octet(packet, i));
}

static void test_merge_format(void) {
  /* mCRC of the check string: 0xCBF43926 ^ 0xFFFF0000, least significant octet first */
  CHECK(mts_mm_mcrc((const uint8_t *)"123456789", 9) == 0x340B3926u);

  int index;
  CHECK(mts_mm_smd(MTS_MM_START, 2) == 0x7F && mts_mm_smd(MTS_MM_CONTINUE, 3) == 0x2A);
  CHECK(mts_mm_smd(MTS_MM_VERIFY, 0) == 0x07 && mts_mm_smd(MTS_MM_RESPOND, 0) == 0x19);
  CHECK(mts_mm_frag_octet(1) == 0x4C && mts_mm_frag_octet(5) == 0x4C);
  CHECK(mts_mm_decode_smd(0xB3, &index) == MTS_MM_START && index == 3);
  CHECK(mts_mm_decode_smd(0x52, &index) == MTS_MM_CONTINUE && index == 1);
  CHECK(mts_mm_decode_smd(0xD5, &index) == MTS_MM_EXPRESS);
  CHECK(mts_mm_decode_smd(0x55, &index) == MTS_MM_UNKNOWN && mts_mm_decode_frag(0x61) == -1);

  /* Sizes: 60 octets at a = 0, 252 at a = 3, nothing of 123 octets is cut at a = 0 */
  CHECK(mts_mm_min_fragment(0) == 60 && mts_mm_min_fragment(3) == 252);
  CHECK(mts_mm_cut_allowed(124, 0, 60, 0) && !mts_mm_cut_allowed(123, 0, 60, 0));
  CHECK(!mts_mm_cut_allowed(124, 0, 59, 0) && !mts_mm_cut_allowed(124, 0, 61, 0));
  CHECK(mts_mm_cut_allowed(1000, 0, 252, 3) && !mts_mm_cut_allowed(1000, 0, 251, 3));
  CHECK(mts_mm_cut_allowed(1000, 300, 560, 1) && !mts_mm_cut_allowed(1000, 300, 420, 1));

  /* Blocking bound in octet times */
  CHECK(mts_mm_blocking_bound(0, 0) == 143 && mts_mm_blocking_bound(0, 3) == 335);
  CHECK(mts_mm_blocking_bound(1, 0) == 144 && mts_mm_blocking_bound(1, 1) == 208);
  CHECK(mts_mm_blocking_bound(1, 3) == 336);

  /* A 200-octet frame cut after 60 and 130 octets */
  int cuts[2] = {60, 130};
  encode(200, MTS_MM_START, 2, 0, cuts, 2, 0);
  CHECK(encoded_packets == 3);
  CHECK(mts_mm_enc_length(0) == 72 && mts_mm_enc_length(1) == 82 && mts_mm_enc_length(2) == 78);
  CHECK(mts_mm_enc_octet(0, 6) == 0x55 && mts_mm_enc_octet(0, 7) == 0x7F);
  CHECK(mts_mm_enc_octet(1, 5) == 0x55 && mts_mm_enc_octet(1, 6) == 0x9E && mts_mm_enc_octet(1, 7) == 0xE6);
  CHECK(mts_mm_enc_octet(2, 6) == 0x9E && mts_mm_enc_octet(2, 7) == 0x4C);
  CHECK(mts_mm_enc_octet(0, 8) == 3 && mts_mm_enc_octet(1, 8) == ((60 * 7 + 3) & 0xff));

  /* Verify mPacket: 7 preamble octets, SMD-V, 60 zeros and the mCRC */
  encode(64, MTS_MM_VERIFY, 0, 0, NULL, 0, 0);
  CHECK(encoded_packets == 1 && mts_mm_enc_length(0) == 72 && mts_mm_enc_octet(0, 7) == 0x07);
  CHECK(mts_mm_enc_octet(0, 67) == 0x00);
}

static void test_merge_line(void) {
  int line = mts_mm_line_open(0);
  int stream, length, status, fragments;
  long long start;
  int cuts[2] = {60, 130};

  /* Good cut frame, then an express frame, then frame count 1 */
  encode(200, MTS_MM_START, 0, 0, cuts, 2, 0);
  for (int i = 0; i < 3; i++) {
    feed_line(line, i, 0);
    CHECK(mts_mm_line_packet(line, 100 * i, i ? 12 : -1, 0) == 0);
  }
  CHECK(mts_mm_line_frames(line) == 1);
  CHECK(mts_mm_line_frame_info(line, &stream, &length, &status, &fragments, &start) == 1);
  CHECK(stream == MTS_MM_STREAM_PREEMPTIBLE && length == 200 && status == MTS_MM_OK && fragments == 3);
  CHECK(mts_mm_line_frame_byte(line, 130) == ((130 * 7 + 3) & 0xff));
  mts_mm_line_frame_pop(line);
  encode(64, MTS_MM_EXPRESS, 0, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 400, 12, 0) == 0 && mts_mm_line_kind(line) == MTS_MM_EXPRESS);
  mts_mm_line_frame_pop(line);
  encode(100, MTS_MM_START, 1, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 500, 12, 0) == 0 && mts_mm_line_end(line) == MTS_MM_END_FCS);
  mts_mm_line_frame_pop(line);

  /* Frame count 3 where 2 is due, and a gap of 11 octets */
  encode(100, MTS_MM_START, 3, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 600, 11, 0) == (MTS_MM_BAD_FRAME_COUNT | MTS_MM_SHORT_GAP));
  mts_mm_line_frame_pop(line);

  /* Cut one octet early, then one octet too late for the remainder */
  int early[1] = {59};
  encode(200, MTS_MM_START, 0, 0, early, 1, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 700, 12, 0) == MTS_MM_SHORT_FRAGMENT);
  feed_line(line, 1, 0);
  CHECK(mts_mm_line_packet(line, 800, 12, 0) == 0);
  mts_mm_line_frame_pop(line);
  int late[1] = {137};
  encode(200, MTS_MM_START, 1, 0, late, 1, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 900, 12, 0) == 0 && mts_mm_line_assembling(line));
  feed_line(line, 1, 0);
  CHECK(mts_mm_line_packet(line, 1000, 12, 0) == MTS_MM_SHORT_REMAINDER);
  mts_mm_line_frame_pop(line);

  /* At a = 1 the first fragment needs 124 octets */
  mts_mm_line_frag_size(line, 1);
  int at_one[1] = {123};
  encode(300, MTS_MM_START, 2, 0, at_one, 1, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 1100, 12, 0) == MTS_MM_SHORT_FRAGMENT);
  feed_line(line, 1, 0);
  CHECK(mts_mm_line_packet(line, 1200, 12, 0) == 0);
  mts_mm_line_frame_pop(line);
  mts_mm_line_frag_size(line, 0);

  /* Wrong fragment count, a verify inside a frame, a bad mCRC and a continuation without start */
  encode(200, MTS_MM_START, 3, 0, cuts, 2, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 1300, 12, 0) == 0);
  encode(64, MTS_MM_VERIFY, 0, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 1400, 12, 0) == MTS_MM_INSIDE_FRAME);
  encode(200, MTS_MM_START, 3, 1, cuts, 2, 0);
  feed_line(line, 1, 0);
  CHECK(mts_mm_line_packet(line, 1500, 12, 0) == MTS_MM_BAD_FRAG_COUNT);
  encode(200, MTS_MM_START, 3, 0, cuts, 2, 0);
  feed_line(line, 2, 0);
  mts_mm_line_packet(line, 1600, 12, 0);
  mts_mm_line_frame_pop(line);
  encode(200, MTS_MM_START, 0, 0, cuts, 2, 0);
  feed_line(line, 0, 0);
  mts_mm_line_octet(line, 0);
  CHECK(mts_mm_line_packet(line, 1700, 12, 0) == MTS_MM_BAD_CRC && !mts_mm_line_assembling(line));
  mts_mm_line_frame_pop(line);
  feed_line(line, 1, 0);
  CHECK(mts_mm_line_packet(line, 1800, 12, 0) == MTS_MM_NO_START);

  /* Short preamble, unknown SMD, and a frame count from 0 after a reset */
  encode(100, MTS_MM_START, 1, 0, NULL, 0, 0);
  feed_line(line, 0, 1);
  CHECK(mts_mm_line_packet(line, 1900, 12, 0) == MTS_MM_BAD_PREAMBLE);
  mts_mm_line_frame_pop(line);
  for (int i = 0; i < 7; i++) mts_mm_line_octet(line, 0x55);
  mts_mm_line_octet(line, 0x33);
  CHECK(mts_mm_line_packet(line, 2000, 12, 0) == MTS_MM_BAD_SMD);
  mts_mm_line_reset(line);
  encode(100, MTS_MM_START, 0, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2100, -1, 0) == 0);
  mts_mm_line_frame_pop(line);

  /* Aborted copies: the inverted FCS of the octets sent, after a cut a short last continuation */
  encode(100, MTS_MM_START, 1, 0, NULL, 0, 0);
  feed_line_inverted(line, 0);
  CHECK(mts_mm_line_packet(line, 2200, 12, 1) == 0 && !mts_mm_line_assembling(line));
  CHECK(mts_mm_line_frame_info(line, &stream, &length, &status, &fragments, &start) == 1);
  CHECK(length == 100 && status == MTS_MM_FCS_ERROR);
  mts_mm_line_frame_pop(line);
  encode(200, MTS_MM_START, 2, 0, late, 1, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2300, 12, 0) == 0);
  feed_line_inverted(line, 1);
  CHECK(mts_mm_line_packet(line, 2400, 12, 1) == 0);
  mts_mm_line_frame_pop(line);
  encode(64, MTS_MM_EXPRESS, 0, 0, NULL, 0, 0);
  feed_line_inverted(line, 0);
  CHECK(mts_mm_line_packet(line, 2500, 12, 1) == 0);
  mts_mm_line_frame_pop(line);

  /* Not allowed: an aborted mPacket with the good FCS, another bad CRC or an mCRC, and the
     inverted FCS or a short remainder without the abort */
  encode(100, MTS_MM_START, 3, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2600, 12, 1) == MTS_MM_BAD_CRC);
  mts_mm_line_frame_pop(line);
  encode(100, MTS_MM_START, 0, 0, NULL, 0, 1);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2700, 12, 1) == MTS_MM_BAD_CRC);
  mts_mm_line_frame_pop(line);
  encode(200, MTS_MM_START, 1, 0, cuts, 2, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2800, 12, 1) == MTS_MM_BAD_CRC && !mts_mm_line_assembling(line));
  mts_mm_line_frame_pop(line);
  encode(64, MTS_MM_EXPRESS, 0, 0, NULL, 0, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 2900, 12, 1) == MTS_MM_BAD_CRC);
  mts_mm_line_frame_pop(line);
  encode(100, MTS_MM_START, 2, 0, NULL, 0, 0);
  feed_line_inverted(line, 0);
  CHECK(mts_mm_line_packet(line, 3000, 12, 0) == MTS_MM_BAD_CRC);
  mts_mm_line_frame_pop(line);
  encode(200, MTS_MM_START, 3, 0, late, 1, 0);
  feed_line(line, 0, 0);
  CHECK(mts_mm_line_packet(line, 3100, 12, 0) == 0);
  feed_line_inverted(line, 1);
  CHECK(mts_mm_line_packet(line, 3200, 12, 0) == (MTS_MM_BAD_CRC | MTS_MM_SHORT_REMAINDER));
  mts_mm_line_frame_pop(line);
}

static void test_merge_receive(void) {
  int rx = mts_mm_rx_open();
  int length, status;
  int cuts[2] = {60, 130};

  /* P_ENABLE clear: only SMD-E is received */
  encode(100, MTS_MM_START, 0, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  CHECK(mts_mm_rx_packet(rx, 0) == MTS_MM_START && mts_mm_rx_counter(rx, MTS_MM_SMD_ERROR) == 1);
  CHECK(mts_mm_rx_frames(rx, 1) == 0 && mts_mm_rx_counter(rx, MTS_MM_EVENT_PREEMPTIBLE) == 0);
  encode(100, MTS_MM_EXPRESS, 0, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frames(rx, 0) == 1 && mts_mm_rx_frame_info(rx, 0, &length, &status) == 1);
  CHECK(length == 100 && status == MTS_MM_OK);
  mts_mm_rx_frame_pop(rx, 0);

  /* Three fragments with an express frame between them */
  mts_mm_rx_enable(rx, 1);
  encode(200, MTS_MM_START, 1, 0, cuts, 2, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  feed_rx(rx, 1);
  mts_mm_rx_packet(rx, 0);
  encode(64, MTS_MM_EXPRESS, 0, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frames(rx, 0) == 1 && mts_mm_rx_frames(rx, 1) == 0);
  mts_mm_rx_frame_pop(rx, 0);
  encode(200, MTS_MM_START, 1, 0, cuts, 2, 0);
  feed_rx(rx, 2);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 200 && status == MTS_MM_OK);
  CHECK(mts_mm_rx_frame_byte(rx, 1, 150) == ((150 * 7 + 3) & 0xff));
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_FRAG_RX) == 2 && mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_OK) == 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_EVENT_PREEMPTIBLE) == 1 && mts_mm_rx_counter(rx, MTS_MM_EVENT_EXPRESS) == 2);

  /* Wrong fragment count: the frame ends with its 60 octets as a receive error */
  encode(200, MTS_MM_START, 2, 0, cuts, 2, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  encode(200, MTS_MM_START, 2, 1, cuts, 2, 0);
  feed_rx(rx, 1);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 60 && status == MTS_MM_RECEIVE_ERROR);
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_ERROR) == 1 && mts_mm_rx_counter(rx, MTS_MM_FRAG_RX) == 2);

  /* Continuation without start, wrong frame count, new start while assembling */
  feed_rx(rx, 2);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_SMD_ERROR) == 2);
  encode(200, MTS_MM_START, 3, 0, cuts, 2, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  encode(200, MTS_MM_START, 0, 0, cuts, 2, 0);
  feed_rx(rx, 1);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_ERROR) == 2 && mts_mm_rx_frames(rx, 1) == 1);
  mts_mm_rx_frame_pop(rx, 1);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  encode(300, MTS_MM_START, 1, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_ERROR) == 3 && mts_mm_rx_frames(rx, 1) == 2);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 60 && status == MTS_MM_RECEIVE_ERROR);
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 300 && status == MTS_MM_OK);
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_OK) == 1);

  /* Bad mCRC: an FCS error with the fragment's octets */
  encode(200, MTS_MM_START, 2, 0, cuts, 2, 0);
  for (int i = 0; i < mts_mm_enc_length(0); i++) mts_mm_rx_octet(rx, mts_mm_enc_octet(0, i) ^ (i == 70));
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 64 && status == MTS_MM_FCS_ERROR);
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_ERROR) == 4);

  /* Verify and respond, a broken verify and an unknown SMD */
  encode(64, MTS_MM_VERIFY, 0, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  CHECK(mts_mm_rx_packet(rx, 0) == MTS_MM_VERIFY && mts_mm_rx_counter(rx, MTS_MM_VERIFY_SEEN) == 1);
  for (int i = 0; i < mts_mm_enc_length(0); i++) mts_mm_rx_octet(rx, mts_mm_enc_octet(0, i) | (i == 20));
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_VERIFY_SEEN) == 1 && mts_mm_rx_counter(rx, MTS_MM_SMD_ERROR) == 2);
  encode(64, MTS_MM_RESPOND, 0, 0, NULL, 0, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_RESPOND_SEEN) == 1);
  for (int i = 0; i < 7; i++) mts_mm_rx_octet(rx, 0x55);
  mts_mm_rx_octet(rx, 0x3C);
  CHECK(mts_mm_rx_packet(rx, 0) == MTS_MM_UNKNOWN && mts_mm_rx_counter(rx, MTS_MM_SMD_ERROR) == 3);

  /* Clearing P_ENABLE ends the frame under assembly */
  encode(200, MTS_MM_START, 1, 0, cuts, 2, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  mts_mm_rx_enable(rx, 0);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 60 && status == MTS_MM_RECEIVE_ERROR);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_ERROR) == 5);
  mts_mm_rx_frame_pop(rx, 1);
  feed_rx(rx, 1);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_SMD_ERROR) == 4 && mts_mm_rx_frames(rx, 1) == 0);

  /* An oversize frame of two fragments is cut after 2,001 octets and is no assembly OK */
  mts_mm_rx_enable(rx, 1);
  int long_cut[1] = {1000};
  encode(2100, MTS_MM_START, 0, 0, long_cut, 1, 0);
  feed_rx(rx, 0);
  mts_mm_rx_packet(rx, 0);
  feed_rx(rx, 1);
  mts_mm_rx_packet(rx, 0);
  CHECK(mts_mm_rx_frame_info(rx, 1, &length, &status) == 1 && length == 2001 && status == MTS_MM_OVERSIZE);
  mts_mm_rx_frame_pop(rx, 1);
  CHECK(mts_mm_rx_counter(rx, MTS_MM_ASSEMBLY_OK) == 1 && mts_mm_rx_counter(rx, MTS_MM_FRAG_RX) == 3);
}

int main(void) {
  start_model(MTS_VARIANT_BUS);
  test_crc();
  test_rtag();
  test_ptp();
  test_disabled();
  test_forwarding();
  test_resources();
  test_frer();
  test_stamps();
  test_gates();
  test_uncorrectable();
  test_descriptors();
  test_merge_format();
  test_merge_line();
  test_merge_receive();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
