/* Alford-T2T register map */
#ifndef AF_T2T_REGS_H
#define AF_T2T_REGS_H

#define AF_ID                   0x0000u
#define AF_VERSION              0x0004u
#define AF_CTRL                 0x0008u
#define AF_CMD                  0x000Cu
#define AF_STATUS               0x0010u
#define AF_FLAGS                0x0014u
#define AF_MARGIN_10G           0x0018u
#define AF_MARGIN_25G           0x001Cu
#define AF_MARGIN_40G           0x0020u
#define AF_MAX_FRAME            0x0024u
#define AF_HOST_TX_CAP          0x0028u
#define AF_IP_ID                0x002Cu
#define AF_AM_INTERVAL          0x0030u
#define AF_AM_BIP_POS           0x0034u
#define AF_AM_MARKER(l)         (0x0040u + 4u * (l))

#define AF_ID_VALUE             0x41463254u

/* VERSION: major and minor release number */
#define AF_VERSION_MAJOR_SHIFT  16
#define AF_VERSION_MAJOR_MASK   (0xFFFFu << 16)
#define AF_VERSION_MINOR_SHIFT  0
#define AF_VERSION_MINOR_MASK   (0xFFFFu << 0)
#define AF_VERSION_MAJOR        1u
#define AF_VERSION_MINOR        0u
#define AF_VERSION_VALUE \
  ((AF_VERSION_MAJOR << AF_VERSION_MAJOR_SHIFT) | (AF_VERSION_MINOR << AF_VERSION_MINOR_SHIFT))

/* CTRL */
#define AF_CTRL_ENABLE          (1u << 0)
#define AF_CTRL_MODE_SHIFT      1
#define AF_CTRL_MODE_MASK       (3u << 1)
#define AF_CTRL_HOST_TX_EN      (1u << 3)
#define AF_MODE_10G             0u
#define AF_MODE_25G             1u
#define AF_MODE_40G             2u

/* CMD */
#define AF_CMD_CNT_CLEAR        (1u << 0)

/* STATUS */
#define AF_STATUS_BLOCK_LOCK_SHIFT 0
#define AF_STATUS_BLOCK_LOCK_MASK  (0xFu << 0)
#define AF_STATUS_AM_LOCK_SHIFT    4
#define AF_STATUS_AM_LOCK_MASK     (0xFu << 4)
#define AF_STATUS_ALIGNED       (1u << 8)
#define AF_STATUS_LINK_UP       (1u << 9)
#define AF_STATUS_TT_BUSY       (1u << 16)
#define AF_STATUS_TR_BUSY       (1u << 17)
#define AF_STATUS_HOST_TX_SYNC  (1u << 18)
#define AF_STATUS_QUEUE_SHIFT   20
#define AF_STATUS_QUEUE_MASK    (0xFu << 20)

/* FLAGS, write one to clear */
#define AF_FLAGS_MODE_IGNORED       (1u << 0)
#define AF_FLAGS_MSG_TMPL_REFUSED   (1u << 1)
#define AF_FLAGS_TMPL_DESC_REFUSED  (1u << 2)
#define AF_FLAGS_TMPL_RAM_REFUSED   (1u << 3)
#define AF_FLAGS_TT_CMD_REFUSED     (1u << 4)
#define AF_FLAGS_TR_CMD_REFUSED     (1u << 5)

/* field widths of the general registers */
#define AF_NUM_LANES            4
#define AF_LENGTH_MASK          0xFFFu
#define AF_IP_ID_MASK           0xFFFFu
#define AF_AM_INTERVAL_MASK     0xFFFFu
#define AF_AM_BIP_POS_MASK      0x7u
#define AF_AM_MARKER_MASK       0xFFFFFFu

/* reset values and limits */
#define AF_MARGIN_10G_RESET     32u
#define AF_MARGIN_25G_RESET     64u
#define AF_MARGIN_40G_RESET     128u
#define AF_MAX_FRAME_RESET      1522u
#define AF_HOST_TX_CAP_RESET    1514u
#define AF_LENGTH_LIMIT         2048u
#define AF_MAX_FRAME_MIN        64u
#define AF_AM_INTERVAL_RESET    16383u
#define AF_AM_BIP_POS_RESET     3u
#define AF_AM_MARKER0_RESET     0x477690u
#define AF_AM_MARKER1_RESET     0xE6C4F0u
#define AF_AM_MARKER2_RESET     0x9B65C5u
#define AF_AM_MARKER3_RESET     0x3D79A2u

/* message templates, m = 0..7 */
#define AF_NUM_MSG_TMPL         8
#define AF_MT_TYPE(m)           (0x0100u + 8u * (m))
#define AF_MT_OFFSETS(m)        (0x0104u + 8u * (m))
#define AF_MT_TYPE_MASK         0xFFu
#define AF_MT_TYPE_ENABLE       (1u << 31)
#define AF_MT_INSTR_SHIFT       0
#define AF_MT_PRICE_SHIFT       8
#define AF_MT_QTY_SHIFT         16
#define AF_MT_OFFSET_MIN        3u

/* multicast groups, g = 0..63 */
#define AF_NUM_GROUPS           64
#define AF_GROUP_ADDR(g)        (0x0400u + 8u * (g))
#define AF_GROUP_PORT(g)        (0x0404u + 8u * (g))
#define AF_GROUP_PORT_MASK      0xFFFFu
#define AF_GROUP_PORT_ENABLE    (1u << 31)

/* order template descriptors, t = 0..15 */
#define AF_NUM_TMPL             16
#define AF_TD_CTRL(t)           (0x0800u + 32u * (t))
#define AF_TD_HDR(t)            (0x0804u + 32u * (t))
#define AF_TD_PATCH(t)          (0x0808u + 32u * (t))
#define AF_TD_OFFSETS(t)        (0x080Cu + 32u * (t))
#define AF_TD_SEQ(t)            (0x0810u + 32u * (t))
#define AF_TD_STATUS(t)         (0x0814u + 32u * (t))
#define AF_TD_CTRL_ENABLE       (1u << 0)
#define AF_TD_CTRL_LENGTH_SHIFT 16
#define AF_TD_CTRL_LENGTH_MASK  (0x1FFu << 16)
#define AF_TD_LENGTH_RESET      60u
#define AF_TD_LENGTH_MIN        60u
#define AF_TD_LENGTH_MAX        256u
#define AF_TD_HDR_IP_SHIFT      0
#define AF_TD_HDR_UDP_SHIFT     8
#define AF_TD_PATCH_PRICE       (1u << 0)
#define AF_TD_PATCH_QTY         (1u << 1)
#define AF_TD_PATCH_INSTR       (1u << 2)
#define AF_TD_PATCH_IPID        (1u << 3)
#define AF_TD_PATCH_SEQ         (1u << 4)
#define AF_TD_OFF_PRICE_SHIFT   0
#define AF_TD_OFF_QTY_SHIFT     8
#define AF_TD_OFF_INSTR_SHIFT   16
#define AF_TD_OFF_SEQ_SHIFT     24
#define AF_TD_STATUS_IN_USE_MASK 0xFu

/* template RAM staging */
#define AF_TR_DATA(w)           (0x0E00u + 4u * (w))
#define AF_TR_CMD               0x0E10u
#define AF_TR_CMD_LINE_SHIFT    0
#define AF_TR_CMD_LINE_MASK     (0xFu << 0)
#define AF_TR_CMD_TMPL_SHIFT    4
#define AF_TR_CMD_TMPL_MASK     (0xFu << 4)
#define AF_TR_CMD_WRITE         (1u << 8)
#define AF_TMPL_BYTES           256
#define AF_TMPL_LINE_BYTES      16
#define AF_TR_BUSY_CYCLES       64

/* trigger table */
#define AF_TT_DATA(w)           (0x1000u + 4u * (w))
#define AF_TT_CMD               0x1010u
#define AF_TT_RDATA(w)          (0x1020u + 4u * (w))
#define AF_TT_RARM              0x1030u
#define AF_TT_RARM_ARM          (1u << 0)
#define AF_TT_DATA3_QTY_SHIFT   0
#define AF_TT_DATA3_QTY_MASK    0x00FFFFFFu
#define AF_TT_DATA3_TMPL_SHIFT  24
#define AF_TT_DATA3_TMPL_MASK   (0xFu << 24)
#define AF_TT_DATA3_SENSE       (1u << 28)
#define AF_TT_DATA3_VALID       (1u << 31)
#define AF_TT_CMD_SET_SHIFT     0
#define AF_TT_CMD_SET_MASK      (0x3FFu << 0)
#define AF_TT_CMD_WAY_SHIFT     12
#define AF_TT_CMD_WAY_MASK      (3u << 12)
#define AF_TT_CMD_OP_SHIFT      16
#define AF_TT_CMD_OP_MASK       (7u << 16)
#define AF_TT_OP_WRITE_ARM      1u
#define AF_TT_OP_WRITE_KEEP     2u
#define AF_TT_OP_WRITE_DISARM   3u
#define AF_TT_OP_ARM            4u
#define AF_TT_OP_DISARM         5u
#define AF_TT_OP_READ           6u
#define AF_TABLE_SETS           1024
#define AF_TABLE_WAYS           4
#define AF_TT_BUSY_CYCLES       256
#define AF_TT_SET(id) \
  ((((id) & 0x3FFu) ^ (((id) >> 10) & 0x3FFu) ^ (((id) >> 20) & 0x3FFu) ^ (((id) >> 30) & 0x3u)))

/* counters */
#define AF_COUNTER(i)           (0x2000u + 4u * (i))
#define AF_CNT_RX_FRAMES        0
#define AF_CNT_RX_PASS          1
#define AF_CNT_RX_FAIL          2
#define AF_CNT_SYNC_HDR         3
#define AF_CNT_BLOCK_TYPE       4
#define AF_CNT_SEQUENCE         5
#define AF_CNT_FRAME_PCS        6
#define AF_CNT_FCS              7
#define AF_CNT_IP_HEADER        8
#define AF_CNT_LENGTH           9
#define AF_CNT_RUNT             10
#define AF_CNT_GIANT            11
#define AF_CNT_UDP_LENGTH       12
#define AF_CNT_LOCK_LOSS(l)     (13 + (l))
#define AF_CNT_RX_TIMEOUT       17
#define AF_CNT_AM_LOCK_LOSS     18
#define AF_CNT_ALIGN_LOSS       19
#define AF_CNT_BIP(l)           (20 + (l))
#define AF_CNT_FEED_HEADER      24
#define AF_CNT_FEED_SHORT       25
#define AF_CNT_FEED_TRUNC       26
#define AF_CNT_FEED_OVERRUN     27
#define AF_CNT_SEQ_GAP          28
#define AF_CNT_SEQ_DUP          29
#define AF_CNT_MSG_MATCH        30
#define AF_CNT_TRIG_BAD         31
#define AF_CNT_FIRE             32
#define AF_CNT_KILL             33
#define AF_CNT_CANCEL           34
#define AF_CNT_QUEUE_FULL       35
#define AF_CNT_ORDER_GOOD       36
#define AF_CNT_HOST_TX          37
#define AF_CNT_HOST_OVER_CAP    38
#define AF_CNT_HOST_ABORT       39
#define AF_CNT_COPY_FRAMES      40
#define AF_CNT_COPY_DROP        41
#define AF_CNT_FEED_FRAMES      42
#define AF_CNT_LOOKUPS          43
#define AF_NUM_COUNTERS         44
#define AF_COUNTER_SPAN         48

/* latency capture */
#define AF_LAT_LAST             0x2100u
#define AF_LAT_MIN              0x2104u
#define AF_LAT_MAX              0x2108u
#define AF_LAT_COUNT            0x210Cu
#define AF_LAT_MIN_RESET        0xFFFFFFFFu

/* sequence state, c = 0..63 */
#define AF_NUM_CHANNELS         64
#define AF_SEQ_EXPECTED(c)      (0x3000u + 4u * (c))
#define AF_SEQ_VALID(w)         (0x3100u + 4u * (w))

#endif
