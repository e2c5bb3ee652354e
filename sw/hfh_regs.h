#ifndef HFH_REGS_H
#define HFH_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */

#define HFH_REG_ID              0x00000u
#define HFH_REG_VERSION         0x00004u
#define HFH_REG_CTRL            0x00008u
#define HFH_REG_STATUS          0x0000Cu
#define HFH_REG_IRQ_STATUS      0x00010u
#define HFH_REG_IRQ_ENABLE      0x00014u
#define HFH_REG_TIME_LO         0x00018u
#define HFH_REG_TIME_HI         0x0001Cu

#define HFH_ID_VALUE            0x48464831u /* "HFH1" */
#define HFH_VERSION_VALUE       0x00010000u

#define HFH_CTRL_ACCEPT         (1u << 0)

#define HFH_STATUS_INIT_DONE    (1u << 0)
#define HFH_STATUS_TABLE_BUSY   (1u << 1)
#define HFH_STATUS_STATS_CLEARING (1u << 2)

/* INTERRUPT CAUSES */

#define HFH_IRQ_EVENT           (1u << 0)
#define HFH_IRQ_TABLE_DONE      (1u << 1)
#define HFH_IRQ_INIT_DONE       (1u << 2)
#define HFH_IRQ_DROP            (1u << 3)

/* TABLE COMMANDS */

#define HFH_REG_TABLE_ADDR      0x00040u
#define HFH_REG_TABLE_DATA0     0x00044u
#define HFH_REG_TABLE_DATA1     0x00048u
#define HFH_REG_TABLE_DATA2     0x0004Cu
#define HFH_REG_TABLE_CMD       0x00050u
#define HFH_REG_TABLE_STATUS    0x00054u

#define HFH_TABLE_STATUS_BUSY   (1u << 0)
#define HFH_TABLE_STATUS_RESULT(status) (((status) >> 1) & 0x3u)

enum hfh_host_op {
    HFH_HOST_MATCH_INSERT  = 1,
    HFH_HOST_MATCH_DELETE  = 2,
    HFH_HOST_MATCH_READ    = 3,
    HFH_HOST_TYPE_WRITE    = 4,
    HFH_HOST_TYPE_READ     = 5,
    HFH_HOST_MAP_WRITE     = 6,
    HFH_HOST_MAP_READ      = 7,
    HFH_HOST_TICKER_INSERT = 8,
    HFH_HOST_TICKER_DELETE = 9,
    HFH_HOST_BOOK_READ     = 10
};

enum hfh_host_status {
    HFH_HOST_OK        = 0,
    HFH_HOST_FULL      = 1,
    HFH_HOST_NOT_FOUND = 2,
    HFH_HOST_ERROR     = 3
};

/* Match table: the IPv4 address has its first octet in bits 31:24 */
#define HFH_MATCH_DATA0(address, port) \
    ((((uint32_t)(address) & 0xFFFFu) << 16) | ((uint32_t)(port) & 0xFFFFu))
#define HFH_MATCH_DATA1(address, channel, line) \
    ((((uint32_t)(address) >> 16) & 0xFFFFu) | (((uint32_t)(channel) & 0x3Fu) << 16) | \
     (((uint32_t)(line) & 0x1u) << 22))
#define HFH_MATCH_PORT(data0)           ((data0) & 0xFFFFu)
#define HFH_MATCH_ADDRESS(data0, data1) \
    ((((uint32_t)(data1) & 0xFFFFu) << 16) | (((uint32_t)(data0) >> 16) & 0xFFFFu))
#define HFH_MATCH_CHANNEL(data1)        (((data1) >> 16) & 0x3Fu)
#define HFH_MATCH_LINE(data1)           (((data1) >> 22) & 0x1u)
#define HFH_MATCH_FOUND                 (1u << 23) /* in DATA1 of a read */
#define HFH_MATCH_SLOT(data0)           ((data0) & 0x1FFu)

/* Type table */
#define HFH_TYPE_ADDR(tmpl, code) \
    ((((uint32_t)(tmpl) & 0x7u) << 8) | ((uint32_t)(code) & 0xFFu))

enum hfh_action {
    HFH_ACT_IGNORE = 0,
    HFH_ACT_QUOTE2 = 1,
    HFH_ACT_QUOTE1 = 2,
    HFH_ACT_CLEAR  = 3,
    HFH_ACT_HALT   = 4
};

/* Direct map */
#define HFH_MAP_ADDR(venue, locate) \
    ((((uint32_t)(venue) & 0x7u) << 13) | ((uint32_t)(locate) & 0x1FFFu))
#define HFH_MAP_VALID           (1u << 13)
#define HFH_MAP_DATA0(instrument) (HFH_MAP_VALID | ((uint32_t)(instrument) & 0x1FFFu))

/* Ticker table: DATA1 ticker[63:32], DATA0 ticker[31:0], DATA2 instrument; ADDR unused */

/* Book read window: HOST_BOOK_READ loads book_read_rsp_t, read as 32-bit words from bit 0 */
#define HFH_BOOK_ADDR(instrument, venue) \
    (((uint32_t)(instrument) & 0x1FFFu) | (((uint32_t)(venue) & 0x7u) << 13))

#define HFH_BOOK_WINDOW_BASE    0x00100u
#define HFH_BOOK_WINDOW_WORDS   16u
#define HFH_BOOK_WINDOW_REG(word) (HFH_BOOK_WINDOW_BASE + 4u * (uint32_t)(word))

#define HFH_BOOK_BID_PRICE_LSB      398u
#define HFH_BOOK_BID_SIZE_LSB       374u
#define HFH_BOOK_BID_STALE_LSB      373u
#define HFH_BOOK_BID_TAG_LSB        372u
#define HFH_BOOK_BID_REPLAYED_LSB   371u
#define HFH_BOOK_ASK_PRICE_LSB      335u
#define HFH_BOOK_ASK_SIZE_LSB       311u
#define HFH_BOOK_ASK_STALE_LSB      310u
#define HFH_BOOK_ASK_TAG_LSB        309u
#define HFH_BOOK_ASK_REPLAYED_LSB   308u
#define HFH_BOOK_HALTED_LSB         307u
#define HFH_BOOK_ENTRY_CHANNEL_LSB  301u
#define HFH_BOOK_LIVE_BID_LSB       300u
#define HFH_BOOK_LIVE_ASK_LSB       299u
#define HFH_BOOK_CONS_BID_VALID_LSB 298u
#define HFH_BOOK_CONS_ASK_VALID_LSB 297u
#define HFH_BOOK_CONS_BID_PRICE_LSB 261u
#define HFH_BOOK_CONS_ASK_PRICE_LSB 225u
#define HFH_BOOK_CONS_BID_SIZE_LSB  193u
#define HFH_BOOK_CONS_ASK_SIZE_LSB  161u
#define HFH_BOOK_CONS_BID_VENUES_LSB 153u
#define HFH_BOOK_CONS_ASK_VENUES_LSB 145u
#define HFH_BOOK_CONS_STALE_VENUES_LSB 137u
#define HFH_BOOK_CONS_LOCKED_LSB    136u
#define HFH_BOOK_CONS_CROSSED_LSB   135u
#define HFH_BOOK_TRIGGER_CHANNEL_LSB 129u
#define HFH_BOOK_TRIGGER_SEQ_LSB    65u
#define HFH_BOOK_TRIGGER_STAMP_LSB  1u
#define HFH_BOOK_DIRTY_LSB          0u

#define HFH_PRICE_W             36u
#define HFH_SIZE_W              24u
#define HFH_SUM_W               32u
#define HFH_CHANNEL_W           6u

/* Bits [lsb + width - 1 : lsb] of a window read into words[HFH_BOOK_WINDOW_WORDS] */
static inline uint64_t hfh_book_field(const uint32_t words[HFH_BOOK_WINDOW_WORDS], unsigned lsb,
                                      unsigned width)
{
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; bit++) {
        unsigned position = lsb + bit;
        value |= (uint64_t)((words[position / 32u] >> (position % 32u)) & 1u) << bit;
    }
    return value;
}

/* CHANNEL REGISTERS */

#define HFH_CHAN_BASE           0x01000u
#define HFH_CHAN_STRIDE         32u
#define HFH_CHAN_CFG            0x00u
#define HFH_CHAN_WINDOW         0x04u
#define HFH_CHAN_RECOVERY       0x08u
#define HFH_CHAN_NEXT_LO        0x10u
#define HFH_CHAN_NEXT_HI        0x14u
#define HFH_CHAN_STATE          0x18u
#define HFH_CHAN_REG(channel, offset) \
    (HFH_CHAN_BASE + HFH_CHAN_STRIDE * (uint32_t)(channel) + (offset))

#define HFH_CHAN_CFG_ENABLE         (1u << 0)
#define HFH_CHAN_CFG_ARB_MODE_SHIFT 1
#define HFH_CHAN_CFG_ARB_MODE_MASK  (0x3u << 1)
#define HFH_CHAN_CFG_TEMPLATE_SHIFT 4
#define HFH_CHAN_CFG_TEMPLATE_MASK  (0x7u << 4)
#define HFH_CHAN_CFG_VENUE_SHIFT    8
#define HFH_CHAN_CFG_VENUE_MASK     (0x7u << 8)
#define HFH_CHAN_CFG_KEY_TICKER     (1u << 12)
#define HFH_CHAN_CFG_REPLAY_ON      (1u << 13)
#define HFH_CHAN_CFG_EVERY_CHANGE   (1u << 14)

enum hfh_arb_mode {
    HFH_ARB_FIRST  = 0,
    HFH_ARB_A_ONLY = 1,
    HFH_ARB_B_ONLY = 2,
    HFH_ARB_NONE   = 3
};

#define HFH_CHAN_WINDOW_VALUE(wait_window, ahead_cap) \
    (((uint32_t)(wait_window) & 0xFFFFu) | (((uint32_t)(ahead_cap) & 0xFFFFu) << 16))
#define HFH_AHEAD_PAGES_MAX     56u

#define HFH_CHAN_STATE_EPOCH        (1u << 0)
#define HFH_CHAN_STATE_MERGE_STALE  (1u << 1)
#define HFH_CHAN_STATE_SWEEPING     (1u << 2)
#define HFH_CHAN_STATE_FRESH        (1u << 3)
#define HFH_CHAN_STATE_STARTED      (1u << 4)
#define HFH_CHAN_STATE_HOLE         (1u << 5)
#define HFH_CHAN_STATE_RECORD_OPEN  (1u << 6)
#define HFH_CHAN_STATE_TOKEN_WAIT   (1u << 7)
#define HFH_CHAN_STATE_AHEAD_PAGES(state)  (((state) >> 8) & 0xFFu)
#define HFH_CHAN_STATE_BUFFER_PAGES(state) (((state) >> 16) & 0xFFu)

/* TEMPLATE REGISTERS */

#define HFH_TMPL_BASE           0x02000u
#define HFH_TMPL_STRIDE         64u
#define HFH_TMPL_WORDS          6u
#define HFH_TMPL_BITS           172u
#define HFH_TMPL_REG(tmpl, word) \
    (HFH_TMPL_BASE + HFH_TMPL_STRIDE * (uint32_t)(tmpl) + 4u * (uint32_t)(word))

/* Field positions in the 172-bit template; an offset/bytes pair is 12 bits, offset on top */
#define HFH_TMPL_LITTLE_ENDIAN_LSB  171u
#define HFH_TMPL_HEADER_BYTES_LSB   163u
#define HFH_TMPL_SEQ_LSB            151u
#define HFH_TMPL_COUNT_LSB          139u
#define HFH_TMPL_SESSION_LSB        127u
#define HFH_TMPL_MSG_LEN_LSB        115u
#define HFH_TMPL_MSG_LEN_ADJUST_LSB 107u
#define HFH_TMPL_MSG_TYPE_LSB       95u
#define HFH_TMPL_KEY_LSB            83u
#define HFH_TMPL_SIDE_LSB           71u
#define HFH_TMPL_SIDE_BID_CODE_LSB  63u
#define HFH_TMPL_BID_PRICE_LSB      51u
#define HFH_TMPL_BID_SIZE_LSB       39u
#define HFH_TMPL_ASK_PRICE_LSB      27u
#define HFH_TMPL_ASK_SIZE_LSB       15u
#define HFH_TMPL_HALT_LSB           3u
#define HFH_TMPL_PRICE_SCALE_LSB    0u

#define HFH_TMPL_FIELD_WIDTH    12u
#define HFH_TMPL_FIELD(offset, bytes) \
    ((((uint32_t)(offset) & 0xFFu) << 4) | ((uint32_t)(bytes) & 0xFu))

/* Writes value into bits [lsb + width - 1 : lsb] of the template words */
static inline void hfh_tmpl_set(uint32_t words[HFH_TMPL_WORDS], unsigned lsb, unsigned width,
                                uint32_t value)
{
    for (unsigned bit = 0; bit < width; bit++) {
        unsigned position = lsb + bit;
        uint32_t mask = 1u << (position % 32u);
        if ((value >> bit) & 1u)
            words[position / 32u] |= mask;
        else
            words[position / 32u] &= ~mask;
    }
}

/* STATISTICS */

#define HFH_STAT_BASE           0x10000u
#define HFH_STAT_LO(id)         (HFH_STAT_BASE + 8u * (uint32_t)(id))
#define HFH_STAT_HI(id)         (HFH_STAT_LO(id) + 4u)

#define HFH_GLOBAL_STAT_BASE    0u
#define HFH_PORT_STAT_BASE      64u
#define HFH_CHAN_STAT_BASE      128u
#define HFH_STAT_COUNTERS       (HFH_CHAN_STAT_BASE + 16u * 64u)
#define HFH_STAT_PORT(port, index) (HFH_PORT_STAT_BASE + 16u * (uint32_t)(port) + (index))
#define HFH_STAT_CHAN(channel, index) (HFH_CHAN_STAT_BASE + 16u * (uint32_t)(channel) + (index))

#define HFH_STAT_INIT_DROP      0u
#define HFH_STAT_MATCH_FULL     1u
#define HFH_STAT_RECORDS        2u
#define HFH_STAT_EVENTS         3u
#define HFH_STAT_CONFLATED      4u
#define HFH_STAT_REPLAY_NO_CHAN 5u

#define HFH_STAT_PORT_FRAMES      0u
#define HFH_STAT_PORT_FCS         1u
#define HFH_STAT_PORT_OVERFLOW    2u
#define HFH_STAT_PORT_RESET_ABORT 3u
#define HFH_STAT_PORT_HDR_DROP    4u
#define HFH_STAT_PORT_MISS        5u
#define HFH_STAT_PORT_DISABLED    6u

#define HFH_STAT_CHAN_PACKETS      0u
#define HFH_STAT_CHAN_DUPLICATE    1u
#define HFH_STAT_CHAN_TRIMMED      2u
#define HFH_STAT_CHAN_CAP          3u
#define HFH_STAT_CHAN_BUFFER_FULL  4u
#define HFH_STAT_CHAN_MALFORMED    5u
#define HFH_STAT_CHAN_SKIPPED      6u
#define HFH_STAT_CHAN_REPLAY_DROP  7u
#define HFH_STAT_CHAN_REPLAY_STALE 8u
#define HFH_STAT_CHAN_GAPS         9u
#define HFH_STAT_CHAN_MESSAGES     10u
#define HFH_STAT_CHAN_DISABLED     11u
#define HFH_STAT_CHAN_ABORTS       12u
#define HFH_STAT_CHAN_SESSIONS     13u

/* STREAM BEATS */

/* A 320-bit beat as five little-endian 64-bit words, tdata[63:0] first */
#define HFH_BEAT_WORDS          5u

static inline uint64_t hfh_beat_field(const uint64_t beat[HFH_BEAT_WORDS], unsigned lsb,
                                      unsigned width)
{
    unsigned word = lsb / 64u;
    unsigned shift = lsb % 64u;
    uint64_t value = beat[word] >> shift;
    if (shift + width > 64u)
        value |= beat[word + 1u] << (64u - shift);
    return (width == 64u) ? value : (value & ((UINT64_C(1) << width) - 1u));
}

/* Record fields: LSB and width */
#define HFH_REC_STAMP_LSB        256u
#define HFH_REC_STAMP_W          64u
#define HFH_REC_SEQ_LSB          192u
#define HFH_REC_SEQ_W            64u
#define HFH_REC_BID_PRICE_LSB    156u
#define HFH_REC_BID_PRICE_W      36u
#define HFH_REC_ASK_PRICE_LSB    120u
#define HFH_REC_ASK_PRICE_W      36u
#define HFH_REC_BID_SIZE_LSB     88u
#define HFH_REC_BID_SIZE_W       32u
#define HFH_REC_ASK_SIZE_LSB     56u
#define HFH_REC_ASK_SIZE_W       32u
#define HFH_REC_BID_VENUES_LSB   48u
#define HFH_REC_ASK_VENUES_LSB   40u
#define HFH_REC_STALE_VENUES_LSB 32u
#define HFH_REC_VENUES_W         8u
#define HFH_REC_INSTRUMENT_LSB   16u
#define HFH_REC_INSTRUMENT_W     16u
#define HFH_REC_CHANNEL_LSB      8u
#define HFH_REC_CHANNEL_W        8u
#define HFH_REC_BID_VALID_LSB    5u
#define HFH_REC_ASK_VALID_LSB    4u
#define HFH_REC_LOCKED_LSB       3u
#define HFH_REC_CROSSED_LSB      2u
#define HFH_REC_REASON_LSB       0u
#define HFH_REC_REASON_W         2u

enum hfh_reason {
    HFH_REASON_UPDATE    = 0,
    HFH_REASON_REPLAY    = 1,
    HFH_REASON_SWEEP     = 2,
    HFH_REASON_CONFLATED = 3
};

/* Event fields: LSB and width */
#define HFH_EVT_STAMP_LSB        256u
#define HFH_EVT_STAMP_W          64u
#define HFH_EVT_SESSION_LSB      192u
#define HFH_EVT_SESSION_W        64u
#define HFH_EVT_HI_LSB           128u
#define HFH_EVT_HI_W             64u
#define HFH_EVT_LO_LSB           64u
#define HFH_EVT_LO_W             64u
#define HFH_EVT_CAUSE_LSB        21u
#define HFH_EVT_CAUSE_W          3u
#define HFH_EVT_OUTCOME_LSB      19u
#define HFH_EVT_OUTCOME_W        2u
#define HFH_EVT_LATE_LSB         18u
#define HFH_EVT_AT_CAP_LSB       17u
#define HFH_EVT_EPOCH_LSB        16u
#define HFH_EVT_CHANNEL_LSB      8u
#define HFH_EVT_CHANNEL_W        8u
#define HFH_EVT_KIND_LSB         0u
#define HFH_EVT_KIND_W           4u

enum hfh_event_kind {
    HFH_EVENT_DECLARED   = 1,
    HFH_EVENT_REQUEST    = 2,
    HFH_EVENT_RECOVERED  = 3,
    HFH_EVENT_ABANDONED  = 4,
    HFH_EVENT_LATE_ABORT = 5,
    HFH_EVENT_SESSION    = 6,
    HFH_EVENT_SESSION_END = 7   /* second beat of HFH_EVENT_SESSION */
};

enum hfh_outcome {
    HFH_OUTCOME_FLIP  = 0,
    HFH_OUTCOME_MERGE = 1,
    HFH_OUTCOME_REUSE = 2
};

enum hfh_abandon_cause {
    HFH_CAUSE_REPLAY_OFF    = 0,
    HFH_CAUSE_TIMEOUT       = 1,
    HFH_CAUSE_MERGED        = 2,
    HFH_CAUSE_NEW_EPOCH     = 3,
    HFH_CAUSE_SESSION_RESET = 4,
    HFH_CAUSE_OLD_SESSION   = 5,
    HFH_CAUSE_NO_RECORD     = 6
};

#endif
