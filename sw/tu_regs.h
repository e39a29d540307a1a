#ifndef TU_REGS_H
#define TU_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define TU_REG_ID           0x000u
#define TU_REG_SIZE0        0x004u
#define TU_REG_SIZE1        0x008u
#define TU_REG_CONTROL      0x010u
#define TU_REG_OVERHEAD     0x014u
#define TU_REG_STATUS       0x018u
#define TU_REG_ERROR        0x01Cu
#define TU_REG_TICK         0x020u
#define TU_REG_TABLE_INDEX  0x040u
#define TU_REG_TABLE_CMD    0x044u
#define TU_REG_TABLE_STATUS 0x048u
#define TU_REG_TABLE_DATA0  0x050u
#define TU_REG_TABLE_DATA1  0x054u
#define TU_REG_TABLE_DATA2  0x058u
#define TU_REG_TABLE_DATA3  0x05Cu
#define TU_REG_BATCH_CMD    0x060u
#define TU_REG_BATCH_STATUS 0x064u
#define TU_REG_TABLE_DATA(word) (TU_REG_TABLE_DATA0 + 4u * (uint32_t)(word))
#define TU_TABLE_DATA_WORDS 4u

/* RESET VALUES */
#define TU_ID_VALUE           0x54750001u
#define TU_CONTROL_RESET      0x3u
#define TU_OVERHEAD_RESET     0x14u
#define TU_TICK_RESET         0x40u

/* SIZE0 */
#define TU_SIZE0_SUBSCRIBERS_SHIFT 0u
#define TU_SIZE0_SUBSCRIBERS_MASK  0x0000FFFFu
#define TU_SIZE0_PORTS_SHIFT       16u
#define TU_SIZE0_PORTS_MASK        0x00FF0000u
#define TU_SIZE0_CLASSES_SHIFT     24u
#define TU_SIZE0_CLASSES_MASK      0xFF000000u

/* SIZE1 */
#define TU_SIZE1_GROUPS_SHIFT         0u
#define TU_SIZE1_GROUPS_MASK          0x0000FFFFu
#define TU_SIZE1_DESCRIPTORS16_SHIFT  16u
#define TU_SIZE1_DESCRIPTORS16_MASK   0xFFFF0000u

/* CONTROL */
#define TU_CONTROL_ENQUEUE_ENABLE 0x1u
#define TU_CONTROL_DEQUEUE_ENABLE 0x2u

/* OVERHEAD, signed bytes */
#define TU_OVERHEAD_MASK 0xFFu

/* STATUS */
#define TU_STATUS_INIT_DONE 0x1u

/* ERROR, write one to clear */
#define TU_ERROR_CREDIT_OVERFLOW_MASK 0xFFFFu
#define TU_ERROR_CREDIT_OVERFLOW(port) (1u << (port))

/* TICK, cycles per shaper and meter tick */
#define TU_TICK_MASK 0xFFFFu

/* TABLE_INDEX */
#define TU_TABLE_INDEX_MASK 0xFFFFFu

/* TABLE_CMD, written with all four byte strobes */
#define TU_TABLE_CMD_TABLE_SHIFT 0u
#define TU_TABLE_CMD_TABLE_MASK  0xFu
#define TU_TABLE_CMD_WRITE       0x100u
#define TU_TABLE_CMD_CLEAR       0x200u /* counter read with clear */
#define TU_TABLE_CMD_STAGE       0x400u /* with WRITE, stage into the shadow batch */

/* TABLE_STATUS */
#define TU_TABLE_STATUS_BUSY         0x1u
#define TU_TABLE_STATUS_DONE         0x2u
#define TU_TABLE_STATUS_RESULT_SHIFT 2u
#define TU_TABLE_STATUS_RESULT_MASK  0xCu

/* BATCH_CMD, strobe 0 */
#define TU_BATCH_CMD_COMMIT  0x1u
#define TU_BATCH_CMD_DISCARD 0x2u

/* BATCH_STATUS */
#define TU_BATCH_STATUS_STAGED_MASK     0x000Fu
#define TU_BATCH_STATUS_BUSY            0x0010u
#define TU_BATCH_STATUS_DONE            0x0020u
#define TU_BATCH_STATUS_RESULT_SHIFT    6u
#define TU_BATCH_STATUS_RESULT_MASK     0x00C0u
#define TU_BATCH_STATUS_ENTRY_SHIFT     8u
#define TU_BATCH_STATUS_ENTRY_MASK      0x0700u
#define TU_BATCH_STATUS_CODE_SHIFT      12u
#define TU_BATCH_STATUS_CODE_MASK       0x3000u
#define TU_BATCH_STATUS_UNWRITTEN_SHIFT 16u
#define TU_BATCH_STATUS_UNWRITTEN_MASK  0x00FF0000u
#define TU_BATCH_ENTRIES                8u

/* BATCH RESULTS */
#define TU_BATCH_APPLIED 0u
#define TU_BATCH_REFUSED 1u /* an entry was refused, nothing written */
#define TU_BATCH_PARTIAL 2u /* a write refused after its check, never given while the units hold */

/* TABLE NUMBERS */
#define TU_TABLE_QUEUE_PROFILE  0u
#define TU_TABLE_CLASS          1u
#define TU_TABLE_SUBSCRIBER_NODE 2u
#define TU_TABLE_GROUP_NODE     3u
#define TU_TABLE_SUBSCRIBER_MAP 4u
#define TU_TABLE_GROUP_MAP      5u
#define TU_TABLE_PORT           6u

#define TU_TABLE_METER          8u
#define TU_TABLE_THRESHOLD      9u
#define TU_TABLE_WRED           10u

/* Shaper and statistics */
#define TU_TABLE_SHAPER         11u
#define TU_TABLE_QUEUE_COUNTER  12u
#define TU_TABLE_DROP_COUNTER   13u

/* Reserved. A command to 7, 14 or 15 completes with PSLVERR. */
#define TU_TABLE_SHADOW         14u

/* COMMAND RESULTS */
#define TU_RESULT_OK        0u
#define TU_RESULT_BAD_INDEX 1u
#define TU_RESULT_REFUSED   2u /* entry in use, retry once the node has drained */
#define TU_RESULT_BAD_VALUE 3u

/* QUEUE PROFILE ENTRY, data word 0 */
#define TU_QUEUE_THRESHOLD_PROFILE_SHIFT 0u
#define TU_QUEUE_THRESHOLD_PROFILE_MASK  0x0000000Fu
#define TU_QUEUE_WRED_PROFILE_SHIFT      4u
#define TU_QUEUE_WRED_PROFILE_MASK       0x000000F0u
#define TU_QUEUE_METER_SHIFT             8u
#define TU_QUEUE_METER_MASK              0x000FFF00u
#define TU_QUEUE_METER_ENABLE            0x00100000u
#define TU_QUEUE_ENABLE                  0x00200000u

/* CLASS ENTRY
 * The reciprocal is ceil(2^31 / quantum), computed by the block on every class
 * write. It occupies entry bits 49:24, so it spans data words 0 and 1. */
#define TU_CLASS_QUANTUM_SHIFT       0u
#define TU_CLASS_QUANTUM_MASK        0x0001FFFFu
#define TU_CLASS_STRICT              0x00020000u
#define TU_CLASS_RECIP_LOW_SHIFT     24u
#define TU_CLASS_RECIP_LOW_MASK      0xFF000000u
#define TU_CLASS_RECIP_LOW_BITS      8u
#define TU_CLASS_RECIP_HIGH_MASK     0x0003FFFFu
#define TU_CLASS_RECIP_SHIFT         31u
#define TU_CLASS_QUANTUM_MIN         64u
#define TU_CLASS_QUANTUM_MAX         65536u
#define TU_CLASS_QUANTUM_RESET       1536u

/* NODE ENTRY, subscriber and group tables, data word 0
 * The quantum must be at least TU_NODE_QUANTUM_MIN_PACKET plus OVERHEAD. */
#define TU_NODE_QUANTUM_SHIFT      0u
#define TU_NODE_QUANTUM_MASK       0x000FFFFFu
#define TU_NODE_STRICT             0x00100000u
#define TU_NODE_QUANTUM_MIN_PACKET 9216u
#define TU_NODE_QUANTUM_RESET      16384u

/* MAP ENTRIES, data word 0 */
#define TU_SUBSCRIBER_MAP_GROUP_MASK 0x1FFu
#define TU_GROUP_MAP_PORT_MASK       0xFu

/* PORT ENTRY, data word 0 */
#define TU_PORT_PAUSE_ENABLE_SHIFT 0u
#define TU_PORT_PAUSE_ENABLE_MASK  0xFFu
#define TU_PORT_PAUSE_ENABLE(class_id) (1u << (class_id))
#define TU_PORT_ENABLE             0x100u

/* METER ENTRY
 * Rates are bytes per tick with 20 fraction bits: R bit/s is
 * R / 8 * TICK * 2.5 ns * 2^20 at 400 MHz. */
#define TU_METER_CIR_WORD          0u
#define TU_METER_PIR_WORD          1u
#define TU_METER_CBS_WORD          2u
#define TU_METER_CBS_MASK          0x001FFFFFu
#define TU_METER_COLOR_AWARE       0x01000000u /* word 2 */
#define TU_METER_POLICE            0x02000000u /* word 2 */
#define TU_METER_PBS_WORD          3u
#define TU_METER_PBS_MASK          0x001FFFFFu
#define TU_METER_RATE_FRACTION_BITS 20u
#define TU_METER_BURST_MIN         1500u
#define TU_METER_BURST_MAX         1048576u
#define TU_METER_RATE_RESET        2097152000u
#define TU_METER_BURST_RESET       1048576u
/* Rate limits at a given TICK: CIR * 50000 >= TICK << 20 (64 kb/s) and
 * PIR <= TICK * 32768000 (100 Gb/s). */
#define TU_METER_MIN_RATE_SCALE    50000u
#define TU_METER_MAX_RATE_PER_TICK 32768000u

/* THRESHOLD TABLE
 * Index 0 to 15 is a threshold profile, 16 + port a port limit, 32 the
 * buffer size. Limits are bytes in word 0. The dynamic limit of a profile is
 * alpha x free buffer with alpha = 2^(exponent - 8). */
#define TU_THRESHOLD_PROFILES      16u
#define TU_THRESHOLD_PORT(port)    (16u + (uint32_t)(port))
#define TU_THRESHOLD_BUFFER        32u
#define TU_THRESHOLD_LIMIT_MASK    0x3FFFFFFFu
#define TU_THRESHOLD_ALPHA_SHIFT   0u /* word 1 */
#define TU_THRESHOLD_ALPHA_MASK    0x0000000Fu
#define TU_THRESHOLD_DYNAMIC       0x00000010u /* word 1 */
#define TU_THRESHOLD_ALPHA_ONE     8u
#define TU_THRESHOLD_LIMIT_RESET   0x3FFFFFFFu

/* WRED TABLE
 * Index profile * 4 + color. Color slots 0 to 2 hold min in word 0, max in
 * word 1 and span in word 2, all in bytes. Slot 3 holds the EWMA weight. */
#define TU_WRED_INDEX(profile, color) (4u * (uint32_t)(profile) + (uint32_t)(color))
#define TU_WRED_WEIGHT_SLOT        3u
#define TU_WRED_MIN_WORD           0u
#define TU_WRED_MAX_WORD           1u
#define TU_WRED_SPAN_WORD          2u
#define TU_WRED_BYTES_MASK         0x3FFFFFFFu
#define TU_WRED_SPAN_MASK          0x00FFFFFFu
#define TU_WRED_WEIGHT_MASK        0x0000000Fu

/* COUNTER ENTRIES, tables 12 and 13
 * Queue counter index = kind * queues + queue. Packets in data words 0 and 1,
 * bytes in data words 2 and 3, least significant word first. */
#define TU_COUNTER_ENQUEUE        0u
#define TU_COUNTER_DEQUEUE        1u
#define TU_COUNTER_DROP           2u
#define TU_COUNTER_INDEX(kind, queue, queues) \
    ((uint32_t)(kind) * (uint32_t)(queues) + (uint32_t)(queue))
#define TU_COUNTER_PACKETS_LOW    0u
#define TU_COUNTER_PACKETS_HIGH   1u
#define TU_COUNTER_BYTES_LOW      2u
#define TU_COUNTER_BYTES_HIGH     3u
#define TU_DROP_COUNTERS          16u

/* SHAPER ENTRY, table 11
 * Index: subscribers, then groups from TU_SHAPER_GROUP_BASE, then ports from
 * TU_SHAPER_PORT_BASE. Fields are given by their entry bit and width, since
 * several cross a data word. A rate is M x 2^(E - 24) bytes per tick with bit
 * 11 of M set, or zero for an open bucket, which is never shaped. The buckets
 * (signed whole bytes) and the flags are read only. */
#define TU_SHAPER_GROUP_BASE 4096u
#define TU_SHAPER_PORT_BASE  4608u

#define TU_SHAPER_CIR_MANTISSA_BIT 0u
#define TU_SHAPER_CIR_EXPONENT_BIT 12u
#define TU_SHAPER_PIR_MANTISSA_BIT 17u
#define TU_SHAPER_PIR_EXPONENT_BIT 29u
#define TU_SHAPER_CBS_BIT          34u
#define TU_SHAPER_PBS_BIT          55u
#define TU_SHAPER_CIR_BUCKET_BIT   76u
#define TU_SHAPER_PIR_BUCKET_BIT   98u
#define TU_SHAPER_PIR_WAIT_BIT     120u
#define TU_SHAPER_EXCESS_BIT       121u
#define TU_SHAPER_MANTISSA_BITS    12u
#define TU_SHAPER_EXPONENT_BITS    5u
#define TU_SHAPER_BURST_BITS       21u
#define TU_SHAPER_BUCKET_BITS      22u

#define TU_SHAPER_MANTISSA_MIN      2048u
#define TU_SHAPER_EXPONENT_MAX      31u
#define TU_SHAPER_BURST_MIN         1500u
#define TU_SHAPER_BURST_MAX         1048576u
#define TU_SHAPER_RATE_MIN_PER_TICK 85856ull        /* M x 2^(E + 8) at least this times TICK */
#define TU_SHAPER_RATE_MAX_PER_TICK 134284836864ull /* M x 2^(E + 8) at most this times TICK */
#define TU_SHAPER_TICK_MIN          8u
#define TU_SHAPER_RATE_OPEN         0u /* rate field of an open bucket, the reset value */
#define TU_SHAPER_STEP_CYCLES       8u /* buckets refill once per step */

/* DROP REASONS, as seen on deq_reason_o and as table 13 index */
#define TU_DROP_NONE          0u
#define TU_DROP_BAD_FORMAT    1u
#define TU_DROP_QUEUE_OFF     2u
#define TU_DROP_POLICED       3u
#define TU_DROP_NO_DESCRIPTOR 4u
#define TU_DROP_BUFFER_FULL   5u
#define TU_DROP_PORT_LIMIT    6u
#define TU_DROP_QUEUE_LIMIT   7u
#define TU_DROP_DYNAMIC_LIMIT 8u
#define TU_DROP_WRED          9u

/* HELPERS */
static inline uint32_t tu_table_cmd(uint32_t table, int write)
{
    return (table & TU_TABLE_CMD_TABLE_MASK) | (write ? TU_TABLE_CMD_WRITE : 0u);
}

static inline uint32_t tu_table_stage(uint32_t table)
{
    return (table & TU_TABLE_CMD_TABLE_MASK) | TU_TABLE_CMD_WRITE | TU_TABLE_CMD_STAGE;
}

static inline uint64_t tu_counter_value(uint32_t low, uint32_t high)
{
    return ((uint64_t)high << 32) | low;
}

static inline uint32_t tu_table_result(uint32_t table_status)
{
    return (table_status & TU_TABLE_STATUS_RESULT_MASK) >> TU_TABLE_STATUS_RESULT_SHIFT;
}

static inline uint32_t tu_class_recip(uint32_t data0, uint32_t data1)
{
    return ((data0 & TU_CLASS_RECIP_LOW_MASK) >> TU_CLASS_RECIP_LOW_SHIFT)
           | ((data1 & TU_CLASS_RECIP_HIGH_MASK) << TU_CLASS_RECIP_LOW_BITS);
}

/* Field of a table entry held in data words 0 to 3, for fields up to 32 bits. */
static inline uint32_t tu_entry_field(const uint32_t data[4], uint32_t bit, uint32_t width)
{
    uint64_t pair = data[bit / 32u];
    if (bit / 32u < 3u)
        pair |= (uint64_t)data[bit / 32u + 1u] << 32;
    return (uint32_t)(pair >> (bit % 32u)) & (uint32_t)((1ull << width) - 1u);
}

static inline void tu_entry_set_field(uint32_t data[4], uint32_t bit, uint32_t width, uint32_t value)
{
    for (uint32_t i = 0; i < width; i++) {
        uint32_t at = bit + i;
        uint32_t mask = 1u << (at % 32u);
        data[at / 32u] = (value >> i) & 1u ? data[at / 32u] | mask : data[at / 32u] & ~mask;
    }
}

/* Rate field (mantissa in bits 11:0, exponent in 16:12) for a rate in bit/s, at
 * TICK cycles per tick and a clock of clock_hz. */
static inline uint32_t tu_shaper_rate(double bits_per_second, uint32_t tick, double clock_hz)
{
    double bytes_per_tick = bits_per_second * (double)tick / (8.0 * clock_hz);
    int exponent = 24 - 11;
    while (bytes_per_tick >= 2.0) {
        bytes_per_tick /= 2.0;
        exponent++;
    }
    while (bytes_per_tick < 1.0) {
        bytes_per_tick *= 2.0;
        exponent--;
    }
    uint32_t mantissa = (uint32_t)(bytes_per_tick * 2048.0 + 0.5);
    if (mantissa == 4096u) {
        mantissa = 2048u;
        exponent++;
    }
    return mantissa | ((uint32_t)exponent << TU_SHAPER_MANTISSA_BITS);
}

#endif
