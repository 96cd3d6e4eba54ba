/* Alford-T2T reference model, DPI entry points */
#ifndef AF_MODEL_H
#define AF_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* reset and control */
void afm_reset(void);
void afm_set_verbose(int level);

/* Once per clock, before any other call for that cycle. Without it the model takes time from
   the RX blocks only, so busy commands, TD_SEQ writes and loss of signal are timed less well and
   orders that may have been dropped are never retired. */
void afm_cycle(unsigned long long cycle);

/* registers */
void afm_reg_write(unsigned addr, unsigned data, unsigned strb);
int afm_reg_read_check(unsigned addr, unsigned data, unsigned resp);

/* Optional. The write response of each accepted write: 0 if it is OKAY on a mapped address and
   SLVERR on an unmapped one. */
int afm_reg_write_check(unsigned addr, unsigned resp);

/* receive lanes */
void afm_rx_block(unsigned lane, unsigned long long payload, unsigned sync, unsigned long long cycle);
void afm_rx_gap(unsigned lane, unsigned cycles);

/* Optional. Each rx_slip pulse, called after afm_rx_block for that cycle. Once a lane has
   reported one, the model counts the four ignored blocks from the pulse instead of from the
   failing header, and flags a slip that the lock rule does not call for. */
void afm_rx_slip(unsigned lane);

/* Optional. Nonzero when every rx_slip pulse from now on will be reported, through and after any
   afm_reset. The model then times even the first slip of a lock search from its pulse, which the
   block may give some cycles after the failing header. */
void afm_slip_reports(unsigned on);

/* Optional. Nonzero while group writes race feed frames on purpose: a frame sent to a
   programmed group's address and port may then be a feed frame or not, whatever the group's
   ENABLE, and its counts, orders and channel sequence state become optional. Cleared by
   afm_reset. */
void afm_group_either(unsigned on);

/* host TX stream */
void afm_host_tx_byte(unsigned b);
int afm_host_tx_end(unsigned abort_flag);

/* frames decoded from TX lane 0 */
void afm_tx_byte(unsigned b);
int afm_tx_end(unsigned how, unsigned long long start_cycle);

/* Cycle of the completing block of the order matched by the last afm_tx_end, or ~0 when that
   call matched a host frame or nothing. */
unsigned long long afm_last_trigger_cycle(void);

/* 0 nothing matched, 1 good order, 2 killed order, 3 host frame, for the last afm_tx_end */
int afm_last_tx_kind(void);

/* RX copy stream */
void afm_copy_byte(unsigned b);
int afm_copy_end(unsigned failed);

/* Nonzero while the testbench holds m_axis_rx_tready low at times, so copies may be dropped
   for lack of room. Sticky until called again with zero. */
void afm_copy_backpressure(unsigned applied);

/* STATUS block lock, marker lock and ALIGNED as the model holds them */
unsigned afm_status(void);

/* Beats with two frame boundaries in 40GBASE-R, as the read-out pairs the blocks: a start in
   slot 0 closing a frame with the new frame's first byte at beat byte 8 or 12, and a frame that
   opens and ends in one beat */
enum { AFM_BEAT_CLOSE_SOF_8, AFM_BEAT_CLOSE_SOF_12, AFM_BEAT_SOF_EOF, AFM_BEAT_KINDS };
unsigned afm_beat_count(unsigned kind);

/* Comparisons made so far, for the testbench's summary. They accumulate across afm_reset. */
enum {
  AFM_CHECK_WRITE_RESP,      /* write responses */
  AFM_CHECK_STATUS_READS,    /* STATUS reads against the rules of one instant */
  AFM_CHECK_STATUS_EXACT,    /* STATUS lock fields against a value the model held through the window */
  AFM_CHECK_REG_READS,       /* other mapped reads against one value or either of two */
  AFM_CHECK_UNMAPPED_READS,  /* reads of unmapped addresses, zero with SLVERR */
  AFM_CHECK_LATENCY_REGS,    /* LAT_LAST, LAT_MIN and LAT_MAX exactly, LAT_COUNT within the orders in flight */
  AFM_CHECK_SEQ_REGS,        /* IP_ID and TD_SEQ within the orders in flight */
  AFM_CHECK_ORDERS_GOOD,     /* TX frames matched to a good order */
  AFM_CHECK_ORDERS_KILLED,   /* TX frames matched to a killed order */
  AFM_CHECK_HOST_FRAMES,     /* TX frames matched to a host frame */
  AFM_CHECK_VERDICTS,        /* sent orders against the verdict of their trigger frame */
  AFM_CHECK_CANCELS,         /* orders surely cancelled, at the check of CANCEL */
  AFM_CHECK_COUNTERS_EXACT,  /* counters against one value */
  AFM_CHECK_COUNTERS_RANGE,  /* counters against a range of timing-dependent outcomes */
  AFM_CHECK_COUNTERS_FREE,   /* counters the model cannot predict, not compared */
  AFM_CHECK_COPIES,          /* RX copy frames matched */
  AFM_CHECK_COPIES_PASSED,   /* RX copy flags compared, expected passed */
  AFM_CHECK_COPIES_FAILED,   /* RX copy flags compared, expected failed */
  AFM_CHECK_COPIES_DROPPED,  /* copies dropped under backpressure */
  AFM_CHECK_SLIPS,           /* rx_slip pulses against the lock rule */
  AFM_CHECK_FINAL,           /* afm_final calls, each checking for orders, host frames and copies never sent */
  AFM_CHECK_KINDS
};
unsigned afm_check_count(unsigned kind);

/* short name of a kind above, for the summary line */
const char *afm_check_name(unsigned kind);

/* counters and results */
unsigned afm_counter(unsigned index);
int afm_counter_check(unsigned index, unsigned value);
unsigned afm_orders_expected(void);
unsigned afm_orders_seen(void);
int afm_final(void);

#ifdef __cplusplus
}
#endif

#endif
