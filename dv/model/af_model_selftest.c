/* Reference model self-test */
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "af_model.h"
#include "../../sw/af_t2t_regs.h"

/* Order template 2 (74 bytes) and its two orders. The orders were computed outside the model, with
   both checksums summed in full rather than updated. The first carries IP ID 0 and TD_SEQ 0x01020304.
   The second is killed, so it stops before its T6 block. */
static const unsigned char order_template[74] = {
  0x00, 0x1b, 0x21, 0x3c, 0x4d, 0x5e, 0x02, 0x00, 0x00, 0x00, 0x00, 0x07,
  0x08, 0x00, 0x45, 0x00, 0x00, 0x3c, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
  0x68, 0xff, 0x0a, 0x00, 0x00, 0x09, 0xc0, 0xa8, 0x07, 0x01, 0x9c, 0x40,
  0x23, 0x29, 0x00, 0x28, 0x24, 0x61, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00,
  0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00,
  0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0xa5, 0x5a, 0x11, 0x22, 0x4f, 0x52,
  0x44, 0x52,
};

static const unsigned char order_expected[78] = {
  0x00, 0x1b, 0x21, 0x3c, 0x4d, 0x5e, 0x02, 0x00, 0x00, 0x00, 0x00, 0x07,
  0x08, 0x00, 0x45, 0x00, 0x00, 0x3c, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
  0x68, 0xff, 0x0a, 0x00, 0x00, 0x09, 0xc0, 0xa8, 0x07, 0x01, 0x9c, 0x40,
  0x23, 0x29, 0x00, 0x28, 0xcc, 0x59, 0x00, 0xde, 0x03, 0x00, 0x00, 0x00,
  0x00, 0x00, 0x00, 0x00, 0x0a, 0x00, 0x00, 0x00, 0x45, 0x23, 0x01, 0x00,
  0x00, 0x04, 0x03, 0x02, 0x01, 0x00, 0xa5, 0x5a, 0x11, 0x22, 0x4f, 0x52,
  0x44, 0x52, 0x77, 0xa5, 0x9d, 0x83,
};

static const unsigned char killed_expected[72] = {
  0x00, 0x1b, 0x21, 0x3c, 0x4d, 0x5e, 0x02, 0x00, 0x00, 0x00, 0x00, 0x07,
  0x08, 0x00, 0x45, 0x00, 0x00, 0x3c, 0x00, 0x01, 0x40, 0x00, 0x40, 0x11,
  0x68, 0xfe, 0x0a, 0x00, 0x00, 0x09, 0xc0, 0xa8, 0x07, 0x01, 0x9c, 0x40,
  0x23, 0x29, 0x00, 0x28, 0x59, 0x6e, 0x00, 0xfb, 0xff, 0xff, 0xff, 0xff,
  0xff, 0xff, 0xff, 0x00, 0x07, 0x00, 0x00, 0x00, 0x01, 0xef, 0xbe, 0x00,
  0x00, 0x05, 0x03, 0x02, 0x01, 0x00, 0xa5, 0x5a, 0x11, 0x22, 0x4f, 0x52,
};

static int failures;
static unsigned status_idle;
static unsigned long long cycle;
static unsigned long long scrambler = ~0ULL;

static void check(int ok, const char *what)
{
  if (!ok) {
    printf("selftest FAIL: %s\n", what);
    failures++;
  }
}

static unsigned fold(unsigned long sum)
{
  while (sum >> 16)
    sum = (sum & 0xFFFFu) + (sum >> 16);
  return (unsigned)sum;
}

static unsigned ones_sum(const unsigned char *bytes, unsigned length)
{
  unsigned long sum = 0;
  unsigned i;
  for (i = 0; i + 1 < length; i += 2)
    sum += (unsigned)bytes[i] << 8 | bytes[i + 1];
  return fold(sum);
}

static void put_le(unsigned char *p, unsigned long long value, int size)
{
  int i;
  for (i = 0; i < size; i++)
    p[i] = (unsigned char)(value >> (8 * i));
}

/* lane 0 stimulus */
static void send_block(unsigned long long payload, unsigned sync)
{
  unsigned long long out = 0;
  int i;
  for (i = 0; i < 64; i++) {
    unsigned long long bit = (payload >> i & 1) ^ (scrambler >> 38 & 1) ^ (scrambler >> 57 & 1);
    out |= bit << i;
    scrambler = (scrambler << 1 | bit) & ((1ULL << 58) - 1);
  }
  afm_rx_block(0, out, sync, cycle++);
}

static void send_idles(int count)
{
  while (count--)
    send_block(0x1E, 1);
}

static unsigned long long block_of(const unsigned char *bytes)
{
  unsigned long long value = 0;
  int i;
  for (i = 7; i >= 0; i--)
    value = value << 8 | bytes[i];
  return value;
}

/* Data blocks from fault_block on, fault_count of them, go out with sync header fault_sync.
   Returns the cycle of the start block. */
static int fault_block = -1, fault_count, fault_sync;

static unsigned long long send_frame(const unsigned char *frame, unsigned length)
{
  static const unsigned char terminate[8] = {0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};
  unsigned char last[8] = {0};
  unsigned long long start = cycle;
  unsigned i;
  int block = 0;

  send_block(0xD555555555555578ULL, 1);
  for (i = 0; i + 8 <= length; i += 8, block++) {
    int faulty = fault_block >= 0 && block >= fault_block && block < fault_block + fault_count;
    send_block(block_of(frame + i), faulty ? (unsigned)fault_sync : 2);
  }
  fault_block = -1;
  last[0] = terminate[length - i];
  memcpy(last + 1, frame + i, length - i);
  send_block(block_of(last), 1);
  send_idles(2);
  return start;
}

/* IPv4 UDP frame to 239.1.2.3 port 5000 with the given feed payload */
static unsigned udp_frame(unsigned char *frame, const unsigned char *payload, unsigned payload_length)
{
  static const unsigned char header[14] = {0x01, 0x00, 0x5E, 0x01, 0x02, 0x03, 0x02, 0x00, 0x00, 0x00, 0x00, 0x01,
                                           0x08, 0x00};
  unsigned char *ip = frame + 14, *udp = frame + 34;
  unsigned check, total = 28 + payload_length, length = 14 + total;

  memset(frame, 0, 256);
  memcpy(frame, header, 14);
  ip[0] = 0x45;
  ip[2] = (unsigned char)(total >> 8);
  ip[3] = (unsigned char)total;
  ip[4] = 0x12;
  ip[5] = 0x34;
  ip[8] = 64;
  ip[9] = 17;
  ip[12] = 10;
  ip[15] = 1;
  ip[16] = 239;
  ip[17] = 1;
  ip[18] = 2;
  ip[19] = 3;
  check = ~ones_sum(ip, 20) & 0xFFFFu;
  ip[10] = (unsigned char)(check >> 8);
  ip[11] = (unsigned char)check;
  udp[0] = 0x04;
  udp[1] = 0xD2;
  udp[2] = 0x13;
  udp[3] = 0x88;
  udp[4] = (unsigned char)((total - 20) >> 8);
  udp[5] = (unsigned char)(total - 20);
  memcpy(frame + 42, payload, payload_length);
  if (length < 60)
    length = 60;
  put_le(frame + length, crc32(0L, frame, length), 4);
  return length + 4;
}

/* feed payload: packet header, then one 32-byte message of type 0x41 */
static unsigned feed_frame(unsigned char *frame, unsigned instr, long long price, unsigned qty, unsigned seq)
{
  unsigned char payload[40] = {0};
  payload[0] = 3;
  put_le(payload + 2, 1, 2);
  put_le(payload + 4, seq, 4);
  put_le(payload + 8, 32, 2);
  payload[10] = 0x41;
  put_le(payload + 12, instr, 4);
  put_le(payload + 16, (unsigned long long)price, 8);
  put_le(payload + 24, qty, 4);
  return udp_frame(frame, payload, sizeof payload);
}

static void reg_write(unsigned addr, unsigned data)
{
  afm_reg_write(addr, data, 0xF);
}

/* the lock fields of STATUS in 10GBASE-R as the model holds them */
static unsigned status_lock(void)
{
  unsigned status = afm_status();
  return status & 1u ? status | AF_STATUS_LINK_UP : status;
}

static void read_expect(unsigned addr, unsigned data, unsigned resp, const char *what)
{
  if (addr == AF_STATUS)
    data |= status_lock();
  check(afm_reg_read_check(addr, data, resp) == 0, what);
}

static void table_write(unsigned way, unsigned long long threshold, unsigned instr, unsigned word3)
{
  reg_write(AF_TT_DATA(0), (unsigned)threshold);
  reg_write(AF_TT_DATA(1), (unsigned)(threshold >> 32));
  reg_write(AF_TT_DATA(2), instr);
  reg_write(AF_TT_DATA(3), word3);
  reg_write(AF_TT_CMD, AF_TT_SET(instr) | way << AF_TT_CMD_WAY_SHIFT | AF_TT_OP_WRITE_ARM << AF_TT_CMD_OP_SHIFT);
  read_expect(AF_STATUS, status_idle, 0, "STATUS between table commands");
}

static void send_tx(const unsigned char *bytes, unsigned length)
{
  unsigned i;
  for (i = 0; i < length; i++)
    afm_tx_byte(bytes[i]);
}

static void send_copy(const unsigned char *bytes, unsigned length)
{
  unsigned i;
  for (i = 0; i < length; i++)
    afm_copy_byte(bytes[i]);
}

/* message template 0, group 5 and the lines of order template 2 */
static void load_feed_and_template(void)
{
  unsigned line, word;

  reg_write(AF_MT_OFFSETS(0), 4 | 8 << 8 | 16 << 16);
  reg_write(AF_MT_TYPE(0), 0x41 | AF_MT_TYPE_ENABLE);
  reg_write(AF_GROUP_ADDR(5), 0xEF010203);
  reg_write(AF_GROUP_PORT(5), 5000 | AF_GROUP_PORT_ENABLE);
  for (line = 0; line < 5; line++) {
    unsigned char padded[16] = {0};
    memcpy(padded, order_template + 16 * line, line == 4 ? 10 : 16);
    for (word = 0; word < 4; word++)
      reg_write(AF_TR_DATA(word), padded[4 * word] | padded[4 * word + 1] << 8 | padded[4 * word + 2] << 16 |
                                  (unsigned)padded[4 * word + 3] << 24);
    reg_write(AF_TR_CMD, line | 2 << AF_TR_CMD_TMPL_SHIFT | AF_TR_CMD_WRITE);
    read_expect(AF_STATUS, 0, 0, "STATUS between template commands");
  }
}

static void configure(void)
{
  load_feed_and_template();
  reg_write(AF_TD_HDR(2), 14 | 34 << 8);
  reg_write(AF_TD_PATCH(2), 0x1F);
  reg_write(AF_TD_OFFSETS(2), 43 | 52 << 8 | 56 << 16 | 61u << 24);
  reg_write(AF_TD_SEQ(2), 0x01020304);
  reg_write(AF_TD_CTRL(2), AF_TD_CTRL_ENABLE | 74 << 16);
  table_write(1, 1000, 0x00012345, 10 | 2u << 24 | AF_TT_DATA3_VALID);
  table_write(0, 0, 0x00BEEF01, 7 | 2u << 24 | AF_TT_DATA3_VALID);
}

static void copy_check(const unsigned char *frame, unsigned length, unsigned failed, const char *what)
{
  send_copy(frame, length);
  check(afm_copy_end(failed) == 0, what);
}

/* receive rules, feed walk, sequence tracking and the freedom at fire; returns deliberate errors */
static int rules(void)
{
  unsigned char frame[256], payload[64];
  unsigned length, i, fires;

  afm_reset();
  status_idle = 0;
  scrambler = ~0ULL;
  configure();
  reg_write(AF_CTRL, AF_CTRL_ENABLE | AF_CTRL_HOST_TX_EN);
  send_idles(10);
  send_block(0x1E, 3);
  send_idles(20);
  afm_rx_slip(0);
  send_idles(67);
  length = feed_frame(frame, 0x7777, 5, 1, 99);
  send_frame(frame, length);
  check(afm_counter(AF_CNT_RX_FRAMES) == 0, "no frame before lock after a reported slip");
  send_idles(3);
  afm_host_tx_byte(0);
  afm_host_tx_end(1);
  status_idle = AF_STATUS_HOST_TX_SYNC;

  /* an invalid block before the fields complete stops the fire and keeps the arm */
  length = feed_frame(frame, 0x00012345, 990, 25, 100);
  fault_block = 2;
  fault_count = 1;
  fault_sync = 0;
  send_frame(frame, length);
  check(afm_counter(AF_CNT_TRIG_BAD) == 1, "TRIG_BAD on a known bad frame");
  check(afm_counter(AF_CNT_FIRE) == 0, "no fire on a known bad frame");
  copy_check(frame, length, 1, "copy of the frame with an invalid block");

  /* the same trigger on a good frame fires, and a TD_SEQ write in its start cycle is not seen */
  length = feed_frame(frame, 0x00012345, 990, 25, 100);
  send_frame(frame, length);
  for (i = 0; i < 60; i++) {
    payload[i] = (unsigned char)(0x80 + i);
    afm_host_tx_byte(payload[i]);
  }
  afm_host_tx_end(0);
  put_le(payload + 60, crc32(0L, payload, 60), 4);
  send_tx(payload, 64);
  check(afm_tx_end(0, cycle + 10) == 1, "a host frame passing a queued order is caught");
  afm_cycle(cycle + 20);
  reg_write(AF_TD_SEQ(2), 0x500);
  send_tx(order_expected, sizeof order_expected);
  check(afm_tx_end(0, cycle + 20) == 0, "order carries TD_SEQ from before the write");
  read_expect(AF_TD_SEQ(2), 0x500, 0, "TD_SEQ ends at the written value");
  copy_check(frame, length, 0, "copy of the good frame");

  /* sequence gap, then a duplicate */
  length = feed_frame(frame, 0x7777, 5, 1, 105);
  send_frame(frame, length);
  copy_check(frame, length, 0, "copy, gap frame");
  length = feed_frame(frame, 0x7777, 5, 1, 103);
  send_frame(frame, length);
  check(afm_counter(AF_CNT_SEQ_GAP) == 1, "SEQ_GAP");
  check(afm_counter(AF_CNT_SEQ_DUP) == 1, "SEQ_DUP");
  read_expect(AF_SEQ_EXPECTED(3), 106, 0, "SEQ_EXPECTED keeps the later number");
  afm_copy_backpressure(1);

  /* feed walk: short, truncated and overrun messages */
  memset(payload, 0, sizeof payload);
  payload[0] = 3;
  put_le(payload + 4, 106, 4);
  put_le(payload + 8, 12, 2);
  payload[10] = 0x41;
  put_le(payload + 20, 5, 2);
  length = udp_frame(frame, payload, 40);
  send_frame(frame, length);
  copy_check(frame, length, 0, "copy, short message frame after a dropped copy");
  put_le(payload + 4, 107, 4);
  put_le(payload + 20, 40, 2);
  length = udp_frame(frame, payload, 40);
  send_frame(frame, length);
  copy_check(frame, length, 0, "copy, truncated message frame");
  check(afm_counter(AF_CNT_FEED_OVERRUN) == 2, "FEED_OVERRUN");
  check(afm_counter(AF_CNT_FEED_SHORT) == 1, "FEED_SHORT");
  check(afm_counter(AF_CNT_FEED_TRUNC) == 1, "FEED_TRUNC");
  check(afm_counter(AF_CNT_COPY_DROP) == 1, "COPY_DROP");
  afm_copy_backpressure(0);

  /* clearing ENABLE may cancel an order that has not started */
  length = feed_frame(frame, 0x00BEEF01, -5, 9, 108);
  send_frame(frame, length);
  reg_write(AF_CTRL, AF_CTRL_HOST_TX_EN);
  check(afm_counter_check(AF_CNT_CANCEL, 1) == 0 && afm_counter_check(AF_CNT_CANCEL, 0) == 0,
        "CANCEL free after a disable");
  copy_check(frame, length, 0, "copy, frame before the disable");

  /* Sixteen bad headers inside a frame lose lock and close it. We lock again first, so that the
     sixteen fall in one window of 64 headers. */
  reg_write(AF_CTRL, AF_CTRL_ENABLE | AF_CTRL_HOST_TX_EN);
  afm_rx_gap(0, 64);
  send_idles(64);
  for (i = 0; i < 256; i++)
    frame[i] = (unsigned char)(i * 7);
  fault_block = 2;
  fault_count = 16;
  fault_sync = 3;
  send_frame(frame, 200);
  afm_rx_slip(0);
  check(afm_counter_check(AF_CNT_LOCK_LOSS(0), 2) == 0, "LOCK_LOSS after sixteen bad headers");
  check(afm_counter_check(AF_CNT_SYNC_HDR, 17) == 0, "SYNC_HDR");
  check(afm_counter_check(AF_CNT_FRAME_PCS, 2) == 0, "FRAME_PCS");
  copy_check(frame, 144, 1, "copy of the frame cut by lock loss");

  send_idles(80);

  /* a frame longer than its IP length counts LENGTH once */
  length = feed_frame(frame, 0x7777, 5, 1, 109);
  put_le(frame + 86, 0, 4);
  put_le(frame + 86, crc32(0L, frame, 86), 4);
  send_frame(frame, 90);
  copy_check(frame, 90, 1, "copy of a frame longer than its IP length");
  check(afm_counter_check(AF_CNT_LENGTH, 1) == 0, "LENGTH counted once");

  /* a runt, then host frames over the cap and aborted */
  length = feed_frame(frame, 0x7777, 5, 1, 109);
  send_frame(frame, 40);
  copy_check(frame, 40, 1, "copy of a runt");
  check(afm_counter_check(AF_CNT_RUNT, 1) == 0, "RUNT");
  reg_write(AF_HOST_TX_CAP, 30);
  for (i = 0; i < 40; i++)
    afm_host_tx_byte(i);
  afm_host_tx_end(0);
  afm_host_tx_byte(1);
  afm_host_tx_end(1);
  check(afm_counter_check(AF_CNT_HOST_OVER_CAP, 1) == 0, "HOST_OVER_CAP");
  check(afm_counter_check(AF_CNT_HOST_ABORT, 1) == 0, "HOST_ABORT");
  check(afm_counter_check(AF_CNT_RX_FRAMES, 10) == 0, "RX_FRAMES");
  check(afm_counter_check(AF_CNT_RX_FAIL, 4) == 0, "RX_FAIL");
  check(afm_counter_check(AF_CNT_LOOKUPS, 6) == 0, "LOOKUPS");

  /* a lookup while a table command may still be running can see either version */
  fires = afm_counter(AF_CNT_FIRE);
  table_write(1, 1000, 0x00012345, 10 | 2u << 24 | AF_TT_DATA3_VALID);
  reg_write(AF_TT_DATA(0), 500);
  reg_write(AF_TT_CMD, AF_TT_SET(0x00012345) | 1u << AF_TT_CMD_WAY_SHIFT | AF_TT_OP_WRITE_KEEP << AF_TT_CMD_OP_SHIFT);
  length = feed_frame(frame, 0x00012345, 990, 25, 110);
  send_frame(frame, length);
  copy_check(frame, length, 0, "copy, frame during a table command");
  check(afm_counter_check(AF_CNT_FIRE, fires) == 0 && afm_counter_check(AF_CNT_FIRE, fires + 1) == 0,
        "FIRE free while the threshold changes");
  reg_write(AF_TT_CMD, AF_TT_SET(0x00012345) | 1u << AF_TT_CMD_WAY_SHIFT | AF_TT_OP_READ << AF_TT_CMD_OP_SHIFT);
  read_expect(AF_STATUS, AF_STATUS_HOST_TX_SYNC, 0, "STATUS after the read command");
  read_expect(AF_TT_RDATA(0), 500, 0, "new threshold read back");
  read_expect(AF_TT_RARM, 1, 0, "either arm accepted once");
  read_expect(AF_TT_RARM, 1, 0, "arm then held");

  afm_rx_slip(0);
  return 2;
}

/* 40GBASE-R: the aggregate stream scrambled, dealt to four PCS lanes with markers every 16
   blocks, carried on swapped and skewed physical lanes */
#define AM_TEST_INTERVAL 15

static const unsigned am_test_marker[4] = {0x477690, 0xE6C4F0, 0x9B65C5, 0x3D79A2};
static const int am_physical_pcs[4] = {2, 0, 3, 1};
static const int am_skew[4] = {3, 0, 5, 1};

static unsigned long long am_lane_payload[4][4096];
static unsigned am_lane_sync[4][4096];
static unsigned am_lane_count[4];
static unsigned char am_bip[4];
static unsigned am_rounds;
static unsigned long long am_scrambler = ~0ULL;
static int am_bad_bip_lane = -1;

/* BIP3 bit by bit as IEEE 802.3 Clause 82 tabulates it */
static unsigned char am_bip_table(unsigned long long payload, unsigned sync)
{
  unsigned char bip = 0;
  int bit;
  for (bit = 0; bit < 66; bit++) {
    unsigned value = bit < 2 ? (sync >> bit) & 1u : (unsigned)(payload >> (bit - 2)) & 1u;
    int position = bit == 0 ? 3 : bit == 1 ? 4 : (bit - 2) % 8;
    bip ^= (unsigned char)(value << position);
  }
  return bip;
}

static void am_push(int pcs, unsigned long long payload, unsigned sync)
{
  am_lane_payload[pcs][am_lane_count[pcs]] = payload;
  am_lane_sync[pcs][am_lane_count[pcs]] = sync;
  am_lane_count[pcs]++;
  am_bip[pcs] ^= am_bip_table(payload, sync);
}

static void am_round(const unsigned long long plain[4], const unsigned sync[4])
{
  int pcs, i;
  if (am_rounds % (AM_TEST_INTERVAL + 1) == 0) {
    for (pcs = 0; pcs < 4; pcs++) {
      unsigned char bip3 = am_bip[pcs];
      unsigned long long marker = 0;
      unsigned m = am_test_marker[pcs];
      if (pcs == am_bad_bip_lane) {
        bip3 ^= 0x10;
        am_bad_bip_lane = -1;
      }
      for (i = 0; i < 3; i++) {
        marker |= (unsigned long long)((m >> (8 * i)) & 0xFFu) << (8 * i);
        marker |= (unsigned long long)(~(m >> (8 * i)) & 0xFFu) << (8 * (i + 4));
      }
      marker |= (unsigned long long)bip3 << 24 | (unsigned long long)(unsigned char)~bip3 << 56;
      am_bip[pcs] = 0;
      am_push(pcs, marker, 1);
    }
    am_rounds++;
  }
  for (pcs = 0; pcs < 4; pcs++) {
    unsigned long long out = 0;
    for (i = 0; i < 64; i++) {
      unsigned long long bit = (plain[pcs] >> i & 1) ^ (am_scrambler >> 38 & 1) ^ (am_scrambler >> 57 & 1);
      out |= bit << i;
      am_scrambler = (am_scrambler << 1 | bit) & ((1ULL << 58) - 1);
    }
    am_push(pcs, out, sync[pcs]);
  }
  am_rounds++;
}

/* blocks in stream order, four at a time */
static unsigned long long am_pending[4];
static unsigned am_pending_sync[4];
static int am_pending_count;

static void am_block(unsigned long long plain, unsigned sync)
{
  am_pending[am_pending_count] = plain;
  am_pending_sync[am_pending_count] = sync;
  if (++am_pending_count == 4) {
    am_round(am_pending, am_pending_sync);
    am_pending_count = 0;
  }
}

static void am_frame(const unsigned char *frame, unsigned length)
{
  static const unsigned char terminate[8] = {0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};
  unsigned char last[8] = {0};
  unsigned i;
  am_block(0xD555555555555578ULL, 1);
  for (i = 0; i + 8 <= length; i += 8)
    am_block(block_of(frame + i), 2);
  last[0] = terminate[length - i];
  memcpy(last + 1, frame + i, length - i);
  am_block(block_of(last), 1);
  am_block(0x1E, 1);
}

/* each physical lane sends its skew in idle-looking garbage first, then its PCS lane */
static void am_send(void)
{
  unsigned step, physical;
  for (step = 0; step < am_lane_count[0] + 8; step++) {
    for (physical = 0; physical < 4; physical++) {
      int pcs = am_physical_pcs[physical];
      long index = (long)step - am_skew[physical];
      if (index < 0)
        afm_rx_block(physical, 0x123456789ABCDEFULL * (step + 1), 2, cycle);
      else if ((unsigned long)index < am_lane_count[pcs])
        afm_rx_block(physical, am_lane_payload[pcs][index], am_lane_sync[pcs][index], cycle);
    }
    cycle += 3;
  }
}

static void forty(void)
{
  unsigned char frame[256];
  unsigned length, i, lane;

  afm_reset();
  reg_write(AF_AM_INTERVAL, AM_TEST_INTERVAL);
  reg_write(AF_CTRL, AF_MODE_40G << AF_CTRL_MODE_SHIFT);
  reg_write(AF_CTRL, AF_MODE_40G << AF_CTRL_MODE_SHIFT | AF_CTRL_ENABLE);
  for (i = 0; i < 400; i++)
    am_block(0x1E, 1);
  length = udp_frame(frame, (const unsigned char *)"forty gigabit frame, two of them", 32);
  am_frame(frame, length);
  for (i = 0; i < 40; i++)
    am_block(0x1E, 1);
  am_bad_bip_lane = 2;
  am_frame(frame, length);
  for (i = 0; i < 80; i++)
    am_block(0x1E, 1);
  am_send();

  check((afm_status() & 0x1FFu) == 0x1FFu, "40G lanes locked and aligned");
  check(afm_counter_check(AF_CNT_RX_FRAMES, 2) == 0, "40G frames received");
  check(afm_counter_check(AF_CNT_RX_PASS, 2) == 0, "40G frames passed");
  for (lane = 0; lane < 4; lane++)
    check(afm_counter_check(AF_CNT_BIP(lane), lane == 2) == 0, "one BIP error on PCS lane 2");
  check(afm_counter_check(AF_CNT_AM_LOCK_LOSS, 0) == 0, "no marker lock loss");
  for (i = 0; i < 2; i++) {
    send_copy(frame, length);
    check(afm_copy_end(i == 0) == 0, "40G frame copied");
  }
}

int main(void)
{
  static const unsigned char crc_vector[] = "123456789";
  static const unsigned char ip_vector[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                                              0xB8, 0x61, 0xC0, 0xA8, 0x00, 0x01, 0xC0, 0xA8, 0x00, 0xC7};
  unsigned char frame[256], host[64], host_expected[64], giant[120];
  unsigned long long start;
  unsigned length, i;
  int expected_errors = 0;

  /* vectors */
  check(crc32(0L, crc_vector, 9) == 0xCBF43926u, "CRC-32 of 123456789");
  check(ones_sum(ip_vector, 20) == 0xFFFF, "IPv4 header checksum vector");
  check(ones_sum(order_expected + 14, 20) == 0xFFFF, "order IPv4 header checksum");
  check(ones_sum(killed_expected + 14, 20) == 0xFFFF, "killed order IPv4 header checksum");
  check(crc32(0L, order_expected, 74) == (unsigned)(order_expected[74] | order_expected[75] << 8 |
                                                     order_expected[76] << 16 | (unsigned)order_expected[77] << 24),
        "order FCS");

  afm_reset();
  afm_set_verbose(0);

  /* reset values and register rules */
  read_expect(AF_ID, AF_ID_VALUE, 0, "ID");
  read_expect(AF_VERSION, AF_VERSION_VALUE, 0, "VERSION");
  read_expect(AF_CTRL, 0, 0, "CTRL reset");
  read_expect(AF_MAX_FRAME, 1522, 0, "MAX_FRAME reset");
  read_expect(AF_MARGIN_25G, 64, 0, "MARGIN_25G reset");
  read_expect(AF_AM_MARKER(2), 0x9B65C5, 0, "AM_MARKER[2] reset");
  read_expect(AF_TD_CTRL(5), 60u << 16, 0, "TD_CTRL reset");
  read_expect(AF_LAT_MIN, 0xFFFFFFFFu, 0, "LAT_MIN");
  read_expect(0x0038, 0, 2, "unmapped read answers SLVERR");
  check(afm_reg_write_check(0x0038, 2) == 0 && afm_reg_write_check(AF_TD_SEQ(3), 0) == 0, "write responses");
  read_expect(0x20B0, 0, 0, "counter gap reads zero");
  check(afm_reg_read_check(0x0038, 0, 0) == 1, "OKAY on an unmapped address is caught");
  expected_errors++;
  reg_write(AF_MAX_FRAME, 3000);
  read_expect(AF_MAX_FRAME, 2048, 0, "MAX_FRAME saturates at 2048");
  reg_write(AF_MAX_FRAME, 10);
  read_expect(AF_MAX_FRAME, 64, 0, "MAX_FRAME floor of 64");
  reg_write(AF_MAX_FRAME, 1522);
  afm_reg_write(AF_MARGIN_10G, 0x00000155, 0x2);
  read_expect(AF_MARGIN_10G, 0x120, 0, "byte strobes");
  reg_write(AF_MARGIN_10G, 32);
  reg_write(AF_MT_OFFSETS(0), 4 | 6 << 8 | 20 << 16);
  reg_write(AF_MT_TYPE(1), 0x41 | AF_MT_TYPE_ENABLE);
  read_expect(AF_MT_TYPE(1), 0, 0, "MT_TYPE enable refused");
  read_expect(AF_FLAGS, AF_FLAGS_MSG_TMPL_REFUSED, 0, "MSG_TMPL_REFUSED");
  reg_write(AF_FLAGS, AF_FLAGS_MSG_TMPL_REFUSED);
  read_expect(AF_FLAGS, 0, 0, "FLAGS cleared");

  /* feed, group and order template */
  load_feed_and_template();
  reg_write(AF_TR_CMD, 2 | 2 << AF_TR_CMD_TMPL_SHIFT);
  read_expect(AF_STATUS, 0, 0, "STATUS after template read");
  read_expect(AF_TR_DATA(2), 0x00006124, 0, "template line read back");
  reg_write(AF_TD_HDR(2), 14 | 34 << 8);
  reg_write(AF_TD_PATCH(2), 0x1F);
  reg_write(AF_TD_OFFSETS(2), 43 | 52 << 8 | 56 << 16 | 61u << 24);
  reg_write(AF_TD_SEQ(2), 0x01020304);
  reg_write(AF_TD_CTRL(2), AF_TD_CTRL_ENABLE | 74 << 16);
  reg_write(AF_TD_CTRL(2), AF_TD_CTRL_ENABLE | 80 << 16);
  read_expect(AF_TD_CTRL(2), AF_TD_CTRL_ENABLE | 74 << 16, 0, "LENGTH of a busy template kept");
  reg_write(AF_TD_HDR(2), 0);
  read_expect(AF_TD_HDR(2), 14 | 34 << 8, 0, "TD_HDR of a busy template kept");
  read_expect(AF_FLAGS, AF_FLAGS_TMPL_DESC_REFUSED, 0, "TMPL_DESC_REFUSED");
  reg_write(AF_FLAGS, 0xFF);

  /* trigger table: fires at price <= 1000, and at price <= 0 */
  table_write(1, 1000, 0x00012345, 10 | 2u << 24 | AF_TT_DATA3_VALID);
  table_write(0, 0, 0x00BEEF01, 7 | 2u << 24 | AF_TT_DATA3_VALID);

  reg_write(AF_CTRL, AF_CTRL_ENABLE | AF_CTRL_HOST_TX_EN);
  reg_write(AF_CTRL, AF_CTRL_ENABLE | AF_CTRL_HOST_TX_EN | 1 << AF_CTRL_MODE_SHIFT);
  read_expect(AF_CTRL, AF_CTRL_ENABLE | AF_CTRL_HOST_TX_EN, 0, "MODE kept while enabled");
  read_expect(AF_FLAGS, AF_FLAGS_MODE_IGNORED, 0, "MODE_IGNORED");
  reg_write(AF_AM_INTERVAL, 5);
  read_expect(AF_AM_INTERVAL, 16383, 0, "AM_INTERVAL kept while enabled");

  /* a good feed frame fires order 0 */
  send_idles(70);
  length = feed_frame(frame, 0x00012345, 990, 25, 100);
  start = send_frame(frame, length);
  check(afm_counter(AF_CNT_FIRE) == 1, "first trigger fires");
  send_tx(order_expected, sizeof order_expected);
  check(afm_tx_end(0, cycle) == 0, "order 0 matches the hand-computed bytes");
  check(afm_last_tx_kind() == 1, "order 0 is good");
  check(afm_last_trigger_cycle() == start + 9, "trigger cycle is the block holding byte 69");
  send_copy(frame, length);
  check(afm_copy_end(1) == 0, "first copy after reset flagged failed");

  /* a feed frame with a bad FCS fires order 1, which is killed */
  length = feed_frame(frame, 0x00BEEF01, -5, 9, 101);
  frame[85] ^= 0x40;
  send_frame(frame, length);
  send_tx(killed_expected, sizeof killed_expected);
  check(afm_tx_end(1, cycle) == 0, "order 1 matches the killed form");
  check(afm_last_tx_kind() == 2, "order 1 is killed");
  send_copy(frame, length);
  check(afm_copy_end(1) == 0, "copy of the failed frame");

  /* host frames: the first after reset is dropped */
  memset(host, 0, sizeof host);
  for (i = 0; i < 20; i++)
    host[i] = (unsigned char)(0x30 + i);
  afm_host_tx_byte(0);
  afm_host_tx_end(1);
  read_expect(AF_STATUS, AF_STATUS_HOST_TX_SYNC, 0, "HOST_TX_SYNC");
  for (i = 0; i < 20; i++)
    afm_host_tx_byte(host[i]);
  afm_host_tx_end(0);
  memset(host_expected, 0, sizeof host_expected);
  memcpy(host_expected, host, 20);
  put_le(host_expected + 60, crc32(0L, host_expected, 60), 4);
  send_tx(host_expected, 64);
  check(afm_tx_end(0, cycle) == 0, "host frame padded to 60");
  send_tx(host_expected, 63);
  check(afm_tx_end(0, cycle) == 1, "a frame nobody sent is caught");
  expected_errors++;

  /* counters and state */
  check(afm_counter_check(AF_CNT_RX_FRAMES, 2) == 0, "RX_FRAMES");
  check(afm_counter_check(AF_CNT_RX_PASS, 1) == 0, "RX_PASS");
  check(afm_counter_check(AF_CNT_RX_FAIL, 1) == 0, "RX_FAIL");
  check(afm_counter_check(AF_CNT_FCS, 1) == 0, "FCS");
  check(afm_counter_check(AF_CNT_FEED_FRAMES, 2) == 0, "FEED_FRAMES");
  check(afm_counter_check(AF_CNT_MSG_MATCH, 2) == 0, "MSG_MATCH");
  check(afm_counter_check(AF_CNT_LOOKUPS, 2) == 0, "LOOKUPS");
  check(afm_counter_check(AF_CNT_FIRE, 2) == 0, "FIRE");
  check(afm_counter_check(AF_CNT_ORDER_GOOD, 1) == 0, "ORDER_GOOD");
  check(afm_counter_check(AF_CNT_KILL, 1) == 0, "KILL");
  check(afm_counter_check(AF_CNT_CANCEL, 0) == 0, "CANCEL");
  check(afm_counter_check(AF_CNT_HOST_TX, 1) == 0, "HOST_TX");
  check(afm_counter_check(AF_CNT_COPY_FRAMES, 2) == 0, "COPY_FRAMES");
  check(afm_counter_check(AF_CNT_SYNC_HDR, 0) == 0, "SYNC_HDR");
  check(afm_counter_check(AF_CNT_RX_FRAMES, 5) == 1, "a wrong counter is caught");
  expected_errors++;
  read_expect(AF_SEQ_EXPECTED(3), 101, 0, "SEQ_EXPECTED after the passed frame");
  read_expect(AF_SEQ_VALID(0), 1u << 3, 0, "SEQ_VALID");
  read_expect(AF_TD_SEQ(2), 0x01020306, 0, "TD_SEQ advanced by both orders");
  reg_write(AF_TT_CMD, AF_TT_SET(0x00012345) | 1u << AF_TT_CMD_WAY_SHIFT | AF_TT_OP_READ << AF_TT_CMD_OP_SHIFT);
  read_expect(AF_STATUS, AF_STATUS_HOST_TX_SYNC, 0, "STATUS after table read");
  check(afm_reg_read_check(AF_STATUS, AF_STATUS_HOST_TX_SYNC | status_lock() | 2u, 0) == 1,
        "block lock on an unused lane is caught");
  check(afm_reg_read_check(AF_STATUS, AF_STATUS_HOST_TX_SYNC | status_lock() | 1u << AF_STATUS_QUEUE_SHIFT, 0) == 1,
        "QUEUE_COUNT with no order waiting is caught");
  check(afm_reg_write_check(AF_CTRL, 2) == 1 && afm_reg_write_check(0x0038, 0) == 1,
        "a wrong write response is caught");
  check(afm_counter_check(AF_CNT_HOST_ABORT, 1) == 1, "the dummy frame after reset is not counted");
  /* two reports for the lane, one for the queue, two responses and one counter */
  expected_errors += 6;
  read_expect(AF_TT_RDATA(2), 0x00012345, 0, "TT_RDATA instrument");
  read_expect(AF_TT_RARM, 0, 0, "fire cleared the arm");

  /* loss of signal, then a giant after lock returns */
  afm_rx_gap(0, 40);
  afm_rx_gap(0, 24);
  check(afm_counter_check(AF_CNT_RX_TIMEOUT, 1) == 0, "RX_TIMEOUT");
  check(afm_counter_check(AF_CNT_LOCK_LOSS(0), 1) == 0, "LOCK_LOSS[0]");
  reg_write(AF_MAX_FRAME, 100);
  send_idles(70);
  for (i = 0; i < sizeof giant; i++)
    giant[i] = (unsigned char)i;
  send_frame(giant, sizeof giant);
  check(afm_counter_check(AF_CNT_GIANT, 1) == 0, "GIANT");
  send_copy(giant, 100);
  check(afm_copy_end(1) == 0, "giant copied with MAX_FRAME bytes");

  /* CNT_CLEAR */
  reg_write(AF_CMD, AF_CMD_CNT_CLEAR);
  check(afm_counter_check(AF_CNT_RX_FRAMES, 0) == 0, "counters cleared");
  read_expect(AF_SEQ_VALID(0), 0, 0, "sequence state cleared");

  check(afm_orders_seen() == 2, "orders seen");

  expected_errors += rules();
  forty();
  check(afm_final() == expected_errors, "model error count");
  printf("selftest %s, %d failures\n", failures ? "FAILED" : "passed", failures);
  return failures ? 1 : 0;
}
