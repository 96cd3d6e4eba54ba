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

/* Checks made so far, for the testbench's summary: write responses, STATUS reads, and STATUS
   lock fields compared with a value the model held through the read's window */
enum { AFM_CHECK_WRITE_RESP, AFM_CHECK_STATUS_READS, AFM_CHECK_STATUS_EXACT, AFM_CHECK_KINDS };
unsigned afm_check_count(unsigned kind);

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
