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
#define TU_REG_TABLE_INDEX  0x040u
#define TU_REG_TABLE_CMD    0x044u
#define TU_REG_TABLE_STATUS 0x048u
#define TU_REG_TABLE_DATA0  0x050u
#define TU_REG_TABLE_DATA1  0x054u
#define TU_REG_TABLE_DATA2  0x058u
#define TU_REG_TABLE_DATA3  0x05Cu
#define TU_REG_TABLE_DATA(word) (TU_REG_TABLE_DATA0 + 4u * (uint32_t)(word))
#define TU_TABLE_DATA_WORDS 4u

/* RESET VALUES */
#define TU_ID_VALUE           0x54750001u
#define TU_CONTROL_RESET      0x3u
#define TU_OVERHEAD_RESET     0x14u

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

/* TABLE_INDEX */
#define TU_TABLE_INDEX_MASK 0xFFFFu

/* TABLE_CMD, written with all four byte strobes */
#define TU_TABLE_CMD_TABLE_SHIFT 0u
#define TU_TABLE_CMD_TABLE_MASK  0xFu
#define TU_TABLE_CMD_WRITE       0x100u

/* TABLE_STATUS */
#define TU_TABLE_STATUS_BUSY         0x1u
#define TU_TABLE_STATUS_DONE         0x2u
#define TU_TABLE_STATUS_RESULT_SHIFT 2u
#define TU_TABLE_STATUS_RESULT_MASK  0xCu

/* TABLE NUMBERS */
#define TU_TABLE_QUEUE_PROFILE  0u
#define TU_TABLE_CLASS          1u
#define TU_TABLE_SUBSCRIBER_NODE 2u
#define TU_TABLE_GROUP_NODE     3u
#define TU_TABLE_SUBSCRIBER_MAP 4u
#define TU_TABLE_GROUP_MAP      5u
#define TU_TABLE_PORT           6u

/* Reserved numbers of tables that are not built in this release. A command to
 * any of them, or to 7 or 15, completes with PSLVERR. */
#define TU_TABLE_METER          8u
#define TU_TABLE_THRESHOLD      9u
#define TU_TABLE_WRED           10u
#define TU_TABLE_SHAPER         11u
#define TU_TABLE_QUEUE_COUNTER  12u
#define TU_TABLE_DROP_COUNTER   13u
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

/* DROP REASONS, as seen on deq_reason_o */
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

static inline uint32_t tu_table_result(uint32_t table_status)
{
    return (table_status & TU_TABLE_STATUS_RESULT_MASK) >> TU_TABLE_STATUS_RESULT_SHIFT;
}

static inline uint32_t tu_class_recip(uint32_t data0, uint32_t data1)
{
    return ((data0 & TU_CLASS_RECIP_LOW_MASK) >> TU_CLASS_RECIP_LOW_SHIFT)
           | ((data1 & TU_CLASS_RECIP_HIGH_MASK) << TU_CLASS_RECIP_LOW_BITS);
}

#endif
