/* Testbench helpers over DPI: register addresses, CRC-32 and the pcap writer */
#include <stdio.h>
#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "af_t2t_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* register selectors, kept in step with the list in af_tb_pkg.sv */
enum {
  TB_REG_ID,
  TB_REG_VERSION,
  TB_REG_CTRL,
  TB_REG_CMD,
  TB_REG_STATUS,
  TB_REG_FLAGS,
  TB_REG_MARGIN_10G,
  TB_REG_MARGIN_25G,
  TB_REG_MARGIN_40G,
  TB_REG_MAX_FRAME,
  TB_REG_HOST_TX_CAP,
  TB_REG_IP_ID,
  TB_REG_MT_TYPE,
  TB_REG_MT_OFFSETS,
  TB_REG_GROUP_ADDR,
  TB_REG_GROUP_PORT,
  TB_REG_TD_CTRL,
  TB_REG_TD_HDR,
  TB_REG_TD_PATCH,
  TB_REG_TD_OFFSETS,
  TB_REG_TD_SEQ,
  TB_REG_TD_STATUS,
  TB_REG_TR_DATA,
  TB_REG_TR_CMD,
  TB_REG_TT_DATA,
  TB_REG_TT_CMD,
  TB_REG_TT_RDATA,
  TB_REG_TT_RARM,
  TB_REG_COUNTER,
  TB_REG_LAT_LAST,
  TB_REG_LAT_MIN,
  TB_REG_LAT_MAX,
  TB_REG_LAT_COUNT,
  TB_REG_SEQ_EXPECTED,
  TB_REG_SEQ_VALID,
  TB_REG_AM_MARKER,
  TB_REG_AM_INTERVAL,
  TB_REG_AM_BIP_POS
};

unsigned tb_reg_addr(unsigned which, unsigned index)
{
  switch (which) {
  case TB_REG_ID: return AF_ID;
  case TB_REG_VERSION: return AF_VERSION;
  case TB_REG_CTRL: return AF_CTRL;
  case TB_REG_CMD: return AF_CMD;
  case TB_REG_STATUS: return AF_STATUS;
  case TB_REG_FLAGS: return AF_FLAGS;
  case TB_REG_MARGIN_10G: return AF_MARGIN_10G;
  case TB_REG_MARGIN_25G: return AF_MARGIN_25G;
  case TB_REG_MARGIN_40G: return AF_MARGIN_40G;
  case TB_REG_MAX_FRAME: return AF_MAX_FRAME;
  case TB_REG_HOST_TX_CAP: return AF_HOST_TX_CAP;
  case TB_REG_IP_ID: return AF_IP_ID;
  case TB_REG_MT_TYPE: return AF_MT_TYPE(index);
  case TB_REG_MT_OFFSETS: return AF_MT_OFFSETS(index);
  case TB_REG_GROUP_ADDR: return AF_GROUP_ADDR(index);
  case TB_REG_GROUP_PORT: return AF_GROUP_PORT(index);
  case TB_REG_TD_CTRL: return AF_TD_CTRL(index);
  case TB_REG_TD_HDR: return AF_TD_HDR(index);
  case TB_REG_TD_PATCH: return AF_TD_PATCH(index);
  case TB_REG_TD_OFFSETS: return AF_TD_OFFSETS(index);
  case TB_REG_TD_SEQ: return AF_TD_SEQ(index);
  case TB_REG_TD_STATUS: return AF_TD_STATUS(index);
  case TB_REG_TR_DATA: return AF_TR_DATA(index);
  case TB_REG_TR_CMD: return AF_TR_CMD;
  case TB_REG_TT_DATA: return AF_TT_DATA(index);
  case TB_REG_TT_CMD: return AF_TT_CMD;
  case TB_REG_TT_RDATA: return AF_TT_RDATA(index);
  case TB_REG_TT_RARM: return AF_TT_RARM;
  case TB_REG_COUNTER: return AF_COUNTER(index);
  case TB_REG_LAT_LAST: return AF_LAT_LAST;
  case TB_REG_LAT_MIN: return AF_LAT_MIN;
  case TB_REG_LAT_MAX: return AF_LAT_MAX;
  case TB_REG_LAT_COUNT: return AF_LAT_COUNT;
  case TB_REG_SEQ_EXPECTED: return AF_SEQ_EXPECTED(index);
  case TB_REG_SEQ_VALID: return AF_SEQ_VALID(index);
  case TB_REG_AM_MARKER: return AF_AM_MARKER(index);
  case TB_REG_AM_INTERVAL: return AF_AM_INTERVAL;
  case TB_REG_AM_BIP_POS: return AF_AM_BIP_POS;
  default: return 0xFFFFFFFFu;
  }
}

/* constants that the testbench takes from the header rather than retyping */
unsigned tb_reg_const(unsigned which)
{
  switch (which) {
  case 0: return AF_ID_VALUE;
  case 1: return AF_VERSION_VALUE;
  case 2: return AF_NUM_COUNTERS;
  case 3: return AF_MARGIN_10G_RESET;
  case 4: return AF_MARGIN_25G_RESET;
  case 5: return AF_MAX_FRAME_RESET;
  case 6: return AF_HOST_TX_CAP_RESET;
  case 8: return AF_CNT_KILL;
  case 9: return AF_CNT_ORDER_GOOD;
  case 10: return AF_CNT_BIP(0);
  case 11: return AF_MARGIN_40G_RESET;
  case 12: return AF_AM_INTERVAL_RESET;
  case 13: return AF_CNT_CANCEL;
  case 14: return AF_CNT_TRIG_BAD;
  case 15: return AF_CNT_QUEUE_FULL;
  default: return 0xFFFFFFFFu;
  }
}

unsigned tb_tt_set(unsigned id)
{
  return AF_TT_SET(id);
}

/* CRC-32 as IEEE 802.3 sends it, continued one byte at a time from zero */
unsigned tb_crc32_byte(unsigned crc, unsigned byte)
{
  unsigned char value = (unsigned char)byte;
  return (unsigned)crc32((uLong)crc, &value, 1);
}

/* pcap capture of good TX frames, Ethernet link type, FCS stripped */
static FILE *pcap_file;
static unsigned char pcap_frame[4096];
static unsigned pcap_length;

static void put32(unsigned char *p, uint32_t v)
{
  memcpy(p, &v, 4);
}

int tb_pcap_open(const char *path)
{
  unsigned char header[24];

  pcap_file = fopen(path, "wb");
  if (!pcap_file)
    return 1;
  put32(header, 0xA1B2C3D4u);
  header[4] = 2;
  header[5] = 0;
  header[6] = 4;
  header[7] = 0;
  put32(header + 8, 0);
  put32(header + 12, 0);
  put32(header + 16, 65535);
  put32(header + 20, 1);
  fwrite(header, 1, sizeof header, pcap_file);
  pcap_length = 0;
  return 0;
}

void tb_pcap_byte(unsigned byte)
{
  if (pcap_length < sizeof pcap_frame)
    pcap_frame[pcap_length++] = (unsigned char)byte;
}

/* time stamp in nanoseconds from the cycle count at 2.5 ns */
void tb_pcap_end(unsigned long long cycle)
{
  unsigned char record[16];
  unsigned long long ns = cycle * 5 / 2;

  if (!pcap_file)
    return;
  put32(record, (uint32_t)(ns / 1000000000ull));
  put32(record + 4, (uint32_t)((ns % 1000000000ull) / 1000ull));
  put32(record + 8, pcap_length);
  put32(record + 12, pcap_length);
  fwrite(record, 1, sizeof record, pcap_file);
  fwrite(pcap_frame, 1, pcap_length, pcap_file);
  fflush(pcap_file);
  pcap_length = 0;
}

void tb_pcap_drop(void)
{
  pcap_length = 0;
}

void tb_pcap_close(void)
{
  if (pcap_file)
    fclose(pcap_file);
  pcap_file = NULL;
}

#ifdef __cplusplus
}
#endif
