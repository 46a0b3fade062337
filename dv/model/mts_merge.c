/* MAC merge sublayer reference: line format, transmit line checks, receive rules, link partner */
#include "mts_merge.h"

#include <string.h>
#include <zlib.h>

#define HANDLES 16
#define FRAME_MAX 4200
#define QUEUE_DEPTH 64
#define MAX_CUTS 64
#define ENCODED_MAX 40

static const uint8_t start_smd[4] = {0xE6, 0x4C, 0x7F, 0xB3};
static const uint8_t continue_smd[4] = {0x61, 0x52, 0x9E, 0x2A};
static const uint8_t frag_octet[4] = {0xE6, 0x4C, 0x7F, 0xB3};

/* Line format */
int mts_mm_smd(int kind, int index) {
  switch (kind) {
    case MTS_MM_EXPRESS:
      return MTS_MM_SMD_EXPRESS;
    case MTS_MM_START:
      return start_smd[index & 3];
    case MTS_MM_CONTINUE:
      return continue_smd[index & 3];
    case MTS_MM_VERIFY:
      return MTS_MM_SMD_VERIFY;
    case MTS_MM_RESPOND:
      return MTS_MM_SMD_RESPOND;
    default:
      return 0x00;
  }
}

int mts_mm_frag_octet(int count) { return frag_octet[count & 3]; }

int mts_mm_decode_smd(int octet, int *index) {
  *index = 0;
  if (octet == MTS_MM_SMD_EXPRESS) return MTS_MM_EXPRESS;
  if (octet == MTS_MM_SMD_VERIFY) return MTS_MM_VERIFY;
  if (octet == MTS_MM_SMD_RESPOND) return MTS_MM_RESPOND;
  for (int i = 0; i < 4; i++) {
    if (octet == start_smd[i]) {
      *index = i;
      return MTS_MM_START;
    }
    if (octet == continue_smd[i]) {
      *index = i;
      return MTS_MM_CONTINUE;
    }
  }
  return MTS_MM_UNKNOWN;
}

int mts_mm_decode_frag(int octet) {
  for (int i = 0; i < 4; i++)
    if (octet == frag_octet[i]) return i;
  return -1;
}

static uint32_t crc_of(const uint8_t *bytes, int length) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), bytes, (uInt)length);
}

uint32_t mts_mm_mcrc(const uint8_t *bytes, int length) { return crc_of(bytes, length) ^ 0xFFFF0000u; }

int mts_mm_min_fragment(int add_frag_size) { return 64 * (1 + add_frag_size) - 4; }

/* Lengths count frame octets with the FCS; a cut is the number of frame octets ahead of it */
int mts_mm_last_cut(int frame_length) { return frame_length - 64; }

int mts_mm_cut_allowed(int frame_length, int previous_cut, int cut, int add_frag_size) {
  return cut - previous_cut >= mts_mm_min_fragment(add_frag_size) && cut <= mts_mm_last_cut(frame_length);
}

int mts_mm_blocking_bound(int variant, int add_frag_size) {
  int octets = 8 + 123 + 64 * add_frag_size + 12;
  if (variant != 0) octets = (octets + 7) / 8 * 8;
  return octets < 84 ? 84 : octets;
}

/* One mPacket split into its parts */
struct parsed {
  int preamble;
  int kind;
  int index;
  int frag;
  const uint8_t *body;
  int body_length;
};

static void parse(const uint8_t *octets, int length, struct parsed *packet) {
  int i = 0;
  while (i < length && octets[i] == MTS_MM_PREAMBLE) i++;
  packet->preamble = i;
  packet->index = 0;
  packet->frag = -1;
  if (i >= length) {
    packet->kind = MTS_MM_UNKNOWN;
    packet->body = octets + length;
    packet->body_length = 0;
    return;
  }
  packet->kind = mts_mm_decode_smd(octets[i++], &packet->index);
  if (packet->kind == MTS_MM_CONTINUE && i < length) packet->frag = mts_mm_decode_frag(octets[i++]);
  packet->body = octets + i;
  packet->body_length = length - i;
}

static uint32_t crc_field(const uint8_t *body, int length) {
  const uint8_t *field = body + length - 4;
  return (uint32_t)field[0] | (uint32_t)field[1] << 8 | (uint32_t)field[2] << 16 | (uint32_t)field[3] << 24;
}

/* End of a fragment whose frame octets follow those already assembled */
static int classify(const uint8_t *frame, int frame_length, const uint8_t *body, int body_length) {
  if (body_length < 4) return MTS_MM_END_BAD;
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, frame, (uInt)frame_length);
  crc = crc32(crc, body, (uInt)(body_length - 4));
  uint32_t field = crc_field(body, body_length);
  if (field == (uint32_t)crc) return MTS_MM_END_FCS;
  if (field == ((uint32_t)crc ^ 0xFFFF0000u)) return MTS_MM_END_MCRC;
  return MTS_MM_END_BAD;
}

static int verify_body_ok(const struct parsed *packet) {
  static const uint8_t zeros[MTS_MM_VERIFY_BYTES];
  if (packet->body_length != MTS_MM_VERIFY_BYTES + 4) return 0;
  if (memcmp(packet->body, zeros, MTS_MM_VERIFY_BYTES) != 0) return 0;
  return crc_field(packet->body, packet->body_length) == mts_mm_mcrc(zeros, MTS_MM_VERIFY_BYTES);
}

/* Output frames */
struct frame {
  int stream;
  int length;
  int status;
  int fragments;
  long long start;
  uint8_t bytes[FRAME_MAX];
};

struct frame_queue {
  struct frame entry[QUEUE_DEPTH];
  int head;
  int count;
};

static struct frame *queue_push(struct frame_queue *queue) {
  if (queue->count == QUEUE_DEPTH) {
    queue->head = (queue->head + 1) % QUEUE_DEPTH;
    queue->count--;
  }
  struct frame *slot = &queue->entry[(queue->head + queue->count) % QUEUE_DEPTH];
  queue->count++;
  return slot;
}

static struct frame *queue_front(struct frame_queue *queue) {
  return queue->count ? &queue->entry[queue->head] : NULL;
}

static void queue_pop(struct frame_queue *queue) {
  if (queue->count == 0) return;
  queue->head = (queue->head + 1) % QUEUE_DEPTH;
  queue->count--;
}

static void emit(struct frame_queue *queue, int stream, const uint8_t *bytes, int length, int status,
                 int fragments, long long start) {
  struct frame *slot = queue_push(queue);
  if (length > FRAME_MAX) length = FRAME_MAX;
  slot->stream = stream;
  slot->length = length;
  slot->status = status;
  slot->fragments = fragments;
  slot->start = start;
  memcpy(slot->bytes, bytes, (size_t)length);
}

/* Transmit line check */
struct line {
  int used;
  int variant;
  int add_frag_size;
  int expect_index;
  int assembling;
  int index;
  int next_frag;
  int frame_frag_size;
  int fragments;
  int cuts[MAX_CUTS];
  int cut_count;
  long long frame_start;
  uint8_t frame[FRAME_MAX];
  int length;
  uint8_t packet[MTS_MM_MAX_PACKET];
  int packet_length;
  int last_kind;
  int last_index;
  int last_end;
  int last_data;
  struct frame_queue out;
};

static struct line lines[HANDLES];

int mts_mm_line_open(int variant) {
  for (int handle = 0; handle < HANDLES; handle++) {
    if (lines[handle].used) continue;
    memset(&lines[handle], 0, sizeof lines[handle]);
    lines[handle].used = 1;
    lines[handle].variant = variant;
    return handle;
  }
  return -1;
}

void mts_mm_line_reset(int handle) {
  struct line *line = &lines[handle];
  line->expect_index = 0;
  line->assembling = 0;
  line->packet_length = 0;
}

void mts_mm_line_abort(int handle) {
  struct line *line = &lines[handle];
  line->assembling = 0;
  line->packet_length = 0;
}

void mts_mm_line_frag_size(int handle, int add_frag_size) { lines[handle].add_frag_size = add_frag_size; }

void mts_mm_line_octet(int handle, int value) {
  struct line *line = &lines[handle];
  if (line->packet_length < MTS_MM_MAX_PACKET) line->packet[line->packet_length++] = (uint8_t)value;
}

/* An aborted mPacket ends its frame and must carry the inverse of the FCS of every frame octet sent */
static int inverted_fcs(const uint8_t *frame, int frame_length, const uint8_t *body, int body_length) {
  if (body_length < 4) return 0;
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, frame, (uInt)frame_length);
  crc = crc32(crc, body, (uInt)(body_length - 4));
  return crc_field(body, body_length) == ((uint32_t)crc ^ 0xFFFFFFFFu);
}

static int line_fragment(struct line *line, const struct parsed *packet, int aborted) {
  int findings = 0;
  int end = classify(line->frame, line->length, packet->body, packet->body_length);
  int data = packet->body_length >= 4 ? packet->body_length - 4 : packet->body_length;
  if (aborted) end = MTS_MM_END_BAD;
  line->last_end = end;
  line->last_data = data;
  if (end == MTS_MM_END_MCRC) {
    if (data < mts_mm_min_fragment(line->frame_frag_size)) findings |= MTS_MM_SHORT_FRAGMENT;
    if (line->length + data <= FRAME_MAX) memcpy(line->frame + line->length, packet->body, (size_t)data);
    line->length += data;
    if (line->cut_count < MAX_CUTS) line->cuts[line->cut_count++] = line->length;
    return findings;
  }
  int whole = packet->body_length;
  if (line->length + whole <= FRAME_MAX) memcpy(line->frame + line->length, packet->body, (size_t)whole);
  line->length += whole;
  if (aborted) {
    if (!inverted_fcs(line->frame, line->length - whole, packet->body, packet->body_length))
      findings |= MTS_MM_BAD_CRC;
  } else {
    if (end == MTS_MM_END_BAD) findings |= MTS_MM_BAD_CRC;
    for (int i = 0; i < line->cut_count; i++)
      if (line->length - line->cuts[i] < 64) findings |= MTS_MM_SHORT_REMAINDER;
  }
  emit(&line->out, MTS_MM_STREAM_PREEMPTIBLE, line->frame, line->length,
       end == MTS_MM_END_FCS ? MTS_MM_OK : MTS_MM_FCS_ERROR, line->fragments, line->frame_start);
  line->assembling = 0;
  return findings;
}

/* A gap below zero means that no mPacket came before this one */
int mts_mm_line_packet(int handle, long long start, int gap, int line_error) {
  struct line *line = &lines[handle];
  struct parsed packet;
  int findings = 0;
  parse(line->packet, line->packet_length, &packet);
  line->last_kind = packet.kind;
  line->last_index = packet.index;
  line->last_end = MTS_MM_END_BAD;
  line->last_data = 0;

  if (gap >= 0 && gap < MTS_MM_MIN_GAP) findings |= MTS_MM_SHORT_GAP;
  if (packet.preamble != (packet.kind == MTS_MM_CONTINUE ? 6 : 7)) findings |= MTS_MM_BAD_PREAMBLE;

  switch (packet.kind) {
    case MTS_MM_EXPRESS: {
      int end = classify(NULL, 0, packet.body, packet.body_length);
      line->last_end = end;
      line->last_data = packet.body_length;
      if (end == MTS_MM_END_MCRC && !line_error) findings |= MTS_MM_EXPRESS_CUT;
      if (line_error ? !inverted_fcs(NULL, 0, packet.body, packet.body_length) : end == MTS_MM_END_BAD)
        findings |= MTS_MM_BAD_CRC;
      emit(&line->out, MTS_MM_STREAM_EXPRESS, packet.body, packet.body_length,
           end == MTS_MM_END_FCS && !line_error ? MTS_MM_OK : MTS_MM_FCS_ERROR, 1, start);
      break;
    }
    case MTS_MM_START:
      if (line->assembling) findings |= MTS_MM_INSIDE_FRAME;
      if (packet.index != line->expect_index) findings |= MTS_MM_BAD_FRAME_COUNT;
      line->expect_index = (packet.index + 1) & 3;
      line->assembling = 1;
      line->index = packet.index;
      line->next_frag = 0;
      line->frame_frag_size = line->add_frag_size;
      line->fragments = 1;
      line->cut_count = 0;
      line->length = 0;
      line->frame_start = start;
      findings |= line_fragment(line, &packet, line_error);
      break;
    case MTS_MM_CONTINUE:
      if (!line->assembling) {
        findings |= MTS_MM_NO_START;
        break;
      }
      if (packet.index != line->index) findings |= MTS_MM_BAD_FRAME_COUNT;
      if (packet.frag != line->next_frag) findings |= MTS_MM_BAD_FRAG_COUNT;
      line->next_frag = (line->next_frag + 1) & 3;
      line->fragments++;
      findings |= line_fragment(line, &packet, line_error);
      break;
    case MTS_MM_VERIFY:
    case MTS_MM_RESPOND:
      if (line->assembling) findings |= MTS_MM_INSIDE_FRAME;
      if (!verify_body_ok(&packet)) findings |= MTS_MM_BAD_VERIFY;
      line->last_end = MTS_MM_END_MCRC;
      break;
    default:
      findings |= MTS_MM_BAD_SMD;
      break;
  }
  line->packet_length = 0;
  return findings;
}

int mts_mm_line_kind(int handle) { return lines[handle].last_kind; }
int mts_mm_line_index(int handle) { return lines[handle].last_index; }
int mts_mm_line_end(int handle) { return lines[handle].last_end; }
int mts_mm_line_data(int handle) { return lines[handle].last_data; }
int mts_mm_line_assembling(int handle) { return lines[handle].assembling; }
int mts_mm_line_frames(int handle) { return lines[handle].out.count; }

int mts_mm_line_frame_info(int handle, int *stream, int *length, int *status, int *fragments,
                           long long *start) {
  struct frame *frame = queue_front(&lines[handle].out);
  if (!frame) return 0;
  *stream = frame->stream;
  *length = frame->length;
  *status = frame->status;
  *fragments = frame->fragments;
  *start = frame->start;
  return 1;
}

int mts_mm_line_frame_byte(int handle, int position) {
  struct frame *frame = queue_front(&lines[handle].out);
  return frame && position < frame->length ? frame->bytes[position] : -1;
}

void mts_mm_line_frame_pop(int handle) { queue_pop(&lines[handle].out); }

/* Receive rules */
struct receiver {
  int used;
  int p_enable;
  int assembling;
  int index;
  int next_frag;
  int fragments;
  uint8_t frame[FRAME_MAX];
  int length;
  uint8_t packet[MTS_MM_MAX_PACKET];
  int packet_length;
  long long counter[MTS_MM_RX_COUNTERS];
  struct frame_queue out[2];
};

static struct receiver receivers[HANDLES];

int mts_mm_rx_open(void) {
  for (int handle = 0; handle < HANDLES; handle++) {
    if (receivers[handle].used) continue;
    memset(&receivers[handle], 0, sizeof receivers[handle]);
    receivers[handle].used = 1;
    return handle;
  }
  return -1;
}

void mts_mm_rx_reset(int handle) {
  struct receiver *rx = &receivers[handle];
  rx->assembling = 0;
  rx->packet_length = 0;
  rx->out[0].count = rx->out[1].count = 0;
}

/* Release 1.0 status of a whole frame, receive error first */
static int frame_status(int length, int line_error, int crc_good) {
  if (line_error) return MTS_MM_RECEIVE_ERROR;
  if (length < 64) return MTS_MM_RUNT;
  if (length > 2000) return MTS_MM_OVERSIZE;
  return crc_good ? MTS_MM_OK : MTS_MM_FCS_ERROR;
}

static void rx_end(struct receiver *rx, int status) {
  emit(&rx->out[MTS_MM_STREAM_PREEMPTIBLE], MTS_MM_STREAM_PREEMPTIBLE, rx->frame,
       rx->length > 2001 ? 2001 : rx->length, status, rx->fragments, 0);
  rx->assembling = 0;
}

void mts_mm_rx_enable(int handle, int p_enable) {
  struct receiver *rx = &receivers[handle];
  if (!p_enable && rx->assembling) {
    rx->counter[MTS_MM_ASSEMBLY_ERROR]++;
    rx_end(rx, MTS_MM_RECEIVE_ERROR);
  }
  rx->p_enable = p_enable;
}

void mts_mm_rx_octet(int handle, int value) {
  struct receiver *rx = &receivers[handle];
  if (rx->packet_length < MTS_MM_MAX_PACKET) rx->packet[rx->packet_length++] = (uint8_t)value;
}

static void rx_fragment(struct receiver *rx, const struct parsed *packet, int line_error) {
  int end = line_error ? MTS_MM_END_BAD : classify(rx->frame, rx->length, packet->body, packet->body_length);
  if (end == MTS_MM_END_MCRC) {
    int data = packet->body_length - 4;
    if (rx->length + data <= FRAME_MAX) memcpy(rx->frame + rx->length, packet->body, (size_t)data);
    rx->length += data;
    return;
  }
  if (rx->length + packet->body_length <= FRAME_MAX)
    memcpy(rx->frame + rx->length, packet->body, (size_t)packet->body_length);
  rx->length += packet->body_length;
  if (end == MTS_MM_END_FCS) {
    if (rx->fragments > 1 && rx->length <= 2000) rx->counter[MTS_MM_ASSEMBLY_OK]++;
  } else if (!line_error) {
    rx->counter[MTS_MM_ASSEMBLY_ERROR]++;
  }
  rx_end(rx, frame_status(rx->length, line_error, end == MTS_MM_END_FCS));
}

/* Returns the mPacket's kind */
int mts_mm_rx_packet(int handle, int line_error) {
  struct receiver *rx = &receivers[handle];
  struct parsed packet;
  parse(rx->packet, rx->packet_length, &packet);
  rx->packet_length = 0;

  if (packet.kind == MTS_MM_EXPRESS) {
    int length = packet.body_length > 2001 ? 2001 : packet.body_length;
    int good = classify(NULL, 0, packet.body, packet.body_length) == MTS_MM_END_FCS;
    rx->counter[MTS_MM_EVENT_EXPRESS]++;
    emit(&rx->out[MTS_MM_STREAM_EXPRESS], MTS_MM_STREAM_EXPRESS, packet.body, length,
         frame_status(packet.body_length, line_error, good), 1, 0);
    return packet.kind;
  }
  if (!rx->p_enable || packet.kind == MTS_MM_UNKNOWN) {
    rx->counter[MTS_MM_SMD_ERROR]++;
    return packet.kind;
  }
  switch (packet.kind) {
    case MTS_MM_VERIFY:
    case MTS_MM_RESPOND:
      if (!line_error && verify_body_ok(&packet))
        rx->counter[packet.kind == MTS_MM_VERIFY ? MTS_MM_VERIFY_SEEN : MTS_MM_RESPOND_SEEN]++;
      break;
    case MTS_MM_START:
      if (rx->assembling) {
        rx->counter[MTS_MM_ASSEMBLY_ERROR]++;
        rx_end(rx, MTS_MM_RECEIVE_ERROR);
      }
      rx->assembling = 1;
      rx->index = packet.index;
      rx->next_frag = 0;
      rx->fragments = 1;
      rx->length = 0;
      rx->counter[MTS_MM_EVENT_PREEMPTIBLE]++;
      rx_fragment(rx, &packet, line_error);
      break;
    case MTS_MM_CONTINUE:
      if (!rx->assembling) {
        rx->counter[MTS_MM_SMD_ERROR]++;
      } else if (packet.index != rx->index || packet.frag != rx->next_frag) {
        rx->counter[MTS_MM_ASSEMBLY_ERROR]++;
        rx_end(rx, MTS_MM_RECEIVE_ERROR);
      } else {
        rx->counter[MTS_MM_FRAG_RX]++;
        rx->next_frag = (rx->next_frag + 1) & 3;
        rx->fragments++;
        rx_fragment(rx, &packet, line_error);
      }
      break;
    default:
      break;
  }
  return packet.kind;
}

int mts_mm_rx_frames(int handle, int stream) { return receivers[handle].out[stream & 1].count; }

int mts_mm_rx_frame_info(int handle, int stream, int *length, int *status) {
  struct frame *frame = queue_front(&receivers[handle].out[stream & 1]);
  if (!frame) return 0;
  *length = frame->length;
  *status = frame->status;
  return 1;
}

int mts_mm_rx_frame_byte(int handle, int stream, int position) {
  struct frame *frame = queue_front(&receivers[handle].out[stream & 1]);
  return frame && position < frame->length ? frame->bytes[position] : -1;
}

void mts_mm_rx_frame_pop(int handle, int stream) { queue_pop(&receivers[handle].out[stream & 1]); }

long long mts_mm_rx_counter(int handle, int which) { return receivers[handle].counter[which]; }

/* Link partner encoder */
static uint8_t encoder_frame[FRAME_MAX];
static int encoder_length;
static int encoder_cuts[MAX_CUTS];
static int encoder_cut_count;
static uint8_t encoded[ENCODED_MAX][MTS_MM_MAX_PACKET];
static int encoded_length[ENCODED_MAX];

void mts_mm_enc_clear(void) {
  encoder_length = 0;
  encoder_cut_count = 0;
}

void mts_mm_enc_byte(int value) {
  if (encoder_length < FRAME_MAX - 4) encoder_frame[encoder_length++] = (uint8_t)value;
}

void mts_mm_enc_cut(int position) {
  if (encoder_cut_count < MAX_CUTS) encoder_cuts[encoder_cut_count++] = position;
}

static void put_crc(uint8_t *out, int *length, uint32_t crc) {
  for (int i = 0; i < 4; i++) out[(*length)++] = (uint8_t)(crc >> (8 * i));
}

/* Cuts count frame octets, FCS included, and must rise. Returns the number of mPackets. */
int mts_mm_enc_build(int kind, int frame_count, int first_frag_count, int bad_fcs) {
  static uint8_t full[FRAME_MAX];
  static const uint8_t zeros[MTS_MM_VERIFY_BYTES];
  int full_length = encoder_length;
  int packets = 0;

  if (kind == MTS_MM_VERIFY || kind == MTS_MM_RESPOND) {
    uint8_t *out = encoded[0];
    int length = 0;
    for (int i = 0; i < 7; i++) out[length++] = MTS_MM_PREAMBLE;
    out[length++] = (uint8_t)mts_mm_smd(kind, 0);
    memset(out + length, 0, MTS_MM_VERIFY_BYTES);
    length += MTS_MM_VERIFY_BYTES;
    put_crc(out, &length, mts_mm_mcrc(zeros, MTS_MM_VERIFY_BYTES));
    encoded_length[0] = length;
    return 1;
  }

  memcpy(full, encoder_frame, (size_t)encoder_length);
  put_crc(full, &full_length, crc_of(encoder_frame, encoder_length) ^ (bad_fcs ? 1u : 0u));

  int from = 0;
  int cut_count = kind == MTS_MM_START ? encoder_cut_count : 0;
  for (int fragment = 0; fragment <= cut_count && packets < ENCODED_MAX; fragment++) {
    int to = fragment < cut_count ? encoder_cuts[fragment] : full_length;
    uint8_t *out = encoded[packets];
    int length = 0;
    if (fragment == 0) {
      for (int i = 0; i < 7; i++) out[length++] = MTS_MM_PREAMBLE;
      out[length++] = (uint8_t)mts_mm_smd(kind, frame_count);
    } else {
      for (int i = 0; i < 6; i++) out[length++] = MTS_MM_PREAMBLE;
      out[length++] = (uint8_t)mts_mm_smd(MTS_MM_CONTINUE, frame_count);
      out[length++] = (uint8_t)mts_mm_frag_octet(first_frag_count + fragment - 1);
    }
    memcpy(out + length, full + from, (size_t)(to - from));
    length += to - from;
    if (fragment < cut_count) put_crc(out, &length, mts_mm_mcrc(full, to));
    encoded_length[packets++] = length;
    from = to;
  }
  return packets;
}

int mts_mm_enc_length(int packet) { return encoded_length[packet]; }

int mts_mm_enc_octet(int packet, int position) { return encoded[packet][position]; }
