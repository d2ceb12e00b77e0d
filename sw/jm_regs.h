/* =============================================================================
 * jm_regs.h : register map of the block for host software
 * =============================================================================
 *
 * Mirrors the register map of the Jember-DPI interface specification, section
 * 9 (Registers). Offsets are byte offsets from the base of the AXI4-Lite
 * slave, and every register is 32 bits wide.
 */

#ifndef JM_REGS_H
#define JM_REGS_H

/* -----------------------------------------------------------------------------
 * Block registers
 * -------------------------------------------------------------------------- */

#define JM_ID                        0x0000u
#define JM_CTRL                      0x0004u
#define JM_STATUS                    0x0008u
#define JM_COMMAND                   0x000Cu
#define JM_IRQ_STATUS                0x0010u
#define JM_IRQ_ENABLE                0x0014u
#define JM_RING_SELECT               0x001Cu
#define JM_SCAN_INTERVAL             0x0020u
#define JM_BLOCK_IDLE                0x0024u
#define JM_DEFAULT_TIMEOUT_LO        0x0028u
#define JM_DEFAULT_TIMEOUT_HI        0x002Cu
#define JM_TIME_INCREMENT            0x0030u
#define JM_TIME_LO                   0x0034u
#define JM_TIME_HI                   0x0038u
#define JM_TABLE_BASE_LO             0x0040u
#define JM_TABLE_BASE_HI             0x0044u
#define JM_TABLE_SIZE                0x0048u

#define JM_ID_VALUE                  0x4A4D0100u
#define JM_TIME_INCREMENT_RESET      0x02155555u
#define JM_TABLE_SIZE_MIN            16u
#define JM_TABLE_SIZE_MAX            22u

/* CTRL */
#define JM_CTRL_ENABLE               (1u << 0)

/* STATUS */
#define JM_STATUS_READY              (1u << 0)
#define JM_STATUS_CLEAR_DONE         (1u << 1)
#define JM_STATUS_FLUSH_DONE         (1u << 2)
#define JM_STATUS_BARRIER_DONE       (1u << 3)
#define JM_STATUS_ENTRY_BUSY         (1u << 4)
#define JM_STATUS_CLEAR_BUSY         (1u << 5)
#define JM_STATUS_FLUSH_BUSY         (1u << 6)
#define JM_STATUS_SWAP_PENDING       (1u << 7)
#define JM_STATUS_SWAP_DONE          (1u << 8)
#define JM_STATUS_ACTIVE_BANK        (1u << 9)
#define JM_STATUS_ACTIVE_BANK_SHIFT  9u

/* COMMAND, write 1 to start */
#define JM_COMMAND_TABLE_CLEAR       (1u << 0)
#define JM_COMMAND_CACHE_FLUSH       (1u << 1)
#define JM_COMMAND_BARRIER           (1u << 2)
#define JM_COMMAND_SWAP              (1u << 3)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define JM_IRQ_CLEAR_DONE            (1u << 0)
#define JM_IRQ_FLUSH_DONE            (1u << 1)
#define JM_IRQ_BARRIER_DONE          (1u << 2)
#define JM_IRQ_FLOW_BUS_ERROR        (1u << 3)
#define JM_IRQ_HOST_BUS_ERROR        (1u << 4)
#define JM_IRQ_CONFIG_REJECTED       (1u << 5)
#define JM_IRQ_RING_IDLE             (1u << 6)
#define JM_IRQ_SWAP_DONE             (1u << 7)
#define JM_IRQ_SWAP_REJECTED         (1u << 8)
#define JM_IRQ_BANK_REJECTED         (1u << 9)

/* RING_SELECT */
#define JM_RING_SELECT_EVENT_SHIFT     0u
#define JM_RING_SELECT_FLOW_END_SHIFT  8u
#define JM_RING_SELECT_RING_MASK       0xFu

/* -----------------------------------------------------------------------------
 * Program banks: settings and class tables of bank b
 * -------------------------------------------------------------------------- */

#define JM_BANKS                     2u
#define JM_CLASSES                   16u
#define JM_BANK_BASE(b)              (0x0400u + 0x200u * (b))
#define JM_PROGRAM(b)                (JM_BANK_BASE(b) + 0x000u)
#define JM_SEARCH_BUDGET(b)          (JM_BANK_BASE(b) + 0x004u)
#define JM_CLASS_ENTRY(b, c)         (JM_BANK_BASE(b) + 0x080u + 8u * (c))
#define JM_CLASS_NEW_FLOW(b, c)      (JM_BANK_BASE(b) + 0x084u + 8u * (c))

/* PROGRAM */
#define JM_PROGRAM_NUMBER_MASK       0x0000000Fu
#define JM_PROGRAM_DEFAULT_KEEP      (1u << 8)

/* SEARCH_BUDGET, 0 for no limit */
#define JM_SEARCH_BUDGET_MASK        0x0000FFFFu

/* CLASS_ENTRY and CLASS_NEW_FLOW */
#define JM_CLASS_STATE_MASK          0x00000FFFu
#define JM_CLASS_CHANNEL_SHIFT       12u
#define JM_CLASS_CHANNEL_MASK        0x00FFF000u

/* -----------------------------------------------------------------------------
 * Shared globals
 * -------------------------------------------------------------------------- */

#define JM_GLOBAL_FIRST              4u
#define JM_GLOBAL_LAST               15u
#define JM_GLOBAL(g)                 (0x0110u + 4u * ((g) - JM_GLOBAL_FIRST))

/* -----------------------------------------------------------------------------
 * Program store staging
 * -------------------------------------------------------------------------- */

#define JM_ENTRY_INDEX               0x0200u
#define JM_ENTRY_VALUE(w)            (0x0204u + 4u * (w))
#define JM_ENTRY_MASK(w)             (0x0214u + 4u * (w))
#define JM_ENTRY_ACTION(w)           (0x0224u + 4u * (w))
#define JM_ENTRY_COMMAND             0x0230u

#define JM_ENTRY_INDEX_MASK          0x000001FFu
#define JM_ENTRY_INDEX_BANK          (1u << 16)
#define JM_ENTRY_INDEX_BANK_SHIFT    16u

#define JM_ENTRY_KEY_WORDS           4u
#define JM_ENTRY_ACTION_WORDS        3u
#define JM_ENTRY_COMMAND_WRITE       (1u << 0)
#define JM_ENTRY_COMMAND_INVALIDATE  (1u << 1)

/* -----------------------------------------------------------------------------
 * Capture rings
 * -------------------------------------------------------------------------- */

#define JM_RINGS                     16u
#define JM_RING_BASE(r)              (0x1000u + 64u * (r))

#define JM_RING_CTRL                 0x00u
#define JM_RING_STATUS               0x04u
#define JM_RING_DATA_BASE_LO         0x08u
#define JM_RING_DATA_BASE_HI         0x0Cu
#define JM_RING_DATA_SIZE            0x10u
#define JM_RING_DESC_BASE_LO         0x14u
#define JM_RING_DESC_BASE_HI         0x18u
#define JM_RING_DESC_SIZE            0x1Cu
#define JM_RING_DATA_READ            0x20u
#define JM_RING_DESC_READ            0x24u
#define JM_RING_DATA_WRITE           0x28u
#define JM_RING_DESC_WRITE           0x2Cu
#define JM_RING_IRQ_COUNT            0x30u
#define JM_RING_IRQ_TIMER            0x34u
#define JM_RING_IRQ                  0x38u

#define JM_RING_REG(r, reg)          (JM_RING_BASE(r) + (reg))

#define JM_RING_CTRL_ENABLE          (1u << 0)
#define JM_RING_STATUS_IDLE          (1u << 0)
#define JM_RING_STATUS_REJECTED      (1u << 1)
#define JM_RING_IRQ_PENDING          (1u << 0)

#define JM_RING_DATA_SIZE_MIN        12u
#define JM_RING_DATA_SIZE_MAX        30u
#define JM_RING_DESC_SIZE_MIN        8u
#define JM_RING_DESC_SIZE_MAX        24u

/* -----------------------------------------------------------------------------
 * Counters, 32 bits, wrapping, cleared by reset only
 * -------------------------------------------------------------------------- */

#define JM_PORT_COUNTER(p, n)        (0x2000u + 32u * (p) + 4u * (n))
#define JM_ENGINE_COUNTER(e, n)      (0x2080u + 32u * (e) + 4u * (n))
#define JM_SLICE_COUNTER(s, n)       (0x2100u + 32u * (s) + 4u * (n))
#define JM_RING_COUNTER(r, n)        (0x2200u + 16u * (r) + 4u * (n))
#define JM_MISC_COUNTER(n)           (0x2300u + 4u * (n))

/* Port counters */
#define JM_PORT_ACCEPTED             0u
#define JM_PORT_RUNT                 1u
#define JM_PORT_GIANT                2u
#define JM_PORT_BAD_FCS              3u
#define JM_PORT_NO_CELL              4u
#define JM_PORT_NO_ID                5u
#define JM_PORT_DISABLED             6u
#define JM_PORT_RESYNC               7u

/* Engine counters */
#define JM_ENGINE_FINISHED           0u
#define JM_ENGINE_KEPT               1u
#define JM_ENGINE_DROPPED            2u
#define JM_ENGINE_DEFAULT_VERDICT    3u
#define JM_ENGINE_NO_MATCH           4u
#define JM_ENGINE_BUDGET             5u
#define JM_ENGINE_STACK_ERROR        6u
#define JM_ENGINE_EVENT_RECORD       7u

/* Slice counters */
#define JM_SLICE_HIT                 0u
#define JM_SLICE_MISS                1u
#define JM_SLICE_INSERT_FAIL         2u
#define JM_SLICE_FLOW_END            3u
#define JM_SLICE_EXPIRED             4u
#define JM_SLICE_FILL_ERROR          5u
#define JM_SLICE_WRITEBACK_ERROR     6u
#define JM_SLICE_STALL               7u

/* Ring counters */
#define JM_RING_RECORD               0u
#define JM_RING_FULL                 1u
#define JM_RING_OVERLOAD             2u
#define JM_RING_DISABLED             3u

/* Block counters */
#define JM_MISC_FLOW_BUS_ERROR       0u
#define JM_MISC_HOST_BUS_ERROR       1u
#define JM_MISC_FILL_ERROR_VERDICT   2u
#define JM_MISC_NO_FLOW              3u
#define JM_MISC_CONFIG_REJECTED      4u
#define JM_MISC_RING_UNKNOWN         5u

#endif /* JM_REGS_H */
