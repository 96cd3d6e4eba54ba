/* Alford-T2T transaction-level reference model */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "af_model.h"
#include "../../sw/af_t2t_regs.h"

#define LANES          4
#define FRAME_BUF      (AF_LENGTH_LIMIT + 16)
#define QUEUE_DEPTH    8
#define TT_BUSY_LIMIT  256
#define TR_BUSY_LIMIT  64
#define SEQ_HISTORY    64
#define NEVER          (~0ULL)
#define RECENT_LOOKUPS 16
#define RECENT_WINDOW  8
#define ORDER_TIMEOUT  2000
#define CLEAR_WINDOW   16
#define HOST_AFTER_FIRE 12
#define FIRE_BOUND 16
#define EVENT_HISTORY  256
#define DESKEW_DEPTH   48

enum { ARM_CLEAR, ARM_SET, ARM_UNKNOWN };
enum { VERDICT_PENDING, VERDICT_PASS, VERDICT_FAIL };
enum { RX_IDLE, RX_PREAMBLE, RX_FRAME, RX_DISCARD };
enum { ORDER_WAITING, ORDER_SEEN_GOOD, ORDER_SEEN_KILLED, ORDER_ABSENT };
enum { FIRE_SURE, FIRE_MAYBE_BAD, FIRE_MAYBE_FULL, FIRE_MAYBE_ARM };

/* configuration and register state */
struct descriptor {
  unsigned ctrl, hdr, patch, offsets;
};

struct seq_event {
  unsigned long long cycle;
  int is_write;
  unsigned value;
};

struct tmpl_seq {
  unsigned base;
  struct seq_event events[SEQ_HISTORY];
  int count;
};

struct entry {
  uint64_t threshold;
  unsigned instr, word3;
  int arm;
  unsigned epoch;
};

struct counted_event {
  unsigned long long cycle;
  unsigned index;
};

struct counter {
  unsigned long long lo, hi;
  int free;
};

/* receive side */
struct lane {
  int locked, ignore, good, invalid;
  int slips_reported, slips_expected, slip_waiting, slip_spare, seen, held;
  unsigned long long hist, gap, last_cycle;
};

/* 40GBASE-R marker lock and deskew FIFO of one physical lane */
struct deskew_entry {
  unsigned long long payload, cycle;
  unsigned sync;
  int mark;
};

struct am_lane {
  int locked, pcs, candidate, misses, bip_check, storing, next_mark;
  unsigned count;
  unsigned char bip;
  struct deskew_entry fifo[DESKEW_DEPTH];
  unsigned head, len;
};

/* a block read out of the deskew, decoded in the cycle it reaches the decoder */
struct read_entry {
  unsigned long long payload, stamp, leave;
  unsigned sync;
  int slot;
};

#define READ_QUEUE 64

enum { ALIGN_IDLE, ALIGN_ATTEMPT, ALIGN_DONE };

struct frame_rec {
  int verdict;
  int feed_valid, either;
  unsigned channel, seq, count;
  unsigned long long close_cycle;
};

struct rx_frame {
  unsigned char bytes[FRAME_BUF];
  unsigned len;
  unsigned rec;
  long long bad_block;
  unsigned long long bad_cycle;
  int pcs_fail, giant;

  int l2_done, ipv4, tags, h;
  int ip_done, ip_bad, ihl, total, mf_or_offset, proto, ip_dst;
  int udp_done, udp_bad, udp_dst, udp_len, udp_start;
  int feed, feed_done, walk_end, either;
  unsigned payload_end, walk_pos;
  int msg_pending;
  unsigned msg_field_end, msg_instr_off, msg_price_off, msg_qty_off;
  int long_bad;
  long long long_block;
};

/* orders and expected frames */
struct order {
  unsigned tmpl;
  struct descriptor desc;
  unsigned char image[AF_TMPL_BYTES];
  uint64_t price;
  unsigned instr, qty;
  unsigned rec;
  unsigned set, way, epoch;
  unsigned long long trigger_cycle;
  int fire_kind;
  int status;
  int must_good_checked;
  int before_clear, end_before_clear;
  int may_cancel, timed_out;
  unsigned long long cancel_cycle;
  int alt_tmpl;
  unsigned alt_qty;
  struct descriptor alt_desc;
  unsigned char alt_image[AF_TMPL_BYTES];
};

struct recent_lookup {
  int valid, known_bad, soft, order;
  int arm_before[AF_TABLE_WAYS];
  unsigned long long cycle;
  unsigned instr, qty, rec;
  uint64_t price;
};

struct table_command {
  int valid;
  unsigned set, way, op;
  struct entry old;
};

struct host_frame {
  unsigned char *bytes;
  unsigned len;
};

struct copy_frame {
  unsigned char *bytes;
  unsigned len, alt_len;
  unsigned rec;
  int loose;
};

static struct {
  int verbose;
  unsigned long long cycle;
  int errors;

  unsigned ctrl, flags, flags_free;
  unsigned margin[3], max_frame, host_tx_cap;
  unsigned am_interval, am_bip_pos, am_marker[LANES];
  unsigned mt_type[AF_NUM_MSG_TMPL], mt_offsets[AF_NUM_MSG_TMPL];
  unsigned group_addr[AF_NUM_GROUPS], group_port[AF_NUM_GROUPS];
  struct descriptor desc[AF_NUM_TMPL];
  unsigned desc_free[AF_NUM_TMPL];
  struct tmpl_seq seq[AF_NUM_TMPL];
  unsigned char tmpl_ram[AF_NUM_TMPL][AF_TMPL_BYTES];
  unsigned tr_data[4], tr_data_prev[4];
  int tr_pending;
  unsigned long long tr_since;
  unsigned tt_data[4], tt_rdata[4], tt_rdata_prev[4];
  int tt_rarm, tt_rarm_prev, tt_rarm_free;
  int tt_pending;
  unsigned long long tt_since;
  struct entry table[AF_TABLE_SETS][AF_TABLE_WAYS];
  struct table_command cmd;
  struct recent_lookup recent[RECENT_LOOKUPS];
  unsigned recent_next;
  unsigned ip_id;

  struct counter cnt[AF_NUM_COUNTERS];
  struct counted_event events[EVENT_HISTORY];
  unsigned event_next;

  unsigned seq_expected[AF_NUM_CHANNELS], seq_expected_prev[AF_NUM_CHANNELS];
  unsigned long long seq_valid, seq_valid_prev, seq_unsure;
  int group_either;

  struct lane lanes[LANES];
  int rx_state, rx_start_lane4;
  long long block_index;
  unsigned long long block_cycle;
  struct rx_frame frame;

  struct am_lane am[LANES];
  int align, next_pcs, load_only, mode_settle, round_mark, last_slot, loose_close;

  /* frame boundaries of the beat whose slot 0 was decoded last, and beats with two of them */
  int beat_closed, beat_opened;
  unsigned beats[AFM_BEAT_KINDS];
  unsigned long long stamp, aggregate_hist, aligned_cycle, last_leave, block_clock;
  struct read_entry reads[READ_QUEUE];
  unsigned read_head, read_len;

  struct frame_rec *recs;
  unsigned rec_count, rec_cap;

  struct order *orders;
  unsigned order_count, order_cap, order_head;
  unsigned orders_seen;
  long long last_matched;

  struct host_frame *hosts;
  unsigned host_count, host_cap, host_head;
  unsigned char host_buf[8192];
  unsigned host_len;
  int host_sync, host_dropping;
  unsigned hosts_seen;

  struct copy_frame *copies;
  unsigned copy_count, copy_cap, copy_head;
  int copy_backpressure, first_copy_done;
  unsigned copy_clear_mark;
  unsigned timing_guesses;
  int tx_cut_allowed;
  unsigned long long host_sync_cycle;
  unsigned long long lat_last, lat_min, lat_max, lat_count, clear_cycle;
  unsigned copies_seen, copies_dropped;

  unsigned char tx_buf[8192];
  unsigned tx_len;
  unsigned char copy_buf[8192];
  unsigned copy_len;
  unsigned long long last_trigger;
  int last_kind;
} m;

/* comparisons for the testbench's summary, kept through afm_reset */
static unsigned long long checks[AFM_CHECK_KINDS];

/* set by afm_slip_reports, kept through afm_reset */
static int slip_reports;

static void report(const char *fmt, ...)
{
  va_list args;
  m.errors++;
  printf("afm error: ");
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void note(int level, const char *fmt, ...)
{
  va_list args;
  if (m.verbose < level)
    return;
  printf("afm: ");
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

/* counters */
static void log_event(unsigned index)
{
  m.events[m.event_next % EVENT_HISTORY].cycle = m.cycle;
  m.events[m.event_next % EVENT_HISTORY].index = index;
  m.event_next++;
}

static void count(unsigned index)
{
  m.cnt[index].lo++;
  m.cnt[index].hi++;
  log_event(index);
}

static void count_maybe(unsigned index)
{
  m.cnt[index].hi++;
  log_event(index);
}

static void count_bool(unsigned index, int sure, int maybe)
{
  if (sure)
    count(index);
  else if (maybe)
    count_maybe(index);
}

static unsigned mode(void)
{
  return (m.ctrl & AF_CTRL_MODE_MASK) >> AF_CTRL_MODE_SHIFT;
}

static int enabled(void)
{
  return (m.ctrl & AF_CTRL_ENABLE) != 0;
}

/* ones' complement helpers */
static unsigned fold(unsigned long long sum)
{
  while (sum >> 16)
    sum = (sum & 0xFFFFu) + (sum >> 16);
  return (unsigned)sum;
}

static unsigned ones_sum(const unsigned char *bytes, unsigned length)
{
  unsigned long long sum = 0;
  unsigned i;
  for (i = 0; i + 1 < length; i += 2)
    sum += (unsigned)bytes[i] << 8 | bytes[i + 1];
  if (length & 1)
    sum += (unsigned)bytes[length - 1] << 8;
  return fold(sum);
}

static unsigned get16(const unsigned char *p)
{
  return (unsigned)p[0] << 8 | p[1];
}

static unsigned get32le(const unsigned char *p)
{
  return (unsigned)p[0] | (unsigned)p[1] << 8 | (unsigned)p[2] << 16 | (unsigned)p[3] << 24;
}

static unsigned crc_of(const unsigned char *bytes, unsigned length)
{
  return (unsigned)crc32(0L, bytes, length);
}

/* growable arrays */
static void *grow(void *base, unsigned *cap, unsigned need, size_t size)
{
  if (need <= *cap)
    return base;
  *cap = *cap ? *cap * 2 : 256;
  if (*cap < need)
    *cap = need;
  base = realloc(base, *cap * size);
  if (!base) {
    fprintf(stderr, "afm: out of memory\n");
    exit(2);
  }
  return base;
}

static struct frame_rec *new_rec(void)
{
  struct frame_rec *rec;
  m.recs = grow(m.recs, &m.rec_cap, m.rec_count + 1, sizeof *m.recs);
  rec = &m.recs[m.rec_count++];
  memset(rec, 0, sizeof *rec);
  rec->verdict = VERDICT_PENDING;
  return rec;
}

/* TD_SEQ history */
static unsigned seq_at(unsigned tmpl, unsigned long long cutoff, int all)
{
  struct tmpl_seq *s = &m.seq[tmpl];
  unsigned value = s->base;
  int i;
  for (i = 0; i < s->count; i++) {
    if (!all && s->events[i].cycle >= cutoff)
      continue;
    value = s->events[i].is_write ? s->events[i].value : value + 1;
  }
  return value;
}

static void seq_event(unsigned tmpl, unsigned long long cycle, int is_write, unsigned value)
{
  struct tmpl_seq *s = &m.seq[tmpl];
  int i;
  if (s->count == SEQ_HISTORY) {
    s->base = s->events[0].is_write ? s->events[0].value : s->base + 1;
    memmove(&s->events[0], &s->events[1], (SEQ_HISTORY - 1) * sizeof s->events[0]);
    s->count--;
  }
  for (i = s->count; i > 0 && s->events[i - 1].cycle > cycle; i--)
    s->events[i] = s->events[i - 1];
  s->events[i].cycle = cycle;
  s->events[i].is_write = is_write;
  s->events[i].value = value;
  s->count++;
}

/* order bookkeeping */
static unsigned unresolved_orders(int tmpl)
{
  unsigned i, n = 0;
  for (i = m.order_head; i < m.order_count; i++)
    if (m.orders[i].status == ORDER_WAITING && (tmpl < 0 || m.orders[i].tmpl == (unsigned)tmpl))
      n++;
  return n;
}

static int margin_safe(void)
{
  unsigned margin = m.margin[mode() > 2 ? 0 : mode()];
  if (mode() == AF_MODE_10G)
    return margin >= 28;
  if (mode() == AF_MODE_25G)
    return margin >= 47;
  return margin >= 123;
}

static int order_optional(const struct order *order)
{
  return order->fire_kind != FIRE_SURE || order->may_cancel || m.recs[order->rec].verdict == VERDICT_FAIL;
}

static void check_order_verdict(struct order *order)
{
  struct frame_rec *rec = &m.recs[order->rec];
  if (order->must_good_checked || rec->verdict == VERDICT_PENDING)
    return;
  checks[AFM_CHECK_VERDICTS]++;
  if (order->status == ORDER_SEEN_GOOD && rec->verdict != VERDICT_PASS)
    report("order on failed trigger frame left with a good FCS (trigger cycle %llu)",
           order->trigger_cycle);
  if (order->status == ORDER_SEEN_KILLED && rec->verdict == VERDICT_PASS && margin_safe())
    report("order on a passed trigger frame was killed (trigger cycle %llu)", order->trigger_cycle);
  order->must_good_checked = 1;
}

/* The design places the fire register 5 cycles after the completing block, so in 10GBASE-R and
   25GBASE-R a cause found more than FIRE_BOUND cycles later cannot have stopped the fire. In
   40GBASE-R the stamps of the two differ by the skew, so every later cause may have. */
static int fired_before(const struct order *order, const struct rx_frame *f)
{
  return mode() != AF_MODE_40G && f->bad_cycle > order->trigger_cycle + FIRE_BOUND;
}

static void cancel_unstarted(void)
{
  unsigned i;
  for (i = m.order_head; i < m.order_count; i++)
    if (m.orders[i].status == ORDER_WAITING) {
      m.orders[i].may_cancel = 1;
      m.orders[i].cancel_cycle = m.cycle;
    }
}

/* ----------------------------------------------------------------------------------------------
 * Receive frames
 * ---------------------------------------------------------------------------------------------- */

enum { CLOSE_NORMAL, CLOSE_ERROR, CLOSE_GIANT, CLOSE_LOCK };

static void mark_bad(struct rx_frame *f)
{
  if (f->bad_block < 0) {
    f->bad_block = m.block_index;
    f->bad_cycle = m.block_cycle;
  }
}

static int group_match(unsigned addr, unsigned port)
{
  int g;
  for (g = 0; g < AF_NUM_GROUPS; g++)
    if ((m.group_port[g] & AF_GROUP_PORT_ENABLE) && m.group_addr[g] == addr &&
        (m.group_port[g] & 0xFFFFu) == port)
      return 1;
  return 0;
}

/* While group writes race feed frames on purpose, a frame sent to a programmed group's address and
   port may have seen either value of its ENABLE. Such a frame is walked as a feed frame whose counts
   and orders are all optional, and its channel's sequence state becomes unknown until the clear. */
static int group_decide(struct rx_frame *f, unsigned addr, unsigned port)
{
  int g;
  if (m.group_either)
    for (g = 0; g < AF_NUM_GROUPS; g++)
      if (m.group_addr[g] == addr && (m.group_port[g] & 0xFFFFu) == port) {
        f->either = 1;
        return 1;
      }
  return group_match(addr, port);
}

static void feed_count(const struct rx_frame *f, unsigned index)
{
  if (f->either)
    count_maybe(index);
  else
    count(index);
}

void afm_group_either(unsigned on)
{
  m.group_either = on != 0;
}

static void fire(struct rx_frame *f, unsigned instr, uint64_t price, unsigned qty);

static void walk(struct rx_frame *f)
{
  while (f->feed_done && !f->walk_end) {
    unsigned pos = f->walk_pos, length, type, offsets, instr_off, price_off, qty_off, field_end;
    int t, match = -1;

    if (f->msg_pending) {
      if (f->len < f->msg_field_end)
        return;
      fire(f, get32le(&f->bytes[f->msg_instr_off]),
           (uint64_t)get32le(&f->bytes[f->msg_price_off]) |
               (uint64_t)get32le(&f->bytes[f->msg_price_off + 4]) << 32,
           get32le(&f->bytes[f->msg_qty_off]));
      f->msg_pending = 0;
      continue;
    }

    if (pos >= f->payload_end) {
      f->walk_end = 1;
      return;
    }
    if (pos + 2 > f->payload_end) {
      if (f->len > pos) {
        feed_count(f, AF_CNT_FEED_TRUNC);
        f->walk_end = 1;
      }
      return;
    }
    if (f->len < pos + 2)
      return;
    length = f->bytes[pos] | (unsigned)f->bytes[pos + 1] << 8;
    if (length < 8) {
      feed_count(f, AF_CNT_FEED_SHORT);
      f->walk_end = 1;
      return;
    }
    if (pos + length > f->payload_end) {
      feed_count(f, AF_CNT_FEED_TRUNC);
      f->walk_end = 1;
      return;
    }
    if (f->len < pos + 3)
      return;
    type = f->bytes[pos + 2];
    for (t = 0; t < AF_NUM_MSG_TMPL; t++)
      if ((m.mt_type[t] & AF_MT_TYPE_ENABLE) && (m.mt_type[t] & 0xFFu) == type) {
        match = t;
        break;
      }
    f->walk_pos = pos + length;
    if (match < 0)
      continue;

    offsets = m.mt_offsets[match];
    instr_off = (offsets >> AF_MT_INSTR_SHIFT) & 0xFFu;
    price_off = (offsets >> AF_MT_PRICE_SHIFT) & 0xFFu;
    qty_off = (offsets >> AF_MT_QTY_SHIFT) & 0xFFu;
    field_end = instr_off + 4;
    if (price_off + 8 > field_end)
      field_end = price_off + 8;
    if (qty_off + 4 > field_end)
      field_end = qty_off + 4;
    if (field_end > length) {
      feed_count(f, AF_CNT_FEED_OVERRUN);
      continue;
    }
    f->msg_pending = 1;
    f->msg_field_end = pos + field_end;
    f->msg_instr_off = pos + instr_off;
    f->msg_price_off = pos + price_off;
    f->msg_qty_off = pos + qty_off;
  }
}

static unsigned length_limit(const struct rx_frame *f)
{
  unsigned predicted = f->h + f->total + 4;
  unsigned expected = predicted < 64 ? 64 : predicted;
  if (f->tags && predicted < 64u + 4u * f->tags)
    return 64u + 4u * f->tags;
  return expected;
}

static int length_ok(const struct rx_frame *f, unsigned n)
{
  unsigned predicted = f->h + f->total + 4;
  unsigned expected = predicted < 64 ? 64 : predicted;
  if (n == expected)
    return 1;
  return f->tags && predicted < 64u + 4u * f->tags && n >= expected && n <= 64u + 4u * f->tags;
}

/* the live count passing the longest length the prediction allows */
static void check_long(struct rx_frame *f)
{
  if (f->long_bad || !f->l2_done || !f->ipv4 || f->len < (unsigned)f->h + 4)
    return;
  f->total = (int)get16(&f->bytes[f->h + 2]);
  if (f->len > length_limit(f)) {
    f->long_bad = 1;
    f->long_block = m.block_index;
    count(AF_CNT_LENGTH);
  }
}

/* header fields and checks on the bytes so far, then the message walk */
static void parse_headers(struct rx_frame *f)
{
  struct frame_rec *rec = &m.recs[f->rec];

  /* Ethernet and tags */
  if (!f->l2_done) {
    unsigned pos = 12, type;
    int tags = 0;
    for (;;) {
      if (f->len < pos + 2)
        return;
      type = get16(&f->bytes[pos]);
      if ((type == 0x8100 || type == 0x88A8) && tags < 2) {
        tags++;
        pos += 4;
        continue;
      }
      break;
    }
    f->tags = tags;
    f->h = 14 + 4 * tags;
    f->ipv4 = type == 0x0800;
    f->l2_done = 1;
  }
  if (!f->ipv4)
    return;

  /* IPv4 header */
  if (!f->ip_done) {
    unsigned h = f->h, need, version, fragment;
    if (f->len < h + 4)
      return;
    version = f->bytes[h] >> 4;
    f->ihl = f->bytes[h] & 15;
    f->total = get16(&f->bytes[h + 2]);
    need = f->ihl < 5 ? 20 : 4u * f->ihl;
    check_long(f);
    if (f->len < h + need)
      return;
    fragment = get16(&f->bytes[h + 6]);
    f->mf_or_offset = (fragment & 0x3FFFu) != 0;
    f->proto = f->bytes[h + 9];
    f->ip_dst = (int)(((unsigned)f->bytes[h + 16] << 24) | ((unsigned)f->bytes[h + 17] << 16) |
                      ((unsigned)f->bytes[h + 18] << 8) | f->bytes[h + 19]);
    f->ip_bad = version != 4 || f->ihl < 5 || (unsigned)f->total < 4u * f->ihl ||
                ones_sum(&f->bytes[h], 4u * (f->ihl < 5 ? 5 : f->ihl)) != 0xFFFF;
    if (f->ip_bad) {
      count(AF_CNT_IP_HEADER);
      mark_bad(f);
    }
    f->ip_done = 1;
    f->udp_start = (int)(h + 4u * f->ihl);
  }
  check_long(f);
  if (f->ihl < 5 || f->proto != 17 || f->mf_or_offset)
    return;

  /* UDP header and feed match */
  if (!f->udp_done) {
    unsigned u = (unsigned)f->udp_start;
    int matched;
    if (f->len < u + 8)
      return;
    f->udp_dst = (int)get16(&f->bytes[u + 2]);
    f->udp_len = (int)get16(&f->bytes[u + 4]);
    f->udp_done = 1;
    f->udp_bad = f->udp_len != f->total - 4 * f->ihl;
    if (f->udp_bad) {
      count_bool(AF_CNT_UDP_LENGTH, !f->ip_bad, 1);
      mark_bad(f);
    }
    matched = group_decide(f, (unsigned)f->ip_dst, (unsigned)f->udp_dst);
    if (matched && !f->ip_bad && !f->udp_bad) {
      f->feed = 1;
      feed_count(f, AF_CNT_FEED_FRAMES);
      f->payload_end = u + (unsigned)f->udp_len;
      if (f->udp_len < 16) {
        feed_count(f, AF_CNT_FEED_HEADER);
        f->feed = 0;
      }
    } else if (matched) {
      count_maybe(AF_CNT_FEED_FRAMES);
    }
  }

  /* feed packet header */
  if (f->feed && !f->feed_done) {
    unsigned p = (unsigned)f->udp_start + 8;
    if (f->len < p + 8)
      return;
    if (f->bytes[p] >= AF_NUM_CHANNELS) {
      feed_count(f, AF_CNT_FEED_HEADER);
      f->feed = 0;
      return;
    }
    rec->feed_valid = 1;
    rec->either = f->either;
    rec->channel = f->bytes[p];
    rec->count = f->bytes[p + 2] | (unsigned)f->bytes[p + 3] << 8;
    rec->seq = get32le(&f->bytes[p + 4]);
    f->feed_done = 1;
    f->walk_pos = p + 8;
  }
}

static void parse(struct rx_frame *f)
{
  parse_headers(f);
  walk(f);
}

/* The specification does not say which beat in flight is the last of a frame closed by clearing
   ENABLE, and the model finds a loss of signal only to the cycle, so in 40GBASE-R, where a beat
   holds two blocks, the copy of such a frame may be a beat longer or shorter than the model's. */
static void add_copy(struct rx_frame *f, int lock_close)
{
  struct copy_frame *copy;
  m.copies = grow(m.copies, &m.copy_cap, m.copy_count + 1, sizeof *m.copies);
  copy = &m.copies[m.copy_count++];
  copy->bytes = malloc(f->len ? f->len : 1);
  memcpy(copy->bytes, f->bytes, f->len);
  copy->len = f->len;
  copy->alt_len = lock_close && f->len >= 8 ? f->len - 8 : f->len;
  copy->rec = f->rec;
  copy->loose = m.loose_close && mode() == AF_MODE_40G;

}

static void sequence_update(struct frame_rec *rec)
{
  unsigned c = rec->channel, next = rec->seq + rec->count;
  int delta;
  memcpy(m.seq_expected_prev, m.seq_expected, sizeof m.seq_expected);
  m.seq_valid_prev = m.seq_valid;
  if (rec->either || (m.seq_unsure >> c & 1)) {
    m.seq_unsure |= 1ULL << c;
    count_maybe(AF_CNT_SEQ_GAP);
    count_maybe(AF_CNT_SEQ_DUP);
    m.seq_valid |= 1ULL << c;
    m.seq_expected[c] = next;
    return;
  }
  if (!(m.seq_valid >> c & 1)) {
    m.seq_valid |= 1ULL << c;
    m.seq_expected[c] = next;
    return;
  }
  delta = (int)(rec->seq - m.seq_expected[c]);
  if (delta > 0)
    count(AF_CNT_SEQ_GAP);
  else if (delta < 0)
    count(AF_CNT_SEQ_DUP);
  if ((int)(next - m.seq_expected[c]) > 0)
    m.seq_expected[c] = next;
}

static void close_frame(int how)
{
  struct rx_frame *f = &m.frame;
  struct frame_rec *rec = &m.recs[f->rec];
  unsigned n = f->len, i;
  int normal = how == CLOSE_NORMAL;
  int fcs_bad, runt, length_bad = 0, header_short = 0, fail;

  if (how == CLOSE_ERROR || how == CLOSE_LOCK) {
    if (!f->pcs_fail)
      count(AF_CNT_FRAME_PCS);
    f->pcs_fail = 1;
    mark_bad(f);
  }

  /* end-of-frame causes */
  parse_headers(f);
  check_long(f);
  fcs_bad = n < 4 || crc_of(f->bytes, n - 4) != get32le(&f->bytes[n - 4]);
  runt = n < 64;
  if (f->ipv4) {
    unsigned need = f->ihl < 5 ? 20 : 4u * f->ihl;
    if (f->len < (unsigned)f->h + 4 || !f->ip_done || n < (unsigned)f->h + need)
      header_short = 1;
    if (!f->long_bad)
      length_bad = header_short || !length_ok(f, n);
  }
  if (normal) {
    count_bool(AF_CNT_FCS, fcs_bad, 0);
    count_bool(AF_CNT_RUNT, runt, 0);
    count_bool(AF_CNT_LENGTH, length_bad, 0);
    if (fcs_bad || runt || length_bad)
      mark_bad(f);
    if (header_short && f->len >= (unsigned)f->h + 1 && (f->bytes[f->h] >> 4) != 4)
      count_maybe(AF_CNT_IP_HEADER);
    if (f->ipv4 && f->ip_done && !f->ip_bad && f->ihl >= 5 && f->proto == 17 && !f->mf_or_offset &&
        !f->udp_done)
      count_maybe(AF_CNT_UDP_LENGTH);
  } else {
    count_bool(AF_CNT_FCS, 0, fcs_bad);
    count_bool(AF_CNT_RUNT, 0, runt && how != CLOSE_GIANT);
    count_bool(AF_CNT_LENGTH, 0, length_bad);
    count_maybe(AF_CNT_IP_HEADER);
    count_maybe(AF_CNT_UDP_LENGTH);
  }

  walk(f);
  if (f->msg_pending)
    count_maybe(AF_CNT_MSG_MATCH);

  if (f->long_bad)
    mark_bad(f);
  fail = f->bad_block >= 0;
  rec->verdict = fail ? VERDICT_FAIL : VERDICT_PASS;
  rec->close_cycle = m.block_cycle;
  count(fail ? AF_CNT_RX_FAIL : AF_CNT_RX_PASS);
  note(2, "frame %u closed at cycle %llu, %u bytes, %s (pcs %d, fcs %d, runt %d, length %d/%d, ip %d, udp %d, giant %d)",
       f->rec, m.block_cycle, n, fail ? "fail" : "pass", f->pcs_fail, fcs_bad, runt, length_bad, f->long_bad, f->ip_bad,
       f->udp_bad, f->giant);

  add_copy(f, how == CLOSE_LOCK);
  if (!fail && rec->feed_valid)
    sequence_update(rec);

  /* orders on this frame */
  for (i = m.order_head; i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    if (order->rec != f->rec)
      continue;
    if (fail && order->fire_kind == FIRE_SURE && !fired_before(order, f)) {
      struct entry *e = &m.table[order->set][order->way];
      order->fire_kind = FIRE_MAYBE_BAD;
      if (e->epoch == order->epoch && e->arm == ARM_CLEAR)
        e->arm = ARM_UNKNOWN;
    }
    if (order->status != ORDER_WAITING)
      check_order_verdict(order);
  }
  m.rx_state = how == CLOSE_GIANT ? RX_DISCARD : RX_IDLE;
}

static void open_frame(void)
{
  new_rec();
  memset(&m.frame, 0, sizeof m.frame);
  m.frame.rec = m.rec_count - 1;
  m.frame.bad_block = -1;
  count(AF_CNT_RX_FRAMES);
  m.rx_state = RX_FRAME;
}

/* returns nonzero when the frame was closed as a giant */
static int append(const unsigned char *bytes, unsigned n)
{
  struct rx_frame *f = &m.frame;
  unsigned i;
  for (i = 0; i < n; i++) {
    if (f->len >= m.max_frame) {
      f->giant = 1;
      count(AF_CNT_GIANT);
      mark_bad(f);
      close_frame(CLOSE_GIANT);
      return 1;
    }
    f->bytes[f->len++] = bytes[i];
  }
  return 0;
}

static int codes_ok(unsigned long long payload, int codes)
{
  int i;
  for (i = 0; i < codes; i++) {
    unsigned code = (unsigned)(payload >> (64 - 7 * (codes - i))) & 0x7Fu;
    if (code != 0x00 && code != 0x1E)
      return 0;
  }
  return 1;
}

static int terminate_length(unsigned type)
{
  switch (type) {
  case 0x87: return 0;
  case 0x99: return 1;
  case 0xAA: return 2;
  case 0xB4: return 3;
  case 0xCC: return 4;
  case 0xD2: return 5;
  case 0xE1: return 6;
  case 0xFF: return 7;
  default: return -1;
  }
}

static void invalid_block(const unsigned char *bytes, int control)
{
  note(2, "invalid %s block at cycle %llu, frame %s", control ? "control" : "sync header", m.block_cycle,
       m.rx_state == RX_FRAME ? "open" : "closed");
  if (control)
    count(AF_CNT_BLOCK_TYPE);
  if (!enabled())
    return;
  if (m.rx_state == RX_PREAMBLE) {
    open_frame();
    m.frame.pcs_fail = 1;
    count(AF_CNT_FRAME_PCS);
    mark_bad(&m.frame);
    if (!append(bytes + (m.rx_start_lane4 ? 4 : 0), m.rx_start_lane4 ? 4 : 8))
      parse(&m.frame);
    return;
  }
  if (m.rx_state == RX_FRAME) {
    if (!m.frame.pcs_fail) {
      m.frame.pcs_fail = 1;
      count(AF_CNT_FRAME_PCS);
    }
    mark_bad(&m.frame);
    if (!append(bytes, 8))
      parse(&m.frame);
  }
}

static void other_control(void)
{
  if (m.rx_state == RX_FRAME) {
    count(AF_CNT_SEQUENCE);
    close_frame(CLOSE_ERROR);
  } else if (m.rx_state == RX_PREAMBLE) {
    count_maybe(AF_CNT_SEQUENCE);
  }
  m.rx_state = RX_IDLE;
}

static int control_valid(unsigned long long payload)
{
  unsigned type = (unsigned)payload & 0xFFu;
  int k = terminate_length(type);

  if (k >= 0)
    return codes_ok(payload, 7 - k);
  switch (type) {
  case 0x1E:
    return codes_ok(payload, 8);
  case 0x2D:
  case 0x33:
  case 0x4B:
  case 0x55:
  case 0x66:
  case 0x78:
    return 1;
  default:
    return 0;
  }
}

static void decode(unsigned long long payload, unsigned sync)
{
  unsigned char bytes[8];
  unsigned type = (unsigned)payload & 0xFFu;
  int k;

  for (k = 0; k < 8; k++)
    bytes[k] = (unsigned char)(payload >> (8 * k));

  if (sync != 1 && sync != 2) {
    invalid_block(bytes, 0);
    return;
  }
  if (sync == 1 && !control_valid(payload)) {
    invalid_block(bytes, 1);
    return;
  }
  if (!enabled())
    return;

  /* data block */
  if (sync == 2) {
    if (m.rx_state == RX_PREAMBLE) {
      open_frame();
      if (!append(bytes + (m.rx_start_lane4 ? 4 : 0), m.rx_start_lane4 ? 4 : 8))
        parse(&m.frame);
    } else if (m.rx_state == RX_FRAME) {
      if (!append(bytes, 8))
        parse(&m.frame);
    }
    return;
  }

  /* terminate */
  k = terminate_length(type);
  if (k >= 0) {
    if (m.rx_state == RX_FRAME && !append(bytes + 1, (unsigned)k))
      close_frame(CLOSE_NORMAL);
    m.rx_state = RX_IDLE;
    return;
  }

  /* start, or a control block that ends the frame with an error */
  if (type == 0x78 || type == 0x33 || type == 0x66) {
    other_control();
    m.rx_state = RX_PREAMBLE;
    m.rx_start_lane4 = type != 0x78;
    return;
  }
  other_control();
}

/* STATUS lock fields and queue as the model held them, one entry per cycle. The interface gives
   no delay from rx_block to STATUS, so a read may return any value of the last STATUS_WINDOW
   cycles. */
#define STATUS_HISTORY 64
#define STATUS_WINDOW  16

static struct {
  unsigned long long cycle[STATUS_HISTORY];
  unsigned status[STATUS_HISTORY], queue[STATUS_HISTORY], mode[STATUS_HISTORY];
  unsigned next, count;
  unsigned block_since[LANES], marker_since[LANES];
  unsigned long long lane_blocks[LANES], rise_blocks[10];
  unsigned last;
} sh;

static unsigned long long descramble(struct lane *ln, unsigned long long payload)
{
  unsigned long long out = 0;
  int i;
  for (i = 0; i < 64; i++) {
    unsigned long long bit = payload >> i & 1;
    out |= (bit ^ (ln->hist >> 38 & 1) ^ (ln->hist >> 57 & 1)) << i;
    ln->hist = (ln->hist << 1 | bit) & ((1ULL << 58) - 1);
  }
  return out;
}

static void align_lost(unsigned long long found, int overflow);

static void lose_lock(unsigned lane, int timeout)
{
  struct lane *ln = &m.lanes[lane];
  sh.block_since[lane] = 0;
  sh.marker_since[lane] = 0;
  ln->locked = 0;
  ln->good = 0;
  ln->invalid = 0;
  ln->ignore = timeout ? 0 : 4;
  if (timeout) {
    ln->slip_spare = 1;
  } else {
    ln->slips_expected++;
    ln->slip_waiting = ln->slips_reported || slip_reports;
    if (ln->slip_waiting)
      ln->ignore = 0;
  }
  if (mode() == AF_MODE_40G) {
    count(AF_CNT_LOCK_LOSS(lane));
    if (timeout)
      count(AF_CNT_RX_TIMEOUT);
    note(1, "lane %u lost block lock%s", lane, timeout ? " (no signal)" : "");
    m.am[lane].locked = 0;
    m.am[lane].candidate = -1;
    m.loose_close = timeout;
    align_lost(timeout ? m.cycle : m.block_clock + 1, 0);
    m.loose_close = 0;
    return;
  }
  count(AF_CNT_LOCK_LOSS(lane));
  if (timeout)
    count(AF_CNT_RX_TIMEOUT);
  note(1, "lane %u lost block lock%s", lane, timeout ? " (no signal)" : "");
  if (lane == 0) {
    if (m.rx_state == RX_FRAME)
      close_frame(timeout ? CLOSE_ERROR : CLOSE_LOCK);
    m.rx_state = RX_IDLE;
  }
}


/* ----------------------------------------------------------------------------------------------
 * 40GBASE-R marker lock, deskew and read-out
 * ---------------------------------------------------------------------------------------------- */

/* BIP3 as byte parity: payload byte k bit i is block bit 2 + 8k + i, which feeds BIP3 bit i, and
   the sync header bits 0 and 1 feed bits 3 and 4 */
static unsigned char block_bip(unsigned long long payload, unsigned sync)
{
  unsigned char parity = 0;
  int k;
  for (k = 0; k < 8; k++)
    parity ^= (unsigned char)(payload >> (8 * k));
  parity ^= (unsigned char)((sync & 1u) << 3);
  parity ^= (unsigned char)(((sync >> 1) & 1u) << 4);
  return parity;
}

static unsigned marker_bip_pos(void)
{
  return m.am_bip_pos & 3u;
}

/* the PCS lane whose marker the block matches, or -1; the BIP bytes are not compared */
static int marker_match(unsigned long long payload, unsigned sync)
{
  unsigned p = marker_bip_pos(), lane, i, k;
  if (sync != 1)
    return -1;
  for (lane = 0; lane < LANES; lane++) {
    int ok = 1;
    for (i = 0, k = 0; i < 4 && ok; i++) {
      unsigned byte, inverse, want;
      if (i == p)
        continue;
      want = (m.am_marker[lane] >> (8 * k)) & 0xFFu;
      byte = (unsigned)(payload >> (8 * i)) & 0xFFu;
      inverse = (unsigned)(payload >> (8 * (i + 4))) & 0xFFu;
      ok = byte == want && inverse == (~want & 0xFFu);
      k++;
    }
    if (ok)
      return (int)lane;
  }
  return -1;
}

static unsigned char marker_bip3(unsigned long long payload)
{
  return (unsigned char)(payload >> (8 * marker_bip_pos()));
}

static void flush_deskew(void)
{
  unsigned lane;
  for (lane = 0; lane < LANES; lane++) {
    m.am[lane].head = 0;
    m.am[lane].len = 0;
    m.am[lane].storing = 0;
  }
}

static unsigned long long descramble_aggregate(unsigned long long payload)
{
  unsigned long long out = 0;
  int i;
  for (i = 0; i < 64; i++) {
    unsigned long long bit = payload >> i & 1;
    out |= (bit ^ (m.aggregate_hist >> 38 & 1) ^ (m.aggregate_hist >> 57 & 1)) << i;
    m.aggregate_hist = (m.aggregate_hist << 1 | bit) & ((1ULL << 58) - 1);
  }
  return out;
}

/* A start in slot 0 that closes a frame with the new frame opening in slot 1, or a frame opened
   in slot 0 that a terminate or another control block ends in slot 1. */
static void beat_boundaries(int slot, int state_before, int opened)
{
  if (slot == 0) {
    m.beat_closed = state_before == RX_FRAME && m.rx_state == RX_PREAMBLE;
    m.beat_opened = opened && m.rx_state == RX_FRAME;
    return;
  }
  if (m.beat_closed && opened)
    m.beats[m.rx_start_lane4 ? AFM_BEAT_CLOSE_SOF_12 : AFM_BEAT_CLOSE_SOF_8]++;
  if (m.beat_opened && state_before == RX_FRAME && m.rx_state == RX_IDLE)
    m.beats[AFM_BEAT_SOF_EOF]++;
  m.beat_closed = 0;
  m.beat_opened = 0;
}

unsigned afm_beat_count(unsigned kind)
{
  return kind < AFM_BEAT_KINDS ? m.beats[kind] : 0;
}

/* every block that has reached the decoder by this cycle */
static void decode_due(unsigned long long now)
{
  int state;
  unsigned recs;

  while (m.read_len && m.reads[m.read_head].leave <= now) {
    struct read_entry *r = &m.reads[m.read_head];
    unsigned long long plain = descramble_aggregate(r->payload);
    m.read_head = (m.read_head + 1) % READ_QUEUE;
    m.read_len--;
    if (m.load_only) {
      m.load_only = 0;
      continue;
    }
    m.block_cycle = r->stamp;
    m.block_index++;
    if (r->sync != 1 && r->sync != 2)
      count(AF_CNT_SYNC_HDR);
    state = m.rx_state;
    recs = m.rec_count;
    decode(plain, r->sync);
    beat_boundaries(r->slot, state, m.rec_count != recs);
  }
}

/* Alignment is lost in the cycle the loss is found, and no block leaves in that cycle. */
static void align_lost(unsigned long long found, int overflow)
{
  if (m.align == ALIGN_DONE) {
    while (m.read_len && m.reads[(m.read_head + m.read_len - 1) % READ_QUEUE].leave >= found)
      m.read_len--;
    decode_due(found);
    count(AF_CNT_ALIGN_LOSS);
    note(1, "alignment lost in cycle %llu%s", found, overflow ? " (overflow)" : "");
    if (m.rx_state == RX_FRAME)
      close_frame(CLOSE_LOCK);
    m.rx_state = RX_IDLE;
  } else if (m.align == ALIGN_ATTEMPT && overflow) {
    count(AF_CNT_ALIGN_LOSS);
    note(1, "alignment attempt overflows in cycle %llu", found);
  }
  m.read_len = 0;
  flush_deskew();
  m.align = ALIGN_IDLE;
}

/* An attempt starts once the four lanes hold marker lock on four PCS lanes and every lane, or
   none, has had a marker slot within its last 40 blocks, so that all wait for the same round. */
static void align_start(void)
{
  unsigned lane, seen = 0, recent = 0;
  if (m.align != ALIGN_IDLE || mode() != AF_MODE_40G)
    return;
  for (lane = 0; lane < LANES; lane++) {
    if (!m.lanes[lane].locked || !m.am[lane].locked)
      return;
    seen |= 1u << m.am[lane].pcs;
    recent += m.am[lane].count < 40;
  }
  if (seen != 0xFu || (recent != 0 && recent != LANES))
    return;
  flush_deskew();
  m.align = ALIGN_ATTEMPT;
  note(1, "alignment attempt in cycle %llu", m.cycle);
}

/* Blocks leave in PCS lane order, up to two per cycle, and never wait to fill a beat. Each carries
   the latest arrival of itself and every block read out before it. */
static void read_out(void)
{
  int lane_of[LANES];
  unsigned lane;

  for (lane = 0; lane < LANES; lane++)
    lane_of[m.am[lane].pcs] = (int)lane;
  while (m.align == ALIGN_DONE) {
    struct am_lane *a = &m.am[lane_of[m.next_pcs]];
    struct deskew_entry *e;
    struct read_entry *r;
    unsigned long long leave;
    int slot;

    if (!a->len)
      return;
    e = &a->fifo[a->head];
    if (m.last_slot == 0 && e->cycle + 1 <= m.last_leave) {
      leave = m.last_leave;
      slot = 1;
    } else {
      leave = e->cycle + 1 > m.last_leave + 1 ? e->cycle + 1 : m.last_leave + 1;
      if (leave < m.aligned_cycle + 1)
        leave = m.aligned_cycle + 1;
      slot = 0;
    }

    /* the four blocks of a round agree on the mark after a marker slot */
    if (m.next_pcs == 0)
      m.round_mark = e->mark;
    else if (e->mark != m.round_mark) {
      note(1, "round not whole at the head");
      align_lost(leave, 0);
      return;
    }

    if (e->cycle > m.stamp)
      m.stamp = e->cycle;
    if (m.read_len == READ_QUEUE) {
      report("deskew read queue full");
      return;
    }
    r = &m.reads[(m.read_head + m.read_len) % READ_QUEUE];
    r->payload = e->payload;
    r->sync = e->sync;
    r->stamp = m.stamp;
    r->leave = leave;
    r->slot = slot;
    m.read_len++;
    m.last_leave = leave;
    m.last_slot = slot;
    a->head = (a->head + 1) % DESKEW_DEPTH;
    a->len--;
    m.next_pcs = (m.next_pcs + 1) % LANES;
  }
}

/* Marker slots are not written. Each lane marks the first block it writes after a slot. */
static void deskew_block(unsigned lane, unsigned long long payload, unsigned sync, unsigned long long cycle,
                         int slot)
{
  struct am_lane *a = &m.am[lane];
  struct deskew_entry *e;
  unsigned other;

  if (m.align == ALIGN_IDLE)
    return;
  if (!a->storing) {
    if (!slot)
      return;
    a->storing = 1;
    a->next_mark = 1;
    for (other = 0; other < LANES; other++)
      if (!m.am[other].storing)
        return;
    m.align = ALIGN_DONE;
    m.aligned_cycle = cycle + 1;
    m.next_pcs = 0;
    m.last_leave = 0;
    m.last_slot = 1;
    m.load_only = 1;
    m.stamp = 0;
    m.read_len = 0;
    note(1, "lanes aligned in cycle %llu", cycle + 1);
    read_out();
    return;
  }
  if (slot) {
    a->next_mark = 1;
    return;
  }
  if (a->len == DESKEW_DEPTH) {
    note(1, "deskew FIFO of lane %u overflows", lane);
    align_lost(cycle + 1, 1);
    return;
  }
  e = &a->fifo[(a->head + a->len) % DESKEW_DEPTH];
  e->payload = payload;
  e->sync = sync;
  e->cycle = cycle;
  e->mark = a->next_mark;
  a->next_mark = 0;
  a->len++;
  read_out();
}

/* A write can lower AM_INTERVAL below the blocks a lane has counted since its marker. The next
   block is then taken as its slot, so that the lane does not wait for its count to wrap. */
static int interval_due(unsigned long long count)
{
  return count >= m.am_interval + 1ULL;
}

/* one block of a lane that holds block lock in 40GBASE-R */
static void am_block(unsigned lane, unsigned long long payload, unsigned sync, unsigned long long cycle)
{
  struct am_lane *a = &m.am[lane];
  int match = marker_match(payload, sync), slot = 0;
  unsigned char parity = block_bip(payload, sync);

  if (!a->locked) {
    sh.marker_since[lane]++;
    if (a->candidate < 0) {
      if (match >= 0) {
        a->candidate = match;
        a->count = 0;
      }
    } else if (interval_due(++a->count)) {
      if (match == a->candidate) {
        a->locked = 1;
        a->pcs = match;
        a->misses = 0;
        a->bip_check = 0;
        a->bip = parity;
        note(1, "lane %u marker lock on PCS lane %d in cycle %llu", lane, match, cycle);
      } else {
        a->candidate = match;
      }
      a->count = 0;
    }
    return;
  }

  if (interval_due(++a->count)) {
    slot = 1;
    a->count = 0;
    if (match == a->pcs) {
      a->misses = 0;
      if (a->bip_check && marker_bip3(payload) != a->bip)
        count(AF_CNT_BIP(a->pcs));
    } else if (++a->misses == 4) {
      sh.marker_since[lane] = 0;
      a->locked = 0;
      a->candidate = match;
      count(AF_CNT_AM_LOCK_LOSS);
      note(1, "lane %u lost marker lock in cycle %llu", lane, cycle);
      align_lost(cycle + 1, 0);
      return;
    }
    a->bip_check = 1;
    a->bip = parity;
  } else {
    a->bip ^= parity;
  }
  deskew_block(lane, payload, sync, cycle, slot);
}

static void reset_40g(void)
{
  unsigned lane;
  memset(m.am, 0, sizeof m.am);
  memset(sh.marker_since, 0, sizeof sh.marker_since);
  for (lane = 0; lane < LANES; lane++)
    m.am[lane].candidate = -1;
  m.align = ALIGN_IDLE;
  m.read_len = 0;
}

unsigned afm_status(void)
{
  unsigned lane, status = 0;
  for (lane = 0; lane < LANES; lane++) {
    if (m.lanes[lane].locked)
      status |= 1u << lane;
    if (m.am[lane].locked)
      status |= 1u << (AF_STATUS_AM_LOCK_SHIFT + lane);
  }
  if (m.align == ALIGN_DONE)
    status |= AF_STATUS_ALIGNED;
  return status;
}

/* lock fields with LINK_UP as the mode defines it */
static unsigned status_lock(void)
{
  unsigned status = afm_status();
  if (mode() == AF_MODE_40G) {
    if ((status & 0x1FFu) == 0x1FFu)
      status |= AF_STATUS_LINK_UP;
  } else if (status & 1u) {
    status |= AF_STATUS_LINK_UP;
  }
  return status;
}

/* the lane whose blocks time a lock field */
static unsigned status_lane(unsigned bit)
{
  return bit < 8 ? bit % 4 : 0;
}

static void status_record(void)
{
  unsigned i = sh.next, now = status_lock(), bit;
  for (bit = 0; bit < 10; bit++)
    if (now & ~sh.last & 1u << bit)
      sh.rise_blocks[bit] = sh.lane_blocks[status_lane(bit)];
  sh.last = now;
  sh.cycle[i] = m.cycle;
  sh.status[i] = now;
  sh.queue[i] = unresolved_orders(-1);
  sh.mode[i] = mode();
  sh.next = (i + 1) % STATUS_HISTORY;
  if (sh.count < STATUS_HISTORY)
    sh.count++;
}

/* Whether a lock field the model has held at zero through the window may read one. A lane still
   looking for lock can gain it some blocks before the model, which times slips from the failing
   header, but never before the blocks that lock needs have arrived since the loss. Marker lock
   allows 72 blocks more, the most by which block lock can lead the model's. */
static int status_early(unsigned bit, unsigned data, unsigned held_mode)
{
  unsigned lane;
  if (bit < 4) {
    lane = bit;
    return (lane == 0 || held_mode == AF_MODE_40G) && sh.block_since[lane] >= 64;
  }
  if (bit < 8) {
    lane = bit - 4;
    return held_mode == AF_MODE_40G && sh.marker_since[lane] + 72 >= m.am_interval + 1;
  }
  /* ALIGNED and LINK_UP follow the lock fields of the same read, which status_check ties them to */
  return held_mode == AF_MODE_40G || (bit == 9 && (data & 1u));
}

/* Whether a lock field the model has held set through the window may still read zero. Where the
   model gains block lock a few blocks early, the lane can miss the marker that the model took as
   its candidate and gain marker lock one interval later, and alignment waits for the next marker
   round after that. */
static int status_late(unsigned bit, unsigned held_mode)
{
  unsigned long long since = sh.lane_blocks[status_lane(bit)] - sh.rise_blocks[bit];
  unsigned long long interval = m.am_interval + 1ULL;
  if (bit < 4 || held_mode != AF_MODE_40G)
    return since < 128;
  if (bit < 8)
    return since < 2 * interval + 128;
  return since < 3 * interval + 128;
}

/* STATUS lock fields and QUEUE_COUNT. The same read must obey the rules that hold at every
   instant: marker lock only with block lock, ALIGNED only with every lane in both locks, LINK_UP
   only with the lock the mode needs, no lock on the lanes 10GBASE-R and 25GBASE-R leave unused,
   and at most eight orders. Against the model, a field that the model held at one value through
   the window must read that value, except while a lane may have gained lock before the model,
   and QUEUE_COUNT may not exceed the orders the model had waiting in the window. */
static int status_check(unsigned data)
{
  unsigned block = data & AF_STATUS_BLOCK_LOCK_MASK;
  unsigned marker = (data & AF_STATUS_AM_LOCK_MASK) >> AF_STATUS_AM_LOCK_SHIFT;
  unsigned queue = (data & AF_STATUS_QUEUE_MASK) >> AF_STATUS_QUEUE_SHIFT;
  unsigned held_mode = mode(), ones = status_lock(), zeros = ~ones, queue_most = unresolved_orders(-1);
  unsigned modes = 1u << held_mode, bit, k, i;
  int errors = 0;

  checks[AFM_CHECK_STATUS_READS]++;

  /* rules of one instant */
  if (queue > QUEUE_DEPTH) {
    report("STATUS.QUEUE_COUNT is %u, more than the %u orders the queue holds", queue, QUEUE_DEPTH);
    errors++;
  }
  if (marker & ~block) {
    report("STATUS 0x%08x: AM_LOCK without BLOCK_LOCK on the same lane", data);
    errors++;
  }
  if ((data & AF_STATUS_ALIGNED) && (block != 0xFu || marker != 0xFu)) {
    report("STATUS 0x%08x: ALIGNED without block and marker lock on every lane", data);
    errors++;
  }

  /* values of the window, newest first */
  for (k = 0; k < sh.count; k++) {
    i = (sh.next + STATUS_HISTORY - 1 - k) % STATUS_HISTORY;
    if (sh.cycle[i] + STATUS_WINDOW < m.cycle)
      break;
    ones |= sh.status[i];
    zeros |= ~sh.status[i];
    modes |= 1u << sh.mode[i];
    if (sh.queue[i] > queue_most)
      queue_most = sh.queue[i];
  }
  /* the mode's own rules, once the block has held the mode through the window */
  if (modes == 1u << held_mode) {
    if (held_mode == AF_MODE_40G) {
      if ((data & AF_STATUS_LINK_UP) && (data & 0x1FFu) != 0x1FFu) {
        report("STATUS 0x%08x: LINK_UP in 40GBASE-R without every lane locked and aligned", data);
        errors++;
      }
    } else {
      if ((data & AF_STATUS_LINK_UP) && !(block & 1u)) {
        report("STATUS 0x%08x: LINK_UP without block lock on lane 0", data);
        errors++;
      }
      if ((block & 0xEu) || marker || (data & AF_STATUS_ALIGNED)) {
        report("STATUS 0x%08x: lock on a lane that mode %u leaves unused", data, held_mode);
        errors++;
      }
    }
  }

  /* against the model */
  for (bit = 0; bit < 10; bit++) {
    unsigned mask = 1u << bit, got = (data & mask) != 0;
    if (got && !(ones & mask)) {
      if (!status_early(bit, data, held_mode)) {
        report("STATUS 0x%08x: bit %u is set, and the model has held it clear for %u cycles", data, bit,
               STATUS_WINDOW);
        errors++;
      }
    } else if (!got && !(zeros & mask) && !status_late(bit, held_mode)) {
      report("STATUS 0x%08x: bit %u is clear, and the model has held it set for %u cycles", data, bit, STATUS_WINDOW);
      errors++;
    } else if ((got && !(zeros & mask)) || (!got && !(ones & mask))) {
      checks[AFM_CHECK_STATUS_EXACT]++;
    }
  }
  if (queue > queue_most) {
    report("STATUS.QUEUE_COUNT is %u, and the model had at most %u orders waiting", queue, queue_most);
    errors++;
  }
  return errors;
}

unsigned afm_check_count(unsigned kind)
{
  return kind < AFM_CHECK_KINDS ? (unsigned)checks[kind] : 0;
}

const char *afm_check_name(unsigned kind)
{
  static const char *const names[AFM_CHECK_KINDS] = {
    "write_resp", "status_reads", "status_fields", "reg_reads", "unmapped_reads", "latency_regs", "seq_regs",
    "orders_good", "orders_killed", "host_frames", "verdicts", "cancels", "counters_exact", "counters_range",
    "counters_free", "copies", "copy_flags_passed", "copy_flags_failed", "copies_dropped", "slips", "final"};
  return kind < AFM_CHECK_KINDS ? names[kind] : "";
}

void afm_rx_block(unsigned lane, unsigned long long payload, unsigned sync, unsigned long long cycle)
{
  struct lane *ln;
  unsigned long long plain;
  int valid, lost = 0;

  if (cycle > m.cycle)
    m.cycle = cycle;
  if (mode() == AF_MODE_40G && cycle != m.block_clock) {
    decode_due(cycle);
    align_start();
  }
  m.block_clock = cycle;
  m.block_cycle = cycle;
  if (lane >= LANES || (mode() != AF_MODE_40G && lane != 0))
    return;
  ln = &m.lanes[lane];
  sh.lane_blocks[lane]++;
  if (!ln->locked)
    sh.block_since[lane]++;
  ln->gap = 0;
  ln->seen = 1;
  ln->last_cycle = cycle;
  plain = descramble(ln, payload);
  sync &= 3;
  valid = sync == 1 || sync == 2;

  /* block lock */
  if (ln->ignore) {
    ln->ignore--;
    return;
  }
  if (ln->slip_waiting) {
    ln->held = 1;
    return;
  }
  if (!ln->locked) {
    if (!valid) {
      ln->good = 0;
      ln->slips_expected++;
      ln->slip_waiting = ln->slips_reported || slip_reports;
      ln->ignore = ln->slip_waiting ? 0 : 4;
      return;
    }
    if (++ln->good == 64) {
      ln->locked = 1;
      ln->slip_spare = 0;
      ln->good = 0;
      ln->invalid = 0;
      /* In 40GBASE-R no block is decoded before alignment. In the other modes the interface leaves
         open whether the descrambler has run on the blocks before lock, so the first block decoded
         may or may not read as an invalid type. */
      if (mode() != AF_MODE_40G)
        count_maybe(AF_CNT_BLOCK_TYPE);
      note(1, "lane %u block lock at cycle %llu", lane, cycle);
    }
    return;
  }
  ln->good++;
  if (!valid) {
    /* in 40GBASE-R counted at decode */
    if (mode() != AF_MODE_40G)
      count(AF_CNT_SYNC_HDR);
    note(2, "lane %u invalid sync header %u at cycle %llu, %d in this window", lane, sync, cycle, ln->invalid + 1);
    if (++ln->invalid == 16)
      lost = 1;
  }
  if (!lost && ln->good == 64) {
    ln->good = 0;
    ln->invalid = 0;
  }
  if (mode() == AF_MODE_40G) {
    am_block(lane, payload, sync, cycle);
    if (lost)
      lose_lock(lane, 0);
    return;
  }

  /* decode on lane 0; after a mode change its descrambler needs one block to fill */
  m.block_index++;
  if (m.mode_settle) {
    m.mode_settle--;
    count_maybe(AF_CNT_BLOCK_TYPE);
    count_maybe(AF_CNT_SEQUENCE);
  } else {
    decode(plain, sync);
  }
  if (lost)
    lose_lock(lane, 0);
}

void afm_rx_slip(unsigned lane)
{
  struct lane *ln;
  if (lane >= LANES)
    return;
  ln = &m.lanes[lane];
  if (lane != 0 && mode() != AF_MODE_40G) {
    report("rx_slip on unused lane %u", lane);
    return;
  }
  if (ln->slips_expected) {
    ln->slips_expected--;
  } else if (ln->slip_spare) {
    ln->slip_spare = 0;
  } else {
    report("rx_slip on lane %u that the lock rule does not call for", lane);
    return;
  }
  checks[AFM_CHECK_SLIPS]++;

  /* A block held for the pulse in the pulse's own cycle is taken as the first of the four
     ignored ones. The interface leaves open whether it counts, and the block counts it. */
  ln->ignore = ln->held && ln->last_cycle == m.cycle ? 3 : 4;
  ln->held = 0;
  ln->slips_reported = 1;
  ln->slip_waiting = 0;
  ln->good = 0;
  ln->invalid = 0;
}

void afm_slip_reports(unsigned on)
{
  slip_reports = on != 0;
}

void afm_rx_gap(unsigned lane, unsigned cycles)
{
  struct lane *ln;
  if (lane >= LANES)
    return;
  ln = &m.lanes[lane];
  ln->gap += cycles;
  if (ln->locked && ln->gap >= 64 && (lane == 0 || mode() == AF_MODE_40G))
    lose_lock(lane, 1);
}

/* ----------------------------------------------------------------------------------------------
 * Trigger table and orders
 * ---------------------------------------------------------------------------------------------- */

static unsigned waiting_orders(void)
{
  return unresolved_orders(-1);
}

/* 0 when the command is surely done, 1 when it may still run */
static int maybe_busy(int *pending, unsigned long long since, unsigned limit)
{
  if (*pending && m.cycle > since + limit)
    *pending = 0;
  return *pending;
}

/* Outcome of one lookup against one version of its set */
struct outcome {
  int hit, fires, trig_bad, arm_unknown;
  unsigned way, tmpl, qty;
};

static void evaluate(int known_bad, unsigned instr, uint64_t price, unsigned qty, const struct entry *ways,
                     struct outcome *out)
{
  const struct entry *e = NULL;
  unsigned way;
  int64_t threshold;
  int price_ok;

  memset(out, 0, sizeof *out);
  for (way = 0; way < AF_TABLE_WAYS; way++)
    if ((ways[way].word3 & AF_TT_DATA3_VALID) && ways[way].instr == instr) {
      e = &ways[way];
      break;
    }
  if (!e)
    return;
  out->hit = 1;
  out->way = way;
  if (e->arm == ARM_CLEAR)
    return;
  threshold = (int64_t)e->threshold;
  price_ok = (e->word3 & AF_TT_DATA3_SENSE) ? (int64_t)price >= threshold : (int64_t)price <= threshold;
  out->tmpl = (e->word3 >> AF_TT_DATA3_TMPL_SHIFT) & 15u;
  out->qty = e->word3 & AF_TT_DATA3_QTY_MASK;
  if (!price_ok || qty < out->qty || !(m.desc[out->tmpl].ctrl & AF_TD_CTRL_ENABLE))
    return;
  out->arm_unknown = e->arm == ARM_UNKNOWN;
  if (known_bad)
    out->trig_bad = 1;
  else
    out->fires = 1;
}

/* the set as the table holds it, or as it was before a command that may still be running */
static int table_view(unsigned set, int before, struct entry *ways)
{
  memcpy(ways, m.table[set], sizeof m.table[set]);
  if (!before)
    return 1;
  if (!m.cmd.valid || m.cmd.set != set || !maybe_busy(&m.tt_pending, m.tt_since, TT_BUSY_LIMIT))
    return 0;
  ways[m.cmd.way] = m.cmd.old;
  return 1;
}

static struct order *new_order(unsigned position, const struct outcome *out, unsigned rec, uint64_t price,
                               unsigned instr, unsigned long long trigger, unsigned set, int kind)
{
  struct order *order;
  m.orders = grow(m.orders, &m.order_cap, m.order_count + 1, sizeof *m.orders);
  memmove(&m.orders[position + 1], &m.orders[position], (m.order_count - position) * sizeof *m.orders);
  m.order_count++;
  order = &m.orders[position];
  memset(order, 0, sizeof *order);
  order->tmpl = out->tmpl;
  order->desc = m.desc[out->tmpl];
  memcpy(order->image, m.tmpl_ram[out->tmpl], AF_TMPL_BYTES);
  order->qty = out->qty;
  order->price = price;
  order->instr = instr;
  order->rec = rec;
  order->set = set;
  order->way = out->way;
  order->epoch = m.table[set][out->way].epoch;
  order->trigger_cycle = trigger;
  order->fire_kind = kind;
  order->status = ORDER_WAITING;
  order->alt_tmpl = -1;
  return order;
}

static void set_alternative(struct order *order, const struct outcome *out)
{
  if (out->tmpl == order->tmpl && out->qty == order->qty)
    return;
  order->alt_tmpl = (int)out->tmpl;
  order->alt_qty = out->qty;
  order->alt_desc = m.desc[out->tmpl];
  memcpy(order->alt_image, m.tmpl_ram[out->tmpl], AF_TMPL_BYTES);
}

static void remember_lookup(struct rx_frame *f, unsigned instr, uint64_t price, unsigned qty, int known_bad,
                            int order_index)
{
  struct recent_lookup *r = &m.recent[m.recent_next++ % RECENT_LOOKUPS];
  r->valid = 1;
  r->cycle = m.block_cycle;
  r->instr = instr;
  r->price = price;
  r->qty = qty;
  r->known_bad = known_bad;
  r->rec = f->rec;
  r->soft = f->long_bad;
  r->order = order_index;
}

static void remember_arms(unsigned set)
{
  struct recent_lookup *r = &m.recent[(m.recent_next - 1) % RECENT_LOOKUPS];
  unsigned way;
  for (way = 0; way < AF_TABLE_WAYS; way++)
    r->arm_before[way] = m.table[set][way].arm;
}

static void fire(struct rx_frame *f, unsigned instr, uint64_t price, unsigned qty)
{
  unsigned set = AF_TT_SET(instr);
  struct entry now_ways[AF_TABLE_WAYS], old_ways[AF_TABLE_WAYS];
  struct outcome now, old;
  const struct outcome *use;
  struct order *order;
  int known_bad = f->bad_block >= 0 || (f->long_bad && f->long_block < m.block_index);
  int pending, kind;
  unsigned before = m.order_count;

  feed_count(f, AF_CNT_MSG_MATCH);
  feed_count(f, AF_CNT_LOOKUPS);
  table_view(set, 0, now_ways);
  evaluate(known_bad, instr, price, qty, now_ways, &now);
  pending = table_view(set, 1, old_ways);
  if (pending)
    evaluate(known_bad, instr, price, qty, old_ways, &old);
  else
    old = now;

  if (!now.fires && !old.fires) {
    if (now.trig_bad || old.trig_bad)
      count_bool(AF_CNT_TRIG_BAD, now.trig_bad && old.trig_bad && !now.arm_unknown && !old.arm_unknown, 1);
    remember_lookup(f, instr, price, qty, known_bad, -1);
    remember_arms(set);
    return;
  }
  remember_lookup(f, instr, price, qty, known_bad, (int)before);
  remember_arms(set);

  /* fire rule */
  use = now.fires ? &now : &old;
  if (!(now.fires && old.fires) || now.arm_unknown || old.arm_unknown)
    kind = FIRE_MAYBE_ARM;
  else if (waiting_orders() >= QUEUE_DEPTH)
    kind = FIRE_MAYBE_FULL;
  else
    kind = FIRE_SURE;
  if (now.trig_bad || old.trig_bad)
    count_maybe(AF_CNT_TRIG_BAD);

  if (f->either)
    kind = FIRE_MAYBE_ARM;

  /* The live count may see the excess length in this block or the next. */
  if (f->long_bad && kind == FIRE_SURE)
    kind = FIRE_MAYBE_BAD;

  order = new_order(m.order_count, use, f->rec, price, instr, m.block_cycle, set, kind);
  if (now.fires && old.fires)
    set_alternative(order, &old);
  if (kind == FIRE_SURE && !pending)
    m.table[set][use->way].arm = ARM_CLEAR;
  else
    m.table[set][use->way].arm = ARM_UNKNOWN;
  if (pending && now.hit)
    m.table[set][now.way].arm = ARM_UNKNOWN;
  if (pending && m.cmd.way == use->way)
    m.cmd.old.arm = ARM_UNKNOWN;
  note(1, "order %u fired on template %u, instrument 0x%08x, trigger cycle %llu%s", before, use->tmpl, instr,
       order->trigger_cycle, kind == FIRE_SURE ? "" : " (may not fire)");
}

/* A table command can land before lookups of the last few cycles that the model has already
   taken, so those lookups may also have seen the new version. */
static void revisit_lookups(unsigned set)
{
  unsigned i, j, way;
  for (i = 0; i < RECENT_LOOKUPS; i++) {
    struct recent_lookup *r = &m.recent[i];
    struct entry ways[AF_TABLE_WAYS];
    struct outcome out;
    if (!r->valid || AF_TT_SET(r->instr) != set || r->cycle + RECENT_WINDOW < m.cycle)
      continue;

    /* the new entry with the arms as that lookup found them */
    memcpy(ways, m.table[set], sizeof ways);
    for (way = 0; way < AF_TABLE_WAYS; way++)
      if (way != m.cmd.way || m.cmd.op == AF_TT_OP_WRITE_KEEP)
        ways[way].arm = r->arm_before[way];
    evaluate(r->known_bad, r->instr, r->price, r->qty, ways, &out);
    if (r->order >= 0) {
      struct order *order = NULL;
      for (j = m.order_head; j < m.order_count; j++)
        if (m.orders[j].status == ORDER_WAITING && m.orders[j].trigger_cycle == r->cycle &&
            m.orders[j].instr == r->instr)
          order = &m.orders[j];
      if (!order)
        continue;
      if (!out.fires) {
        order->fire_kind = FIRE_MAYBE_ARM;
      } else {
        set_alternative(order, &out);
        m.table[set][out.way].arm = ARM_UNKNOWN;
      }
    } else if (out.fires) {
      unsigned position = m.order_count;
      while (position > m.order_head && m.orders[position - 1].trigger_cycle > r->cycle)
        position--;
      new_order(position, &out, r->rec, r->price, r->instr, r->cycle, set, FIRE_MAYBE_ARM);
      if (r->soft)
        m.orders[position].fire_kind = FIRE_MAYBE_BAD;
      m.table[set][out.way].arm = ARM_UNKNOWN;
      note(1, "lookup at cycle %llu may have seen the new table version and fired", r->cycle);
    }
  }
}

static void patch_le(unsigned char *frame, unsigned length, unsigned offset, uint64_t value, unsigned size,
                     unsigned udp_off, unsigned long long *sum)
{
  unsigned i;
  for (i = 0; i < size; i++) {
    unsigned x = offset + i, byte = (unsigned)(value >> (8 * i)) & 0xFFu;
    if (x < length)
      frame[x] = (unsigned char)byte;
    *sum += ((int)x - (int)udp_off) % 2 == 0 ? byte << 8 : byte;
  }
}

/* frame bytes and FCS of a good order, returns the length with FCS */
static unsigned build_order(const struct order *order, unsigned ip_id, unsigned seq, unsigned char *out)
{
  const struct descriptor *d = &order->desc;
  unsigned length = (d->ctrl & AF_TD_CTRL_LENGTH_MASK) >> AF_TD_CTRL_LENGTH_SHIFT;
  unsigned ip_off = d->hdr & 0xFFu, udp_off = (d->hdr >> 8) & 0xFFu;
  unsigned long long udp_sum = 0;
  unsigned crc, check;

  memcpy(out, order->image, length);
  if (d->patch & AF_TD_PATCH_PRICE)
    patch_le(out, length, (d->offsets >> AF_TD_OFF_PRICE_SHIFT) & 0xFFu, order->price, 8, udp_off, &udp_sum);
  if (d->patch & AF_TD_PATCH_QTY)
    patch_le(out, length, (d->offsets >> AF_TD_OFF_QTY_SHIFT) & 0xFFu, order->qty, 4, udp_off, &udp_sum);
  if (d->patch & AF_TD_PATCH_INSTR)
    patch_le(out, length, (d->offsets >> AF_TD_OFF_INSTR_SHIFT) & 0xFFu, order->instr, 4, udp_off, &udp_sum);
  if (d->patch & AF_TD_PATCH_SEQ)
    patch_le(out, length, (d->offsets >> AF_TD_OFF_SEQ_SHIFT) & 0xFFu, seq, 4, udp_off, &udp_sum);

  /* IP identification and header checksum */
  if (d->patch & AF_TD_PATCH_IPID) {
    if (ip_off + 5 < length) {
      out[ip_off + 4] = (unsigned char)(ip_id >> 8);
      out[ip_off + 5] = (unsigned char)ip_id;
    }
    if (ip_off + 11 < length) {
      check = get16(&out[ip_off + 10]);
      check = ~fold((~check & 0xFFFFu) + (unsigned long long)ip_id) & 0xFFFFu;
      out[ip_off + 10] = (unsigned char)(check >> 8);
      out[ip_off + 11] = (unsigned char)check;
    }
  }

  /* UDP checksum, zero means none */
  if ((d->patch & (AF_TD_PATCH_PRICE | AF_TD_PATCH_QTY | AF_TD_PATCH_INSTR | AF_TD_PATCH_SEQ)) &&
      udp_off + 7 < length) {
    check = get16(&out[udp_off + 6]);
    if (check != 0) {
      check = ~fold((~check & 0xFFFFu) + udp_sum) & 0xFFFFu;
      if (check == 0)
        check = 0xFFFF;
      out[udp_off + 6] = (unsigned char)(check >> 8);
      out[udp_off + 7] = (unsigned char)check;
    }
  }

  crc = crc_of(out, length);
  out[length] = (unsigned char)crc;
  out[length + 1] = (unsigned char)(crc >> 8);
  out[length + 2] = (unsigned char)(crc >> 16);
  out[length + 3] = (unsigned char)(crc >> 24);
  return length + 4;
}

/* killed form: FCS inverted, the terminate block's bytes missing */
static unsigned kill_form(unsigned char *frame, unsigned total)
{
  unsigned length = total - 4, kept = total / 8 * 8, i;
  for (i = length; i < kept; i++)
    frame[i] ^= 0xFFu;
  return kept;
}


static int first_difference(const unsigned char *a, unsigned a_len, const unsigned char *b, unsigned b_len)
{
  unsigned i;
  for (i = 0; i < a_len && i < b_len; i++)
    if (a[i] != b[i])
      return (int)i;
  return a_len == b_len ? -1 : (int)(a_len < b_len ? a_len : b_len);
}

static int match_variant(struct order *order, unsigned how, unsigned long long start, int explain);

/* An order that may have seen either table version is tried with both. */
static int match_order(struct order *order, unsigned how, unsigned long long start, int explain)
{
  struct order *variant;
  int matched;

  if (match_variant(order, how, start, explain))
    return 1;
  if (order->alt_tmpl < 0)
    return 0;
  variant = malloc(sizeof *variant);
  *variant = *order;
  variant->tmpl = (unsigned)order->alt_tmpl;
  variant->qty = order->alt_qty;
  variant->desc = order->alt_desc;
  memcpy(variant->image, order->alt_image, AF_TMPL_BYTES);
  matched = match_variant(variant, how, start, 0);
  if (matched)
    *order = *variant;
  free(variant);
  return matched;
}

static int match_variant(struct order *order, unsigned how, unsigned long long start, int explain)
{
  unsigned char expected[AF_TMPL_BYTES + 16];
  unsigned seqs[6], n_seqs = 0, i, j, total;
  unsigned long long cutoffs[6];
  unsigned long long cutoff;

  for (cutoff = start > 4 ? start - 4 : 0; cutoff <= start; cutoff++) {
    unsigned value = seq_at(order->tmpl, cutoff, 0);
    for (j = 0; j < n_seqs && seqs[j] != value; j++)
      ;
    if (j == n_seqs && n_seqs < 6) {
      cutoffs[n_seqs] = cutoff;
      seqs[n_seqs++] = value;
    }
  }

  for (i = 0; i < n_seqs; i++) {
    total = build_order(order, m.ip_id, seqs[i], expected);
    if (how)
      total = kill_form(expected, total);
    if (first_difference(expected, total, m.tx_buf, m.tx_len) < 0) {
      order->status = how ? ORDER_SEEN_KILLED : ORDER_SEEN_GOOD;
      seq_event(order->tmpl, cutoffs[i] ? cutoffs[i] - 1 : 0, 0, 0);
      return 1;
    }
    if (explain && i == 0) {
      int at = first_difference(expected, total, m.tx_buf, m.tx_len);
      printf("afm:   order %u (template %u, %s form, %u bytes): first difference at byte %d, expected 0x%02x, "
             "got 0x%02x, %u bytes received\n",
             (unsigned)(order - m.orders), order->tmpl, how ? "killed" : "good", total, at,
             at >= 0 && at < (int)total ? expected[at] : 0, at >= 0 && at < (int)m.tx_len ? m.tx_buf[at] : 0,
             m.tx_len);
    }
  }
  return 0;
}

static unsigned host_form(const struct host_frame *host, unsigned char *out)
{
  unsigned length = host->len < 60 ? 60 : host->len, crc;
  memset(out, 0, length);
  memcpy(out, host->bytes, host->len);
  crc = crc_of(out, length);
  out[length] = (unsigned char)crc;
  out[length + 1] = (unsigned char)(crc >> 8);
  out[length + 2] = (unsigned char)(crc >> 16);
  out[length + 3] = (unsigned char)(crc >> 24);
  return length + 4;
}

void afm_tx_byte(unsigned b)
{
  if (m.tx_len < sizeof m.tx_buf)
    m.tx_buf[m.tx_len++] = (unsigned char)b;
}

static void accept_order(unsigned index, unsigned how, unsigned long long start_cycle)
{
  struct order *order = &m.orders[index];
  unsigned j;

  for (j = m.order_head; j < index; j++)
    if (m.orders[j].status == ORDER_WAITING) {
      m.orders[j].status = ORDER_ABSENT;
      note(1, "order %u was not sent", j);
    }
  order->timed_out = 0;
  m.last_matched = index;
  m.ip_id = (m.ip_id + 1) & 0xFFFFu;
  m.orders_seen++;
  if (start_cycle >= order->trigger_cycle && start_cycle > m.clear_cycle) {
    m.lat_last = start_cycle - order->trigger_cycle;
    if (m.lat_last < m.lat_min)
      m.lat_min = m.lat_last;
    if (m.lat_last > m.lat_max)
      m.lat_max = m.lat_last;
  }
  if (start_cycle > m.clear_cycle)
    m.lat_count++;
  m.last_kind = how ? 2 : 1;
  m.last_trigger = order->trigger_cycle;
  checks[how ? AFM_CHECK_ORDERS_KILLED : AFM_CHECK_ORDERS_GOOD]++;
  note(1, "order %u sent %s, start cycle %llu", index, how ? "killed" : "good", start_cycle);
  if (!how && m.recs[order->rec].verdict == VERDICT_PENDING)
    report("order %u left with a good FCS before its trigger frame ended", index);
  check_order_verdict(order);
}

/* An order that may be dropped and has not shown up long after its frame ended is taken as
   dropped, so it stops counting against the queue. A late start still matches it. */
static void expire_orders(void)
{
  unsigned i;
  for (i = m.order_head; i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    const struct frame_rec *rec = &m.recs[order->rec];
    unsigned long long since;
    if (order->status != ORDER_WAITING || !order_optional(order) || rec->verdict == VERDICT_PENDING)
      continue;
    since = rec->close_cycle > order->cancel_cycle ? rec->close_cycle : order->cancel_cycle;
    if (m.cycle > since + ORDER_TIMEOUT) {
      order->status = ORDER_ABSENT;
      order->timed_out = 1;
      note(1, "order %u taken as not sent", i);
    }
  }
  while (m.order_head < m.order_count && m.orders[m.order_head].status != ORDER_WAITING)
    m.order_head++;
}

int afm_tx_end(unsigned how, unsigned long long start_cycle)
{
  static unsigned char expected[sizeof m.tx_buf + 64];
  unsigned i;
  int result = 1;

  m.last_kind = 0;
  m.last_trigger = NEVER;
  while (m.order_head < m.order_count && m.orders[m.order_head].status != ORDER_WAITING)
    m.order_head++;

  /* orders, in fire order, past any that may have been dropped */
  for (i = m.order_head; i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    if (order->status != ORDER_WAITING)
      continue;
    if (match_order(order, how, start_cycle, 0)) {
      accept_order(i, how, start_cycle);
      result = 0;
      goto done;
    }
    if (!order_optional(order))
      break;
  }

  /* host frames */
  if (m.host_head < m.host_count && !how) {
    struct host_frame *host = &m.hosts[m.host_head];
    unsigned total = host_form(host, expected);
    if (first_difference(expected, total, m.tx_buf, m.tx_len) < 0) {
      free(host->bytes);
      host->bytes = NULL;
      m.host_head++;
      m.hosts_seen++;
      checks[AFM_CHECK_HOST_FRAMES]++;
      count(AF_CNT_HOST_TX);
      m.last_kind = 3;

      /* The fire register is set five cycles after the completing block, so a host frame that
         starts well after that has overtaken a queued order. */
      for (i = m.order_head; i < m.order_count; i++)
        if (m.orders[i].status == ORDER_WAITING && !order_optional(&m.orders[i]) &&
            m.orders[i].trigger_cycle + HOST_AFTER_FIRE + (mode() == AF_MODE_40G ? 3 : 0) < start_cycle) {
          report("host frame started in cycle %llu while order %u (trigger cycle %llu) was queued", start_cycle, i,
                 m.orders[i].trigger_cycle);
          result = 1;
          goto done;
        }
      note(1, "host frame sent, %u bytes", total);
      result = 0;
      goto done;
    }
  }

  /* orders taken as dropped too early */
  for (i = (unsigned)(m.last_matched + 1); i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    if (order->status == ORDER_WAITING && !order_optional(order))
      break;
    if (order->status != ORDER_ABSENT || !order->timed_out)
      continue;
    order->status = ORDER_WAITING;
    if (match_order(order, how, start_cycle, 0)) {
      accept_order(i, how, start_cycle);
      note(1, "order %u started late", i);
      result = 0;
      goto done;
    }
    order->status = ORDER_ABSENT;
  }

  if (m.tx_cut_allowed && how) {
    note(1, "TX frame of %u bytes cut by the reset", m.tx_len);
    m.tx_cut_allowed = 0;
    result = 0;
    goto done;
  }
  report("TX frame of %u bytes (%s) matches neither the next order nor the next host frame", m.tx_len,
         how ? "error end" : "terminate");
  for (i = m.order_head; i < m.order_count; i++) {
    if (m.orders[i].status != ORDER_WAITING)
      continue;
    match_order(&m.orders[i], how, start_cycle, 1);
    if (!order_optional(&m.orders[i]))
      break;
  }
  if (m.host_head < m.host_count) {
    unsigned total = host_form(&m.hosts[m.host_head], expected);
    int at = first_difference(expected, total, m.tx_buf, m.tx_len);
    printf("afm:   host frame (%u bytes): first difference at byte %d\n", total, at);
  }
  if (m.order_head >= m.order_count && m.host_head >= m.host_count)
    printf("afm:   no order or host frame was expected\n");

done:
  m.tx_cut_allowed = 0;
  m.tx_len = 0;
  return result;
}

unsigned long long afm_last_trigger_cycle(void)
{
  return m.last_trigger;
}

int afm_last_tx_kind(void)
{
  return m.last_kind;
}

/* ----------------------------------------------------------------------------------------------
 * Host TX and RX copy
 * ---------------------------------------------------------------------------------------------- */

void afm_host_tx_byte(unsigned b)
{
  if (!(m.ctrl & AF_CTRL_HOST_TX_EN))
    m.host_dropping = 1;
  if (m.host_len < sizeof m.host_buf)
    m.host_buf[m.host_len++] = (unsigned char)b;
}

int afm_host_tx_end(unsigned abort_flag)
{
  struct host_frame *host;
  unsigned length = m.host_len;
  int dropping = m.host_dropping;

  m.host_len = 0;
  m.host_dropping = 0;
  if (length == 0)
    abort_flag = 1;

  /* frames dropped by the reset rule or HOST_TX_EN count in neither HOST_ABORT nor HOST_OVER_CAP */
  if (!m.host_sync) {
    m.host_sync = 1;
    m.host_sync_cycle = m.cycle;
    note(1, "first host frame after reset dropped");
    return 0;
  }
  if (dropping) {
    note(1, "host frame dropped, HOST_TX_EN low");
    return 0;
  }
  if (abort_flag) {
    count(AF_CNT_HOST_ABORT);
    return 0;
  }
  if (length > m.host_tx_cap) {
    count(AF_CNT_HOST_OVER_CAP);
    return 0;
  }
  m.hosts = grow(m.hosts, &m.host_cap, m.host_count + 1, sizeof *m.hosts);
  host = &m.hosts[m.host_count++];
  host->bytes = malloc(length);
  memcpy(host->bytes, m.host_buf, length);
  host->len = length;
  return 0;
}

void afm_copy_backpressure(unsigned applied)
{
  m.copy_backpressure = applied != 0;
}

void afm_copy_byte(unsigned b)
{
  if (m.copy_len < sizeof m.copy_buf)
    m.copy_buf[m.copy_len++] = (unsigned char)b;
}

static int copy_matches(const struct copy_frame *copy)
{
  if (m.copy_len == copy->len && !memcmp(copy->bytes, m.copy_buf, copy->len))
    return 1;
  if (!m.first_copy_done && m.copy_len > copy->len &&
      !memcmp(copy->bytes, m.copy_buf + m.copy_len - copy->len, copy->len))
    return 1;
  if (copy->loose && m.copy_len + 16 >= copy->len && m.copy_len <= copy->len + 16)
    return !memcmp(copy->bytes, m.copy_buf, m.copy_len < copy->len ? m.copy_len : copy->len);
  return m.copy_len == copy->alt_len && !memcmp(copy->bytes, m.copy_buf, copy->alt_len);
}

int afm_copy_end(unsigned failed)
{
  unsigned i, found = m.copy_count;
  int result = 0, expect_failed;
  struct copy_frame *copy;

  for (i = m.copy_head; i < m.copy_count; i++)
    if (copy_matches(&m.copies[i])) {
      found = i;
      break;
    }
  if (found == m.copy_count) {
    report("RX copy of %u bytes matches no expected frame (%u pending)", m.copy_len, m.copy_count - m.copy_head);
    if (m.copy_head < m.copy_count) {
      copy = &m.copies[m.copy_head];
      printf("afm:   next expected copy: %u bytes, first difference at byte %d\n", copy->len,
             first_difference(copy->bytes, copy->len, m.copy_buf, m.copy_len));
      free(copy->bytes);
      m.copy_head++;
    }
    m.copy_len = 0;
    return 1;
  }
  if (found > m.copy_head && !m.copy_backpressure) {
    report("RX copy skipped %u frames without backpressure", found - m.copy_head);
    result = 1;
  }
  for (i = m.copy_head; i < found; i++) {
    free(m.copies[i].bytes);
    m.copies_dropped++;
    checks[AFM_CHECK_COPIES_DROPPED]++;
    count_bool(AF_CNT_COPY_DROP, i >= m.copy_clear_mark, 1);
  }
  copy = &m.copies[found];
  expect_failed = m.recs[copy->rec].verdict != VERDICT_PASS || !m.first_copy_done;
  checks[AFM_CHECK_COPIES]++;
  checks[expect_failed ? AFM_CHECK_COPIES_FAILED : AFM_CHECK_COPIES_PASSED]++;
  if ((failed != 0) != expect_failed) {
    report("RX copy of %u bytes flagged %s, expected %s", m.copy_len, failed ? "failed" : "passed",
           expect_failed ? "failed" : "passed");
    result = 1;
  }
  free(copy->bytes);
  m.copy_head = found + 1;
  m.first_copy_done = 1;
  m.copies_seen++;
  count_bool(AF_CNT_COPY_FRAMES, found >= m.copy_clear_mark, 1);
  m.copy_len = 0;
  return result;
}

/* ----------------------------------------------------------------------------------------------
 * Registers
 * ---------------------------------------------------------------------------------------------- */

static unsigned strobe_mask(unsigned strb)
{
  unsigned mask = 0;
  int i;
  for (i = 0; i < 4; i++)
    if (strb >> i & 1)
      mask |= 0xFFu << (8 * i);
  return mask;
}

static unsigned merge(unsigned old, unsigned data, unsigned strb, unsigned field)
{
  unsigned mask = strobe_mask(strb);
  return ((old & ~mask) | (data & mask)) & field;
}

static void flag(unsigned bit)
{
  m.flags |= bit;
}

static void timing_guess(unsigned flag_bit, const char *what)
{
  m.flags_free |= flag_bit;
  m.timing_guesses++;
  note(1, "%s may fall in a busy window, taken as accepted", what);
}

static int mt_offsets_ok(unsigned offsets)
{
  unsigned instr = offsets & 0xFFu, price = (offsets >> 8) & 0xFFu, qty = (offsets >> 16) & 0xFFu;
  if (instr < 3 || price < 3 || qty < 3)
    return 0;
  if (instr < price + 8 && price < instr + 4)
    return 0;
  if (instr < qty + 4 && qty < instr + 4)
    return 0;
  return !(price < qty + 4 && qty < price + 8);
}

/* Orders the model cannot place yet make the answer uncertain. We take a template as busy while
   it has an order that must still be sent, and as free when its only open orders may have been
   dropped, because those have usually left the queue by the time software rewrites a template. */
static int template_busy(unsigned t, int *uncertain)
{
  unsigned i;
  int open = 0, mandatory = 0;
  *uncertain = 0;
  if (m.desc[t].ctrl & AF_TD_CTRL_ENABLE)
    return 1;
  for (i = m.order_head; i < m.order_count; i++)
    if (m.orders[i].status == ORDER_WAITING && m.orders[i].tmpl == t) {
      open = 1;
      mandatory |= !order_optional(&m.orders[i]);
    }
  *uncertain = open;
  return mandatory;
}

static void table_command(unsigned command)
{
  unsigned set = command & 0x3FFu, way = (command >> AF_TT_CMD_WAY_SHIFT) & 3u;
  unsigned op = (command >> AF_TT_CMD_OP_SHIFT) & 7u;
  struct entry *e = &m.table[set][way];

  if (op < AF_TT_OP_WRITE_ARM || op > AF_TT_OP_READ) {
    flag(AF_FLAGS_TT_CMD_REFUSED);
    return;
  }
  if (maybe_busy(&m.tt_pending, m.tt_since, TT_BUSY_LIMIT))
    timing_guess(AF_FLAGS_TT_CMD_REFUSED, "TT_CMD");
  m.cmd.valid = op != AF_TT_OP_READ;
  m.cmd.set = set;
  m.cmd.way = way;
  m.cmd.op = op;
  m.cmd.old = *e;
  if (op <= AF_TT_OP_WRITE_DISARM) {
    e->threshold = (uint64_t)m.tt_data[1] << 32 | m.tt_data[0];
    e->instr = m.tt_data[2];
    e->word3 = m.tt_data[3];
  }
  if (op == AF_TT_OP_WRITE_ARM || op == AF_TT_OP_ARM) {
    e->arm = ARM_SET;
    e->epoch++;
  } else if (op == AF_TT_OP_WRITE_DISARM || op == AF_TT_OP_DISARM) {
    e->arm = ARM_CLEAR;
    e->epoch++;
  } else if (op == AF_TT_OP_READ) {
    memcpy(m.tt_rdata_prev, m.tt_rdata, sizeof m.tt_rdata);
    m.tt_rarm_prev = m.tt_rarm;
    m.tt_rdata[0] = (unsigned)e->threshold;
    m.tt_rdata[1] = (unsigned)(e->threshold >> 32);
    m.tt_rdata[2] = e->instr;
    m.tt_rdata[3] = e->word3;
    m.tt_rarm = e->arm == ARM_SET;
    m.tt_rarm_free = e->arm == ARM_UNKNOWN;
  }
  m.tt_pending = 1;
  m.tt_since = m.cycle;
  if (m.cmd.valid)
    revisit_lookups(set);
}

static void template_command(unsigned command)
{
  unsigned line = command & 15u, t = (command >> AF_TR_CMD_TMPL_SHIFT) & 15u, w, i;
  int uncertain;

  if (maybe_busy(&m.tr_pending, m.tr_since, TR_BUSY_LIMIT))
    timing_guess(AF_FLAGS_TR_CMD_REFUSED, "TR_CMD");
  if (command & AF_TR_CMD_WRITE) {
    int busy = template_busy(t, &uncertain);
    if (uncertain)
      timing_guess(AF_FLAGS_TMPL_RAM_REFUSED, "template RAM write while orders are in flight");
    if (busy) {
      flag(AF_FLAGS_TMPL_RAM_REFUSED);
      return;
    }
    for (w = 0; w < 4; w++)
      for (i = 0; i < 4; i++)
        m.tmpl_ram[t][line * 16 + w * 4 + i] = (unsigned char)(m.tr_data[w] >> (8 * i));
  } else {
    memcpy(m.tr_data_prev, m.tr_data, sizeof m.tr_data);
    for (w = 0; w < 4; w++)
      m.tr_data[w] = get32le(&m.tmpl_ram[t][line * 16 + w * 4]);
  }
  m.tr_pending = 1;
  m.tr_since = m.cycle;
}

static void descriptor_write(unsigned t, unsigned reg, unsigned data, unsigned strb)
{
  struct descriptor *d = &m.desc[t];
  int uncertain, busy = template_busy(t, &uncertain);
  unsigned value;

  switch (reg) {
  case 0x00:
    value = merge(d->ctrl, data, strb, AF_TD_CTRL_ENABLE | AF_TD_CTRL_LENGTH_MASK);
    if ((value & AF_TD_CTRL_LENGTH_MASK) != (d->ctrl & AF_TD_CTRL_LENGTH_MASK)) {
      unsigned length = (value & AF_TD_CTRL_LENGTH_MASK) >> AF_TD_CTRL_LENGTH_SHIFT;
      if (length < AF_TD_LENGTH_MIN || length > AF_TD_LENGTH_MAX) {
        flag(AF_FLAGS_TMPL_DESC_REFUSED);
        return;
      }
      if (uncertain) {
        m.desc_free[t] |= 1u;
        timing_guess(AF_FLAGS_TMPL_DESC_REFUSED, "TD_CTRL write while orders are in flight");
      }
      if (busy) {
        flag(AF_FLAGS_TMPL_DESC_REFUSED);
        return;
      }
    }
    d->ctrl = value;
    return;
  case 0x04:
  case 0x08:
  case 0x0C:
    if (uncertain) {
      m.desc_free[t] |= 1u << (reg / 4);
      timing_guess(AF_FLAGS_TMPL_DESC_REFUSED, "descriptor write while orders are in flight");
    }
    if (busy) {
      flag(AF_FLAGS_TMPL_DESC_REFUSED);
      return;
    }
    if (reg == 0x04)
      d->hdr = merge(d->hdr, data, strb, 0xFFFFu);
    else if (reg == 0x08)
      d->patch = merge(d->patch, data, strb, 0x1Fu);
    else
      d->offsets = merge(d->offsets, data, strb, 0xFFFFFFFFu);
    return;
  case 0x10:
    seq_event(t, m.cycle, 1, merge(seq_at(t, 0, 1), data, strb, 0xFFFFFFFFu));
    return;
  default:
    return;
  }
}

static void counters_clear(void)
{
  unsigned i;
  for (i = 0; i < AF_NUM_COUNTERS; i++) {
    m.cnt[i].lo = 0;
    m.cnt[i].hi = 0;
  }

  /* The block counts an event some cycles after the model, so recent ones may land after the clear. */
  for (i = 0; i < EVENT_HISTORY && i < m.event_next; i++)
    if (m.events[i].cycle + CLEAR_WINDOW >= m.cycle)
      m.cnt[m.events[i].index].hi++;
  for (i = 0; i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    order->before_clear = order->trigger_cycle + CLEAR_WINDOW >= m.cycle ? 2 : 1;
    order->end_before_clear = order->status != ORDER_WAITING ? 2 : 1;
  }
  m.copy_clear_mark = m.copy_count;
  m.clear_cycle = m.cycle;
  m.lat_last = 0;
  m.lat_min = 0xFFFFFFFFu;
  m.lat_max = 0;
  m.lat_count = 0;
  memset(m.seq_expected, 0, sizeof m.seq_expected);
  memset(m.seq_expected_prev, 0, sizeof m.seq_expected_prev);
  m.seq_valid = 0;
  m.seq_valid_prev = 0;
  m.seq_unsure = 0;
}

/* The blocks still on their way to the decoder when the mode changes are decoded in the new mode,
   so the invalid types the model counted for them in the last few cycles become uncertain. */
static void block_type_unsure(void)
{
  struct counter *c = &m.cnt[AF_CNT_BLOCK_TYPE];
  unsigned i;
  for (i = 0; i < EVENT_HISTORY && i < m.event_next; i++)
    if (m.events[i].index == AF_CNT_BLOCK_TYPE && m.events[i].cycle + CLEAR_WINDOW >= m.cycle && c->lo > 0)
      c->lo--;
}

static void ctrl_write(unsigned data, unsigned strb)
{
  unsigned value = merge(m.ctrl, data, strb, 0xFu);
  unsigned held_mode = m.ctrl & AF_CTRL_MODE_MASK;
  int was_enabled = enabled();

  if ((was_enabled && (value & AF_CTRL_MODE_MASK) != held_mode) ||
      (value & AF_CTRL_MODE_MASK) == (3u << AF_CTRL_MODE_SHIFT)) {
    flag(AF_FLAGS_MODE_IGNORED);
    value = (value & ~AF_CTRL_MODE_MASK) | held_mode;
  }
  m.ctrl = value;

  /* A mode change restarts marker lock and the lock search of lanes 1 to 3, and lane 0 keeps
     its block lock. */
  if ((m.ctrl & AF_CTRL_MODE_MASK) != held_mode) {
    unsigned lane;
    reset_40g();
    for (lane = 1; lane < LANES; lane++)
      memset(&m.lanes[lane], 0, sizeof m.lanes[lane]);
    memset(sh.block_since + 1, 0, (LANES - 1) * sizeof *sh.block_since);
    block_type_unsure();
    m.mode_settle = 1;
    note(1, "mode %u", mode());
  }
  if (was_enabled && !enabled()) {
    /* In 40GBASE-R the frame can end a beat either side of the model's (see add_copy). */
    m.loose_close = 1;
    if (m.rx_state == RX_FRAME)
      close_frame(CLOSE_ERROR);
    m.loose_close = 0;
    m.rx_state = RX_IDLE;
    cancel_unstarted();
    note(1, "datapath disabled");
  }
}

void afm_reg_write(unsigned addr, unsigned data, unsigned strb)
{
  unsigned field;
  addr &= 0xFFFCu;

  if (addr == AF_CTRL) {
    ctrl_write(data, strb);
  } else if (addr == AF_CMD) {
    if (data & AF_CMD_CNT_CLEAR)
      counters_clear();
  } else if (addr == AF_FLAGS) {
    m.flags &= ~(data & strobe_mask(strb));
    m.flags_free &= ~(data & strobe_mask(strb));
  } else if (addr >= AF_MARGIN_10G && addr <= AF_MARGIN_40G) {
    m.margin[(addr - AF_MARGIN_10G) / 4] = merge(m.margin[(addr - AF_MARGIN_10G) / 4], data, strb, 0xFFFu);
  } else if (addr == AF_MAX_FRAME) {
    /* the written value saturates as a whole, so 0x10000 stores the limit */
    field = merge(m.max_frame, data, strb, 0xFFFFFFFFu);
    m.max_frame = field > AF_LENGTH_LIMIT ? AF_LENGTH_LIMIT : field < AF_MAX_FRAME_MIN ? AF_MAX_FRAME_MIN : field;
  } else if (addr == AF_HOST_TX_CAP) {
    field = merge(m.host_tx_cap, data, strb, 0xFFFFFFFFu);
    m.host_tx_cap = field > AF_LENGTH_LIMIT ? AF_LENGTH_LIMIT : field;
  } else if (addr == AF_AM_INTERVAL || addr == AF_AM_BIP_POS || (addr >= AF_AM_MARKER(0) && addr <= AF_AM_MARKER(3))) {
    if (enabled())
      flag(AF_FLAGS_MODE_IGNORED);
    else if (addr == AF_AM_INTERVAL)
      m.am_interval = merge(m.am_interval, data, strb, 0xFFFFu);
    else if (addr == AF_AM_BIP_POS)
      m.am_bip_pos = merge(m.am_bip_pos, data, strb, 7u);
    else
      m.am_marker[(addr - AF_AM_MARKER(0)) / 4] =
          merge(m.am_marker[(addr - AF_AM_MARKER(0)) / 4], data, strb, 0xFFFFFFu);
  } else if (addr >= AF_MT_TYPE(0) && addr < AF_MT_TYPE(AF_NUM_MSG_TMPL)) {
    unsigned t = (addr - AF_MT_TYPE(0)) / 8;
    if (addr & 4) {
      field = merge(m.mt_offsets[t], data, strb, 0xFFFFFFu);
      if (mt_offsets_ok(field))
        m.mt_offsets[t] = field;
      else
        flag(AF_FLAGS_MSG_TMPL_REFUSED);
    } else {
      field = merge(m.mt_type[t], data, strb, AF_MT_TYPE_ENABLE | 0xFFu);
      if ((field & AF_MT_TYPE_ENABLE) && !mt_offsets_ok(m.mt_offsets[t]))
        flag(AF_FLAGS_MSG_TMPL_REFUSED);
      else
        m.mt_type[t] = field;
    }
  } else if (addr >= AF_GROUP_ADDR(0) && addr < AF_GROUP_ADDR(AF_NUM_GROUPS)) {
    unsigned g = (addr - AF_GROUP_ADDR(0)) / 8;
    if (addr & 4)
      m.group_port[g] = merge(m.group_port[g], data, strb, AF_GROUP_PORT_ENABLE | 0xFFFFu);
    else
      m.group_addr[g] = merge(m.group_addr[g], data, strb, 0xFFFFFFFFu);
  } else if (addr >= AF_TD_CTRL(0) && addr < AF_TD_CTRL(AF_NUM_TMPL)) {
    descriptor_write((addr - AF_TD_CTRL(0)) / 32, (addr - AF_TD_CTRL(0)) % 32, data, strb);
  } else if (addr >= AF_TR_DATA(0) && addr <= AF_TR_DATA(3)) {
    if (maybe_busy(&m.tr_pending, m.tr_since, TR_BUSY_LIMIT))
      timing_guess(AF_FLAGS_TR_CMD_REFUSED, "TR_DATA");
    m.tr_data[(addr - AF_TR_DATA(0)) / 4] = merge(m.tr_data[(addr - AF_TR_DATA(0)) / 4], data, strb, 0xFFFFFFFFu);
    m.tr_data_prev[(addr - AF_TR_DATA(0)) / 4] = m.tr_data[(addr - AF_TR_DATA(0)) / 4];
  } else if (addr == AF_TR_CMD) {
    template_command(data);
  } else if (addr >= AF_TT_DATA(0) && addr <= AF_TT_DATA(3)) {
    if (maybe_busy(&m.tt_pending, m.tt_since, TT_BUSY_LIMIT))
      timing_guess(AF_FLAGS_TT_CMD_REFUSED, "TT_DATA");
    m.tt_data[(addr - AF_TT_DATA(0)) / 4] = merge(m.tt_data[(addr - AF_TT_DATA(0)) / 4], data, strb, 0xFFFFFFFFu);
  } else if (addr == AF_TT_CMD) {
    table_command(data);
  }
}

static int mapped(unsigned addr)
{
  if (addr <= AF_AM_BIP_POS || (addr >= AF_AM_MARKER(0) && addr <= AF_AM_MARKER(3)))
    return 1;
  if (addr >= AF_MT_TYPE(0) && addr < AF_MT_TYPE(AF_NUM_MSG_TMPL))
    return 1;
  if (addr >= AF_GROUP_ADDR(0) && addr < AF_GROUP_ADDR(AF_NUM_GROUPS))
    return 1;
  if (addr >= AF_TD_CTRL(0) && addr < AF_TD_CTRL(AF_NUM_TMPL))
    return (addr - AF_TD_CTRL(0)) % 32 <= 0x14;
  if (addr >= AF_TR_DATA(0) && addr <= AF_TR_CMD)
    return 1;
  if (addr >= AF_TT_DATA(0) && addr <= AF_TT_CMD)
    return 1;
  if (addr >= AF_TT_RDATA(0) && addr <= AF_TT_RARM)
    return 1;
  if (addr >= AF_COUNTER(0) && addr < AF_COUNTER(AF_COUNTER_SPAN))
    return 1;
  if (addr >= AF_LAT_LAST && addr <= AF_LAT_COUNT)
    return 1;
  if (addr >= AF_SEQ_EXPECTED(0) && addr < AF_SEQ_EXPECTED(AF_NUM_CHANNELS))
    return 1;
  return addr == AF_SEQ_VALID(0) || addr == AF_SEQ_VALID(1);
}

int afm_reg_write_check(unsigned addr, unsigned resp)
{
  unsigned want = mapped(addr & 0xFFFCu) ? 0 : 2;
  checks[AFM_CHECK_WRITE_RESP]++;
  if (resp == want)
    return 0;
  report("write to 0x%04x answered response %u, expected %s", addr, resp, want ? "SLVERR" : "OKAY");
  return 1;
}

/* the kind that expect() and expect_either() count, set by afm_reg_read_check */
static unsigned read_kind = AFM_CHECK_REG_READS;

static int expect(unsigned addr, unsigned got, unsigned want)
{
  checks[read_kind]++;
  if (got == want)
    return 0;
  report("read 0x%04x returned 0x%08x, expected 0x%08x", addr, got, want);
  return 1;
}

static int expect_either(unsigned addr, unsigned got, unsigned want, unsigned other)
{
  checks[read_kind]++;
  if (got == want || got == other)
    return 0;
  report("read 0x%04x returned 0x%08x, expected 0x%08x or 0x%08x", addr, got, want, other);
  return 1;
}

int afm_reg_read_check(unsigned addr, unsigned data, unsigned resp)
{
  addr &= 0xFFFCu;
  read_kind = AFM_CHECK_REG_READS;

  if (!mapped(addr)) {
    checks[AFM_CHECK_UNMAPPED_READS]++;
    if (resp != 2 || data != 0) {
      report("read of unmapped 0x%04x returned 0x%08x with response %u, expected zero and SLVERR", addr, data, resp);
      return 1;
    }
    return 0;
  }
  if (resp != 0) {
    report("read of 0x%04x answered response %u, expected OKAY", addr, resp);
    return 1;
  }

  switch (addr) {
  case AF_ID: return expect(addr, data, AF_ID_VALUE);
  case AF_VERSION: return expect(addr, data, AF_VERSION_VALUE);
  case AF_CTRL: return expect(addr, data, m.ctrl);
  case AF_CMD: return expect(addr, data, 0);
  case AF_STATUS:
    if (!(data & AF_STATUS_TT_BUSY))
      m.tt_pending = 0;
    else if (m.cycle > m.tt_since + TT_BUSY_LIMIT + 4)
      report("STATUS.TT_BUSY still set %llu cycles after the last table command", m.cycle - m.tt_since);
    if (!(data & AF_STATUS_TR_BUSY))
      m.tr_pending = 0;
    else if (m.cycle > m.tr_since + TR_BUSY_LIMIT + 4)
      report("STATUS.TR_BUSY still set %llu cycles after the last template command", m.cycle - m.tr_since);
    if (((data & AF_STATUS_HOST_TX_SYNC) != 0) != m.host_sync && !(m.host_sync && m.cycle < m.host_sync_cycle + 4)) {
      report("STATUS.HOST_TX_SYNC is %u, expected %u", (data & AF_STATUS_HOST_TX_SYNC) != 0, m.host_sync);
      return 1;
    }
    return status_check(data) != 0;
  case AF_FLAGS:
    m.flags = (m.flags & ~m.flags_free) | (data & m.flags_free);
    return expect(addr, data, m.flags);
  case AF_MARGIN_10G:
  case AF_MARGIN_25G:
  case AF_MARGIN_40G: return expect(addr, data, m.margin[(addr - AF_MARGIN_10G) / 4]);
  case AF_MAX_FRAME: return expect(addr, data, m.max_frame);
  case AF_HOST_TX_CAP: return expect(addr, data, m.host_tx_cap);
  case AF_IP_ID: {
    unsigned in_flight = unresolved_orders(-1);
    checks[AFM_CHECK_SEQ_REGS]++;
    if (((data - m.ip_id) & 0xFFFFu) <= in_flight && data <= 0xFFFFu)
      return 0;
    report("IP_ID is 0x%04x, expected 0x%04x (up to %u more)", data, m.ip_id, in_flight);
    return 1;
  }
  case AF_LAT_COUNT: {
    unsigned in_flight = unresolved_orders(-1);
    checks[AFM_CHECK_LATENCY_REGS]++;
    if (data - (unsigned)m.lat_count <= in_flight)
      return 0;
    report("LAT_COUNT is %u, expected %llu (up to %u more)", data, m.lat_count, in_flight);
    return 1;
  }
  case AF_LAT_LAST:
  case AF_LAT_MIN:
  case AF_LAT_MAX:
    if (unresolved_orders(-1))
      return 0;
    read_kind = AFM_CHECK_LATENCY_REGS;
    return expect(addr, data, (unsigned)(addr == AF_LAT_LAST ? m.lat_last : addr == AF_LAT_MIN ? m.lat_min : m.lat_max));
  case AF_AM_INTERVAL: return expect(addr, data, m.am_interval);
  case AF_AM_BIP_POS: return expect(addr, data, m.am_bip_pos);
  case AF_TR_CMD:
  case AF_TT_CMD: return expect(addr, data, 0);
  case AF_TT_RARM:
    maybe_busy(&m.tt_pending, m.tt_since, TT_BUSY_LIMIT);
    if (m.tt_rarm_free) {
      m.tt_rarm = (int)(data & 1);
      m.tt_rarm_free = 0;
    }
    if (m.tt_pending)
      return expect_either(addr, data, (unsigned)m.tt_rarm, (unsigned)m.tt_rarm_prev);
    return expect(addr, data, (unsigned)m.tt_rarm);
  default:
    break;
  }

  if (addr >= AF_AM_MARKER(0) && addr <= AF_AM_MARKER(3))
    return expect(addr, data, m.am_marker[(addr - AF_AM_MARKER(0)) / 4]);
  if (addr >= AF_MT_TYPE(0) && addr < AF_MT_TYPE(AF_NUM_MSG_TMPL)) {
    unsigned t = (addr - AF_MT_TYPE(0)) / 8;
    return expect(addr, data, addr & 4 ? m.mt_offsets[t] : m.mt_type[t]);
  }
  if (addr >= AF_GROUP_ADDR(0) && addr < AF_GROUP_ADDR(AF_NUM_GROUPS)) {
    unsigned g = (addr - AF_GROUP_ADDR(0)) / 8;
    return expect(addr, data, addr & 4 ? m.group_port[g] : m.group_addr[g]);
  }
  if (addr >= AF_TD_CTRL(0) && addr < AF_TD_CTRL(AF_NUM_TMPL)) {
    unsigned t = (addr - AF_TD_CTRL(0)) / 32, reg = (addr - AF_TD_CTRL(0)) % 32, *field = NULL;
    struct descriptor *d = &m.desc[t];
    if (reg == 0x10) {
      unsigned value = seq_at(t, 0, 1), in_flight = unresolved_orders((int)t);
      checks[AFM_CHECK_SEQ_REGS]++;
      if (data - value <= in_flight)
        return 0;
      report("TD_SEQ[%u] read 0x%08x, expected 0x%08x (up to %u more)", t, data, value, in_flight);
      return 1;
    }
    if (reg == 0x14)
      return unresolved_orders((int)t) ? 0 : expect(addr, data, 0);
    field = reg == 0 ? &d->ctrl : reg == 4 ? &d->hdr : reg == 8 ? &d->patch : &d->offsets;
    if (m.desc_free[t] >> (reg / 4) & 1) {
      *field = data;
      m.desc_free[t] &= ~(1u << (reg / 4));
    }
    return expect(addr, data, *field);
  }
  if (addr >= AF_TR_DATA(0) && addr <= AF_TR_DATA(3)) {
    unsigned w = (addr - AF_TR_DATA(0)) / 4;
    if (maybe_busy(&m.tr_pending, m.tr_since, TR_BUSY_LIMIT))
      return expect_either(addr, data, m.tr_data[w], m.tr_data_prev[w]);
    return expect(addr, data, m.tr_data[w]);
  }
  if (addr >= AF_TT_DATA(0) && addr <= AF_TT_DATA(3))
    return expect(addr, data, m.tt_data[(addr - AF_TT_DATA(0)) / 4]);
  if (addr >= AF_TT_RDATA(0) && addr <= AF_TT_RDATA(3)) {
    unsigned w = (addr - AF_TT_RDATA(0)) / 4;
    if (maybe_busy(&m.tt_pending, m.tt_since, TT_BUSY_LIMIT))
      return expect_either(addr, data, m.tt_rdata[w], m.tt_rdata_prev[w]);
    return expect(addr, data, m.tt_rdata[w]);
  }
  if (addr >= AF_COUNTER(AF_NUM_COUNTERS) && addr < AF_COUNTER(AF_COUNTER_SPAN))
    return expect(addr, data, 0);
  if (addr >= AF_SEQ_EXPECTED(0) && addr < AF_SEQ_EXPECTED(AF_NUM_CHANNELS)) {
    unsigned c = (addr - AF_SEQ_EXPECTED(0)) / 4;
    if (m.seq_unsure >> c & 1)
      return expect(addr, data, data);
    return expect_either(addr, data, m.seq_expected[c], m.seq_expected_prev[c]);
  }
  if (addr == AF_SEQ_VALID(0) || addr == AF_SEQ_VALID(1)) {
    int shift = addr == AF_SEQ_VALID(0) ? 0 : 32;
    unsigned unsure = (unsigned)(m.seq_unsure >> shift);
    return expect_either(addr, data & ~unsure, (unsigned)(m.seq_valid >> shift) & ~unsure,
                         (unsigned)(m.seq_valid_prev >> shift) & ~unsure);
  }
  return 0;
}

/* ----------------------------------------------------------------------------------------------
 * Counters, reset and summary
 * ---------------------------------------------------------------------------------------------- */

static void add_range(unsigned long long *lo, unsigned long long *hi, unsigned index, unsigned want, int sure,
                      int maybe)
{
  if (index != want)
    return;
  if (sure) {
    (*lo)++;
    (*hi)++;
  } else if (maybe) {
    (*hi)++;
  }
}

static void counter_range(unsigned index, unsigned long long *lo, unsigned long long *hi, int *free_value)
{
  unsigned i;
  *lo = m.cnt[index].lo;
  *hi = m.cnt[index].hi;
  *free_value = m.cnt[index].free;

  /* order outcomes */
  for (i = 0; i < m.order_count; i++) {
    const struct order *order = &m.orders[i];
    int fire_on = order->before_clear != 1, end_sure = !order->end_before_clear;
    int end_maybe = order->end_before_clear == 1 || end_sure;
    int reason = order->fire_kind == FIRE_MAYBE_BAD ? AF_CNT_TRIG_BAD
                 : order->fire_kind == FIRE_MAYBE_FULL ? AF_CNT_QUEUE_FULL : -1;
    int sure_fire = order->fire_kind == FIRE_SURE;
    switch (order->status) {
    case ORDER_SEEN_GOOD:
    case ORDER_SEEN_KILLED:
      add_range(lo, hi, index, AF_CNT_FIRE, !order->before_clear, fire_on);
      add_range(lo, hi, index, order->status == ORDER_SEEN_GOOD ? AF_CNT_ORDER_GOOD : AF_CNT_KILL,
                end_sure && order->end_before_clear != 1, end_maybe);
      break;
    case ORDER_ABSENT:
      add_range(lo, hi, index, AF_CNT_FIRE, !order->before_clear && sure_fire, fire_on);
      add_range(lo, hi, index, AF_CNT_CANCEL, end_sure && sure_fire, end_maybe);
      if (reason >= 0)
        add_range(lo, hi, index, (unsigned)reason, 0, fire_on);
      break;
    default:
      add_range(lo, hi, index, AF_CNT_FIRE, !order->before_clear && sure_fire, fire_on);
      add_range(lo, hi, index, AF_CNT_ORDER_GOOD, 0, end_maybe);
      add_range(lo, hi, index, AF_CNT_KILL, 0, end_maybe);
      add_range(lo, hi, index, AF_CNT_CANCEL, 0, end_maybe);
      if (reason >= 0)
        add_range(lo, hi, index, (unsigned)reason, 0, fire_on);
      break;
    }
  }

  /* frames still on their way to the host */
  if (index == AF_CNT_COPY_FRAMES || (index == AF_CNT_COPY_DROP && m.copy_backpressure))
    for (i = m.copy_head; i < m.copy_count; i++)
      add_range(lo, hi, index, index, 0, i >= m.copy_clear_mark);
  if (index == AF_CNT_HOST_TX)
    *hi += m.host_count - m.host_head;
}

unsigned afm_counter(unsigned index)
{
  unsigned long long lo, hi;
  int free_value;
  if (index >= AF_NUM_COUNTERS)
    return 0;
  counter_range(index, &lo, &hi, &free_value);
  return (unsigned)lo;
}

int afm_counter_check(unsigned index, unsigned value)
{
  unsigned long long lo, hi;
  int free_value;
  if (index >= AF_NUM_COUNTERS) {
    report("counter index %u out of range", index);
    return 1;
  }
  counter_range(index, &lo, &hi, &free_value);
  if (free_value) {
    checks[AFM_CHECK_COUNTERS_FREE]++;
    return 0;
  }
  checks[lo == hi ? AFM_CHECK_COUNTERS_EXACT : AFM_CHECK_COUNTERS_RANGE]++;
  if (index == AF_CNT_CANCEL)
    checks[AFM_CHECK_CANCELS] += lo;
  if ((unsigned long long)(unsigned)(value - (unsigned)lo) <= hi - lo)
    return 0;
  if (lo == hi)
    report("counter %u (0x%04x) is %u, expected %llu", index, AF_COUNTER(index), value, lo);
  else
    report("counter %u (0x%04x) is %u, expected %llu to %llu", index, AF_COUNTER(index), value, lo, hi);
  return 1;
}

unsigned afm_orders_expected(void)
{
  unsigned i, n = 0;
  for (i = 0; i < m.order_count; i++)
    if (m.orders[i].status != ORDER_ABSENT && (m.orders[i].status != ORDER_WAITING || !order_optional(&m.orders[i])))
      n++;
  return n;
}

unsigned afm_orders_seen(void)
{
  return m.orders_seen;
}

/* AFM_VERBOSE in the environment overrides the testbench's level */
void afm_set_verbose(int level)
{
  const char *forced = getenv("AFM_VERBOSE");
  m.verbose = forced ? atoi(forced) : level;
}

void afm_cycle(unsigned long long cycle)
{
  unsigned lane;

  if (cycle > m.cycle)
    m.cycle = cycle;

  /* loss of signal, found here so that it is in order with the copy stream */
  for (lane = 0; lane < LANES; lane++) {
    struct lane *ln = &m.lanes[lane];
    if (ln->locked && ln->seen && cycle > ln->last_cycle + 64 && (lane == 0 || mode() == AF_MODE_40G))
      lose_lock(lane, 1);
  }
  if (mode() == AF_MODE_40G) {
    decode_due(cycle);
    align_start();
  }
  if ((cycle & 63) == 0)
    expire_orders();
  status_record();
}

static void release_lists(void)
{
  unsigned i;
  for (i = m.host_head; i < m.host_count; i++)
    free(m.hosts[i].bytes);
  for (i = m.copy_head; i < m.copy_count; i++)
    free(m.copies[i].bytes);
  free(m.hosts);
  free(m.copies);
  free(m.orders);
  free(m.recs);
}

void afm_reset(void)
{
  int verbose = m.verbose, errors = m.errors, t;
  unsigned long long cycle = m.cycle;

  release_lists();
  memset(&m, 0, sizeof m);
  memset(sh.status, 0, sizeof sh.status);
  sh.next = sh.count = sh.last = 0;
  memset(sh.block_since, 0, sizeof sh.block_since);
  m.verbose = verbose;
  m.errors = errors;
  m.cycle = cycle;

  m.margin[0] = AF_MARGIN_10G_RESET;
  m.margin[1] = AF_MARGIN_25G_RESET;
  m.margin[2] = AF_MARGIN_40G_RESET;
  m.max_frame = AF_MAX_FRAME_RESET;
  m.host_tx_cap = AF_HOST_TX_CAP_RESET;
  m.am_interval = AF_AM_INTERVAL_RESET;
  m.am_bip_pos = AF_AM_BIP_POS_RESET;
  m.am_marker[0] = 0x477690u;
  m.am_marker[1] = 0xE6C4F0u;
  m.am_marker[2] = 0x9B65C5u;
  m.am_marker[3] = 0x3D79A2u;
  for (t = 0; t < AF_NUM_TMPL; t++)
    m.desc[t].ctrl = AF_TD_LENGTH_MIN << AF_TD_CTRL_LENGTH_SHIFT;
  m.tt_rarm_prev = 0;
  m.last_trigger = NEVER;
  m.rx_state = RX_IDLE;
  m.tx_cut_allowed = 1;
  m.last_matched = -1;
  m.lat_min = 0xFFFFFFFFu;
  reset_40g();
  note(1, "reset");
}

int afm_final(void)
{
  unsigned i, missing_orders = 0, missing_hosts = 0, missing_copies = 0;

  checks[AFM_CHECK_FINAL]++;
  for (i = m.order_head; i < m.order_count; i++) {
    struct order *order = &m.orders[i];
    if (order->status != ORDER_WAITING)
      continue;
    if (!order_optional(order)) {
      report("order %u (template %u, trigger cycle %llu) was never sent", i, order->tmpl, order->trigger_cycle);
      missing_orders++;
    }
  }
  for (i = 0; i < m.order_count; i++)
    if (m.orders[i].status == ORDER_SEEN_KILLED && m.recs[m.orders[i].rec].verdict == VERDICT_PENDING)
      note(0, "order %u was killed while its trigger frame is still open", i);
  if (m.host_head < m.host_count && enabled()) {
    missing_hosts = m.host_count - m.host_head;
    report("%u host frames were never sent", missing_hosts);
  }
  if (m.copy_head < m.copy_count && !m.copy_backpressure) {
    missing_copies = m.copy_count - m.copy_head;
    report("%u RX copies were never received", missing_copies);
  }

  printf("afm summary: %u frames, %u orders fired (%u seen, %u not sent), %u host frames seen, "
         "%u copies seen, %u copies dropped, %u timing-dependent guesses, %d errors\n",
         m.rec_count, m.order_count, m.orders_seen, afm_orders_expected() - m.orders_seen, m.hosts_seen,
         m.copies_seen, m.copies_dropped, m.timing_guesses, m.errors);
  fflush(stdout);
  return m.errors;
}
