/* MAC merge sublayer reference: line format, transmit line checks, receive rules, link partner */
#ifndef MTS_MERGE_H
#define MTS_MERGE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* mPacket kinds, encoded as mpacket_e of the RTL package */
#define MTS_MM_EXPRESS 0
#define MTS_MM_START 1
#define MTS_MM_CONTINUE 2
#define MTS_MM_VERIFY 3
#define MTS_MM_RESPOND 4
#define MTS_MM_UNKNOWN 7

#define MTS_MM_SMD_EXPRESS 0xD5
#define MTS_MM_SMD_VERIFY 0x07
#define MTS_MM_SMD_RESPOND 0x19
#define MTS_MM_PREAMBLE 0x55
#define MTS_MM_VERIFY_BYTES 60
#define MTS_MM_MIN_GAP 12
#define MTS_MM_MAX_PACKET 2100

/* Streams */
#define MTS_MM_STREAM_EXPRESS 0
#define MTS_MM_STREAM_PREEMPTIBLE 1

/* Findings of the transmit line check, one bit each */
#define MTS_MM_BAD_PREAMBLE 0x0001
#define MTS_MM_BAD_SMD 0x0002
#define MTS_MM_BAD_FRAME_COUNT 0x0004
#define MTS_MM_BAD_FRAG_COUNT 0x0008
#define MTS_MM_NO_START 0x0010
#define MTS_MM_INSIDE_FRAME 0x0020
#define MTS_MM_BAD_CRC 0x0040
#define MTS_MM_SHORT_FRAGMENT 0x0080
#define MTS_MM_SHORT_REMAINDER 0x0100
#define MTS_MM_SHORT_GAP 0x0200
#define MTS_MM_BAD_VERIFY 0x0400
#define MTS_MM_EXPRESS_CUT 0x0800
#define MTS_MM_UNFINISHED 0x1000

/* How an mPacket ends */
#define MTS_MM_END_FCS 0
#define MTS_MM_END_MCRC 1
#define MTS_MM_END_BAD 2

/* Frame status, as the MAC status of the RTL package */
#define MTS_MM_OK 0
#define MTS_MM_FCS_ERROR 1
#define MTS_MM_RECEIVE_ERROR 2
#define MTS_MM_RUNT 3
#define MTS_MM_OVERSIZE 4

/* Receive counters */
enum mts_mm_rx_counter {
  MTS_MM_FRAG_RX = 0,
  MTS_MM_ASSEMBLY_OK,
  MTS_MM_ASSEMBLY_ERROR,
  MTS_MM_SMD_ERROR,
  MTS_MM_VERIFY_SEEN,
  MTS_MM_RESPOND_SEEN,
  MTS_MM_EVENT_EXPRESS,
  MTS_MM_EVENT_PREEMPTIBLE,
  MTS_MM_RX_COUNTERS
};

/* Line format */
int mts_mm_smd(int kind, int index);
int mts_mm_frag_octet(int count);
int mts_mm_decode_smd(int octet, int *index);
int mts_mm_decode_frag(int octet);
uint32_t mts_mm_mcrc(const uint8_t *bytes, int length);
int mts_mm_min_fragment(int add_frag_size);
int mts_mm_cut_allowed(int frame_length, int previous_cut, int cut, int add_frag_size);
int mts_mm_last_cut(int frame_length);
int mts_mm_blocking_bound(int variant, int add_frag_size);

/* Transmit line check: one handle per line */
int mts_mm_line_open(int variant);
void mts_mm_line_reset(int handle);
void mts_mm_line_abort(int handle);
void mts_mm_line_frag_size(int handle, int add_frag_size);
void mts_mm_line_octet(int handle, int value);
int mts_mm_line_packet(int handle, long long start, int gap, int line_error);
int mts_mm_line_kind(int handle);
int mts_mm_line_index(int handle);
int mts_mm_line_end(int handle);
int mts_mm_line_data(int handle);
int mts_mm_line_assembling(int handle);
int mts_mm_line_frames(int handle);
int mts_mm_line_frame_info(int handle, int *stream, int *length, int *status, int *fragments,
                           long long *start);
int mts_mm_line_frame_byte(int handle, int position);
void mts_mm_line_frame_pop(int handle);

/* Receive rules: one handle per receiving port */
int mts_mm_rx_open(void);
void mts_mm_rx_reset(int handle);
void mts_mm_rx_enable(int handle, int p_enable);
void mts_mm_rx_octet(int handle, int value);
int mts_mm_rx_packet(int handle, int line_error);
int mts_mm_rx_frames(int handle, int stream);
int mts_mm_rx_frame_info(int handle, int stream, int *length, int *status);
int mts_mm_rx_frame_byte(int handle, int stream, int position);
void mts_mm_rx_frame_pop(int handle, int stream);
long long mts_mm_rx_counter(int handle, int which);

/* Link partner encoder */
void mts_mm_enc_clear(void);
void mts_mm_enc_byte(int value);
void mts_mm_enc_cut(int position);
int mts_mm_enc_build(int kind, int frame_count, int first_frag_count, int bad_fcs);
int mts_mm_enc_length(int packet);
int mts_mm_enc_octet(int packet, int position);

#ifdef __cplusplus
}
#endif

#endif
