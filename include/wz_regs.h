#ifndef WZ_REGS_H
#define WZ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define WZ_ID            0x000u
#define WZ_CTRL          0x004u
#define WZ_STATUS        0x008u
#define WZ_RESTART       0x00Cu
#define WZ_DESC_BASE_LO  0x010u
#define WZ_DESC_BASE_HI  0x014u
#define WZ_RING_LOG2     0x018u
#define WZ_DESC_TAIL     0x01Cu
#define WZ_DESC_HEAD     0x020u
#define WZ_CMPL_BASE_LO  0x024u
#define WZ_CMPL_BASE_HI  0x028u
#define WZ_CMPL_HEAD     0x02Cu
#define WZ_CMPL_TAIL     0x030u
#define WZ_IRQ_STATUS    0x040u
#define WZ_IRQ_ENABLE    0x044u
#define WZ_FATAL_INDEX   0x048u
#define WZ_ABORT         0x050u
#define WZ_ABORT_STATUS  0x054u
#define WZ_DTX_THRESH    0x060u
#define WZ_TIMEOUT       0x064u
#define WZ_CNT_DONE      0x070u
#define WZ_CNT_REJECTED  0x074u
#define WZ_CNT_DROPPED   0x078u
#define WZ_CNT_BLK_FAIL  0x07Cu
#define WZ_CNT_HARQ_ERR  0x080u
#define WZ_SLACK         0x090u
#define WZ_CNT_CMPL      0x094u
#define WZ_CNT_MISS      0x098u
#define WZ_MODE          0x0A0u
#define WZ_TIME          0x0A4u
#define WZ_TIME_DIV      0x0A8u
#define WZ_FATAL_CELL    0x0ACu

/* CELL PAGES, cell k at 0x100 k. Global registers exist in cell 0's page only. */
#define WZ_CELLS                4u
#define WZ_CELL_PAGE            0x100u
#define WZ_CELL_REG(cell, reg)  ((uint32_t)(cell) * WZ_CELL_PAGE + (reg))

/* Field access */
#define WZ_GET(value, field) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define WZ_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* ID */
#define WZ_ID_RESET          0x575A0100u
#define WZ_ID_BLOCK_SHIFT    16u
#define WZ_ID_BLOCK_MASK     0xFFFF0000u
#define WZ_ID_MAJOR_SHIFT    8u
#define WZ_ID_MAJOR_MASK     0x0000FF00u
#define WZ_ID_MINOR_SHIFT    0u
#define WZ_ID_MINOR_MASK     0x000000FFu

/* CTRL */
#define WZ_CTRL_RING_EN_SHIFT  0u
#define WZ_CTRL_RING_EN_MASK   0x00000001u
#define WZ_CTRL_CMPL_IE_SHIFT  1u
#define WZ_CTRL_CMPL_IE_MASK   0x00000002u

/* STATUS */
#define WZ_STATUS_RUNNING_SHIFT  0u
#define WZ_STATUS_RUNNING_MASK   0x00000001u
#define WZ_STATUS_HALTED_SHIFT   1u
#define WZ_STATUS_HALTED_MASK    0x00000002u
#define WZ_STATUS_IDLE_SHIFT     2u
#define WZ_STATUS_IDLE_MASK      0x00000004u
#define WZ_STATUS_BUSY_SHIFT     4u
#define WZ_STATUS_BUSY_MASK      0x000000F0u

/* RESTART */
#define WZ_RESTART_GO_SHIFT  0u
#define WZ_RESTART_GO_MASK   0x00000001u

/* Ring bases, 64-byte descriptor and 32-byte completion alignment */
#define WZ_DESC_BASE_LO_SHIFT  6u
#define WZ_DESC_BASE_LO_MASK   0xFFFFFFC0u
#define WZ_CMPL_BASE_LO_SHIFT  5u
#define WZ_CMPL_BASE_LO_MASK   0xFFFFFFE0u
#define WZ_BASE_HI_SHIFT       0u
#define WZ_BASE_HI_MASK        0x0000FFFFu

/* RING_LOG2, 0 or a value above 12 acts as 1 */
#define WZ_RING_LOG2_SHIFT  0u
#define WZ_RING_LOG2_MASK   0x0000000Fu
#define WZ_RING_LOG2_MIN    1u
#define WZ_RING_LOG2_MAX    12u

/* Ring indices, free-running modulo 2^16 */
#define WZ_INDEX_SHIFT  0u
#define WZ_INDEX_MASK   0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE, CMPL is a read-only level */
#define WZ_IRQ_CMPL      0x00000001u
#define WZ_IRQ_DESC_ERR  0x00000002u
#define WZ_IRQ_FATAL     0x00000004u
#define WZ_IRQ_STRAY     0x00000008u
#define WZ_IRQ_HARQ_ERR  0x00000010u
#define WZ_IRQ_OUT_ERR   0x00000020u
#define WZ_IRQ_REJECT    0x00000040u
#define WZ_IRQ_MODE_ERR  0x00000080u
#define WZ_IRQ_MISS_SHIFT  8u
#define WZ_IRQ_MISS_MASK   0x00000F00u
#define WZ_IRQ_MISS(cell)  (0x00000100u << (cell))
#define WZ_IRQ_ERRORS    0x00000FFEu

/* Read-only CMPL levels of cells 1 to 3, bit 12 + k; cell 0 uses WZ_IRQ_CMPL */
#define WZ_IRQ_CMPL_CELLS_MASK  0x0000E000u
#define WZ_IRQ_CMPL_CELL(cell)  (0x00001000u << (cell))

/* ABORT and ABORT_STATUS */
#define WZ_ABORT_TAG_SHIFT       0u
#define WZ_ABORT_TAG_MASK        0x0000FFFFu
#define WZ_ABORT_GO_SHIFT        31u
#define WZ_ABORT_GO_MASK         0x80000000u
#define WZ_ABORT_STATUS_FOUND    0x00000001u
#define WZ_ABORT_STATUS_IGNORED  0x00000002u

/* DTX_THRESH and TIMEOUT */
#define WZ_DTX_THRESH_SHIFT  0u
#define WZ_DTX_THRESH_MASK   0x0000007Fu
#define WZ_TIMEOUT_SHIFT     0u
#define WZ_TIMEOUT_MASK      0x00FFFFFFu

/* SLACK, CNT_CMPL and CNT_MISS, per cell */
#define WZ_SLACK_SHIFT  0u
#define WZ_SLACK_MASK   0x3FFFFFFFu
#define WZ_SLACK_RESET  192000u

/* MODE, a write is taken only while IDLE is set */
#define WZ_MODE_DEADLINE_SHIFT  0u
#define WZ_MODE_DEADLINE_MASK   0x00000001u
#define WZ_MODE_IDLE_SHIFT      8u
#define WZ_MODE_IDLE_MASK       0x00000100u

/* TIME, TIME_DIV and FATAL_CELL */
#define WZ_TIME_DIV_SHIFT    0u
#define WZ_TIME_DIV_MASK     0x0000FFFFu
#define WZ_FATAL_CELL_SHIFT  0u
#define WZ_FATAL_CELL_MASK   0x00000003u

/* Deadlines may lie at most 2^30 ticks after TIME */
#define WZ_DEADLINE_WINDOW_LOG2  30u

/* DESCRIPTOR, 64 bytes, as byte offsets and fields of 32-bit words */
#define WZ_DESC_BYTES       64u
#define WZ_DESC_W0          0x00u
#define WZ_DESC_W1          0x04u
#define WZ_DESC_TBS         0x08u
#define WZ_DESC_G           0x0Cu
#define WZ_DESC_NREF        0x10u
#define WZ_DESC_C_INIT      0x14u
#define WZ_DESC_HARQ_ID     0x18u
#define WZ_DESC_DEADLINE    0x1Cu
#define WZ_DESC_HARQ_BASE   0x20u
#define WZ_DESC_OUT_ADDR    0x28u
#define WZ_DESC_RPT_ADDR    0x30u
#define WZ_DESC_COOKIE      0x38u

#define WZ_DESC_TAG_SHIFT       0u
#define WZ_DESC_TAG_MASK        0x0000FFFFu
#define WZ_DESC_CRC_TYPE_SHIFT  16u
#define WZ_DESC_CRC_TYPE_MASK   0x00030000u
#define WZ_DESC_BG_SHIFT        18u
#define WZ_DESC_BG_MASK         0x00040000u
#define WZ_DESC_LBRM_SHIFT      19u
#define WZ_DESC_LBRM_MASK       0x00080000u
#define WZ_DESC_COMBINE_SHIFT   20u
#define WZ_DESC_COMBINE_MASK    0x00100000u
#define WZ_DESC_RV_SHIFT        21u
#define WZ_DESC_RV_MASK         0x00600000u
#define WZ_DESC_QM_SHIFT        24u
#define WZ_DESC_QM_MASK         0x0F000000u
#define WZ_DESC_LAYERS_SHIFT    28u
#define WZ_DESC_LAYERS_MASK     0x70000000u
#define WZ_DESC_DESCR_OFF_SHIFT 31u
#define WZ_DESC_DESCR_OFF_MASK  0x80000000u

#define WZ_DESC_ZC_SHIFT        0u
#define WZ_DESC_ZC_MASK         0x000001FFu
#define WZ_DESC_MAX_ITER_SHIFT  16u
#define WZ_DESC_MAX_ITER_MASK   0x003F0000u
#define WZ_DESC_ET_SHIFT        22u
#define WZ_DESC_ET_MASK         0x00C00000u
#define WZ_DESC_OFFSET_SHIFT    24u
#define WZ_DESC_OFFSET_MASK     0x1F000000u

#define WZ_DESC_C_INIT_SHIFT   0u
#define WZ_DESC_C_INIT_MASK    0x7FFFFFFFu
#define WZ_DESC_HARQ_ID_SHIFT  0u
#define WZ_DESC_HARQ_ID_MASK   0x0000FFFFu
#define WZ_DESC_DEADLINE_VALID_SHIFT  31u
#define WZ_DESC_DEADLINE_VALID_MASK   0x80000000u
#define WZ_DESC_CELL_SHIFT     14u  /* tag bits holding the cell in deadline mode */
#define WZ_DESC_CELL_MASK      0x0000C000u
#define WZ_ADDR_MASK           0x0000FFFFFFFFFFFFull
#define WZ_HARQ_BASE_ALIGN     4096u
#define WZ_BUF_ALIGN           16u

/* Descriptor codes */
#define WZ_CRC_TYPE_24A   0u
#define WZ_CRC_TYPE_16    1u
#define WZ_CRC_TYPE_NONE  2u
#define WZ_BG1            0u
#define WZ_BG2            1u
#define WZ_ET_OFF         0u
#define WZ_ET_SYNDROME    1u
#define WZ_ET_CRC         2u

/* Job status codes */
#define WZ_ST_OK             0x00u
#define WZ_ST_DESC_ERR       0x01u
#define WZ_ST_BAD_BG         0x10u
#define WZ_ST_BAD_CRC_TYPE   0x11u
#define WZ_ST_BAD_TBS        0x12u
#define WZ_ST_BAD_ZC         0x13u
#define WZ_ST_BAD_SEG_ALIGN  0x14u
#define WZ_ST_TOO_MANY_CB    0x15u
#define WZ_ST_BAD_QM         0x16u
#define WZ_ST_BAD_LAYERS     0x17u
#define WZ_ST_BAD_RV         0x18u
#define WZ_ST_BAD_G          0x19u
#define WZ_ST_BAD_NCB        0x1Au
#define WZ_ST_BAD_ITER       0x1Bu
#define WZ_ST_BAD_ET         0x1Cu
#define WZ_ST_BAD_OFFSET     0x1Du
#define WZ_ST_BAD_ALIGN      0x1Eu
#define WZ_ST_DUP_TAG        0x1Fu
#define WZ_ST_ABORTED        0x20u
#define WZ_ST_OUTPUT_ERR     0x21u
#define WZ_ST_DECODE_FAIL    0x22u
#define WZ_ST_BAD_CELL       0x40u
#define WZ_ST_BAD_DEADLINE   0x41u
#define WZ_ST_DEADLINE       0x42u

/* COMPLETION RECORD, 32 bytes at CMPL_BASE + 32 * (index mod size) */
#define WZ_CMPL_BYTES  32u
#define WZ_CMPL_W0     0x00u
#define WZ_CMPL_W1     0x04u
#define WZ_CMPL_W2     0x08u
#define WZ_CMPL_COOKIE 0x10u

#define WZ_CMPL_TAG_SHIFT         0u
#define WZ_CMPL_TAG_MASK          0x0000FFFFu
#define WZ_CMPL_STATUS_SHIFT      16u
#define WZ_CMPL_STATUS_MASK       0x00FF0000u
#define WZ_CMPL_C_SHIFT           24u
#define WZ_CMPL_C_MASK            0xFF000000u
#define WZ_CMPL_FLAGS_SHIFT       0u
#define WZ_CMPL_FLAGS_MASK        0x0000FFFFu
#define WZ_CMPL_ITER_SHIFT        16u
#define WZ_CMPL_ITER_MASK         0x003F0000u
#define WZ_CMPL_FAILED_SHIFT      0u
#define WZ_CMPL_FAILED_MASK       0x000000FFu
#define WZ_CMPL_INDEX_SHIFT       16u
#define WZ_CMPL_INDEX_MASK        0xFFFF0000u

/* Job flags, completion word 1 */
#define WZ_JF_TRUNCATED       0x0001u
#define WZ_JF_OVERRUN         0x0002u
#define WZ_JF_TIMEOUT         0x0004u
#define WZ_JF_DTX             0x0008u
#define WZ_JF_PRIOR_ABSENT    0x0010u
#define WZ_JF_HARQ_INTEGRITY  0x0020u
#define WZ_JF_HARQ_WR_ERR     0x0040u
#define WZ_JF_NO_DATA         0x0080u
#define WZ_JF_TB_CRC_OK       0x0100u
#define WZ_JF_ABORT_SEEN      0x0200u
#define WZ_JF_LATE            0x0400u

/* REPORT, 16 bytes per code block at RPT_ADDR + 16 r */
#define WZ_RPT_BYTES  16u
#define WZ_RPT_W0     0x00u
#define WZ_RPT_SAT    0x04u
#define WZ_RPT_MAG    0x08u
#define WZ_RPT_E      0x0Cu

#define WZ_RPT_ITER_SHIFT     0u
#define WZ_RPT_ITER_MASK      0x0000003Fu
#define WZ_RPT_SYN_OK_SHIFT   6u
#define WZ_RPT_SYN_OK_MASK    0x00000040u
#define WZ_RPT_CRC_OK_SHIFT   7u
#define WZ_RPT_CRC_OK_MASK    0x00000080u
#define WZ_RPT_FLAGS_SHIFT    8u
#define WZ_RPT_FLAGS_MASK     0x0000FF00u
#define WZ_RPT_BLOCK_SHIFT    16u
#define WZ_RPT_BLOCK_MASK     0x00FF0000u
#define WZ_RPT_SAT_CNT_SHIFT  0u
#define WZ_RPT_SAT_CNT_MASK   0x00FFFFFFu
#define WZ_RPT_E_SHIFT        0u
#define WZ_RPT_E_MASK         0x00FFFFFFu

/* Block flags, report word 0 bits [15:8] */
#define WZ_BF_DTX             0x01u
#define WZ_BF_ABORTED         0x02u
#define WZ_BF_PRIOR_ABSENT    0x04u
#define WZ_BF_HARQ_INTEGRITY  0x08u
#define WZ_BF_HARQ_WR_ERR     0x10u
#define WZ_BF_NO_DATA         0x20u
#define WZ_BF_TRUNCATED       0x40u
#define WZ_BF_NOT_DECODED     0x80u

/* DOWNLINK PAGE, PADDR bit 11 set */
#define WZ_DL_ID            0x800u
#define WZ_DL_CTRL          0x804u
#define WZ_DL_STATUS        0x808u
#define WZ_DL_RESTART       0x80Cu
#define WZ_DL_DESC_BASE_LO  0x810u
#define WZ_DL_DESC_BASE_HI  0x814u
#define WZ_DL_RING_LOG2     0x818u
#define WZ_DL_DESC_TAIL     0x81Cu
#define WZ_DL_DESC_HEAD     0x820u
#define WZ_DL_CMPL_BASE_LO  0x824u
#define WZ_DL_CMPL_BASE_HI  0x828u
#define WZ_DL_CMPL_HEAD     0x82Cu
#define WZ_DL_CMPL_TAIL     0x830u
#define WZ_DL_IRQ_STATUS    0x840u
#define WZ_DL_IRQ_ENABLE    0x844u
#define WZ_DL_FATAL_INDEX   0x848u
#define WZ_DL_ABORT         0x850u
#define WZ_DL_ABORT_STATUS  0x854u
#define WZ_DL_CNT_DONE      0x870u
#define WZ_DL_CNT_REJECTED  0x874u
#define WZ_DL_CNT_BLOCKS    0x878u

/* DL_ID */
#define WZ_DL_ID_RESET  0x575AD100u

/* DL_CTRL, DL_RESTART, ring bases and indices use the uplink field macros. */
#define WZ_DL_STATUS_RUNNING_SHIFT  0u
#define WZ_DL_STATUS_RUNNING_MASK   0x00000001u
#define WZ_DL_STATUS_HALTED_SHIFT   1u
#define WZ_DL_STATUS_HALTED_MASK    0x00000002u
#define WZ_DL_STATUS_IDLE_SHIFT     2u
#define WZ_DL_STATUS_IDLE_MASK      0x00000004u
#define WZ_DL_STATUS_BUSY_SHIFT     4u
#define WZ_DL_STATUS_BUSY_MASK      0x00000070u
#define WZ_DL_SLOTS                 4u

/* DL_IRQ_STATUS and DL_IRQ_ENABLE, CMPL is a read-only level */
#define WZ_DL_IRQ_CMPL         0x00000001u
#define WZ_DL_IRQ_DESC_ERR     0x00000002u
#define WZ_DL_IRQ_FATAL        0x00000004u
#define WZ_DL_IRQ_PAYLOAD_ERR  0x00000008u
#define WZ_DL_IRQ_OUT_ERR      0x00000010u
#define WZ_DL_IRQ_REJECT       0x00000020u
#define WZ_DL_IRQ_ERRORS       0x0000003Eu

/* DL_ABORT and DL_ABORT_STATUS use the uplink ABORT field macros. */

/* DOWNLINK DESCRIPTOR, 64 bytes */
#define WZ_DL_DESC_W0            0x00u
#define WZ_DL_DESC_ZC            0x04u
#define WZ_DL_DESC_TBS           0x08u
#define WZ_DL_DESC_G             0x0Cu
#define WZ_DL_DESC_NREF          0x10u
#define WZ_DL_DESC_PAYLOAD_ADDR  0x20u
#define WZ_DL_DESC_OUT_ADDR      0x28u
#define WZ_DL_DESC_COOKIE        0x38u

#define WZ_DL_DESC_TAG_SHIFT       0u
#define WZ_DL_DESC_TAG_MASK        0x0000FFFFu
#define WZ_DL_DESC_CRC_TYPE_SHIFT  16u
#define WZ_DL_DESC_CRC_TYPE_MASK   0x00030000u
#define WZ_DL_DESC_BG_SHIFT        18u
#define WZ_DL_DESC_BG_MASK         0x00040000u
#define WZ_DL_DESC_LBRM_SHIFT      19u
#define WZ_DL_DESC_LBRM_MASK       0x00080000u
#define WZ_DL_DESC_RV_SHIFT        21u
#define WZ_DL_DESC_RV_MASK         0x00600000u
#define WZ_DL_DESC_QM_SHIFT        24u
#define WZ_DL_DESC_QM_MASK         0x0F000000u
#define WZ_DL_DESC_LAYERS_SHIFT    28u
#define WZ_DL_DESC_LAYERS_MASK     0x70000000u
#define WZ_DL_DESC_ZC_SHIFT        0u
#define WZ_DL_DESC_ZC_MASK         0x000001FFu
#define WZ_DL_BUF_ALIGN            16u

/* Downlink status, in addition to the uplink codes */
#define WZ_ST_PAYLOAD_ERR  0x23u

/* DOWNLINK COMPLETION RECORD, 32 bytes at DL_CMPL_BASE + 32 * (index mod size) */
#define WZ_DL_CMPL_W0      0x00u
#define WZ_DL_CMPL_W1      0x04u
#define WZ_DL_CMPL_W2      0x08u
#define WZ_DL_CMPL_COOKIE  0x10u

#define WZ_DL_CMPL_TAG_SHIFT         0u
#define WZ_DL_CMPL_TAG_MASK          0x0000FFFFu
#define WZ_DL_CMPL_STATUS_SHIFT      16u
#define WZ_DL_CMPL_STATUS_MASK       0x00FF0000u
#define WZ_DL_CMPL_C_SHIFT           24u
#define WZ_DL_CMPL_C_MASK            0xFF000000u
#define WZ_DL_CMPL_BLOCKS_SHIFT      0u
#define WZ_DL_CMPL_BLOCKS_MASK       0x000000FFu
#define WZ_DL_CMPL_ABORT_SEEN_SHIFT  16u
#define WZ_DL_CMPL_ABORT_SEEN_MASK   0x00010000u
#define WZ_DL_CMPL_INDEX_SHIFT       16u
#define WZ_DL_CMPL_INDEX_MASK        0xFFFF0000u

/* UCI PAGE, PADDR[11:10] equal to 3 */
#define WZ_UCI_ID              0xC00u
#define WZ_UCI_CTRL            0xC04u
#define WZ_UCI_STATUS          0xC08u
#define WZ_UCI_RESTART         0xC0Cu
#define WZ_UCI_DESC_BASE_LO    0xC10u
#define WZ_UCI_DESC_BASE_HI    0xC14u
#define WZ_UCI_RING_LOG2       0xC18u
#define WZ_UCI_DESC_TAIL       0xC1Cu
#define WZ_UCI_DESC_HEAD       0xC20u
#define WZ_UCI_CMPL_BASE_LO    0xC24u
#define WZ_UCI_CMPL_BASE_HI    0xC28u
#define WZ_UCI_CMPL_HEAD       0xC2Cu
#define WZ_UCI_CMPL_TAIL       0xC30u
#define WZ_UCI_IRQ_STATUS      0xC40u
#define WZ_UCI_IRQ_ENABLE      0xC44u
#define WZ_UCI_FATAL_INDEX     0xC48u
#define WZ_UCI_ABORT           0xC50u
#define WZ_UCI_ABORT_STATUS    0xC54u
#define WZ_UCI_DTX_THRESH      0xC60u
#define WZ_UCI_CNT_DONE        0xC70u
#define WZ_UCI_CNT_REJECTED    0xC74u
#define WZ_UCI_CNT_BLOCKS      0xC78u
#define WZ_UCI_CNT_CRC_FAIL    0xC7Cu
#define WZ_UCI_CNT_DTX         0xC80u

/* UCI_ID */
#define WZ_UCI_ID_RESET  0x575AC100u

/* UCI_CTRL, UCI_RESTART, ring bases and indices use the uplink field macros. */
#define WZ_UCI_STATUS_RUNNING_SHIFT  0u
#define WZ_UCI_STATUS_RUNNING_MASK   0x00000001u
#define WZ_UCI_STATUS_HALTED_SHIFT   1u
#define WZ_UCI_STATUS_HALTED_MASK    0x00000002u
#define WZ_UCI_STATUS_IDLE_SHIFT     2u
#define WZ_UCI_STATUS_IDLE_MASK      0x00000004u
#define WZ_UCI_STATUS_BUSY_SHIFT     4u
#define WZ_UCI_STATUS_BUSY_MASK      0x00000070u
#define WZ_UCI_SLOTS                 4u

/* UCI_IRQ_STATUS and UCI_IRQ_ENABLE, CMPL is a read-only level */
#define WZ_UCI_IRQ_CMPL      0x00000001u
#define WZ_UCI_IRQ_DESC_ERR  0x00000002u
#define WZ_UCI_IRQ_FATAL     0x00000004u
#define WZ_UCI_IRQ_LLR_ERR   0x00000008u
#define WZ_UCI_IRQ_OUT_ERR   0x00000010u
#define WZ_UCI_IRQ_REJECT    0x00000020u
#define WZ_UCI_IRQ_ERRORS    0x0000003Eu

/* UCI_ABORT and UCI_ABORT_STATUS use the uplink ABORT field macros, and
   UCI_DTX_THRESH the uplink DTX_THRESH ones. */

/* UCI DESCRIPTOR, 64 bytes */
#define WZ_UCI_DESC_W0            0x00u
#define WZ_UCI_DESC_A             0x04u
#define WZ_UCI_DESC_E_UCI         0x08u
#define WZ_UCI_DESC_LLR_ADDR      0x10u
#define WZ_UCI_DESC_PAYLOAD_ADDR  0x18u
#define WZ_UCI_DESC_COOKIE        0x38u

#define WZ_UCI_DESC_TAG_SHIFT  0u
#define WZ_UCI_DESC_TAG_MASK   0x0000FFFFu
#define WZ_UCI_DESC_A_SHIFT    0u
#define WZ_UCI_DESC_A_MASK     0x000007FFu
#define WZ_UCI_BUF_ALIGN       16u

/* UCI code limits */
#define WZ_UCI_A_MIN        12u
#define WZ_UCI_A_MAX        1706u
#define WZ_UCI_E_R_MAX      8192u
#define WZ_UCI_CRC11_A_MIN  20u

/* UCI status, in addition to the uplink codes */
#define WZ_ST_UCI_SMALL_A   0x30u
#define WZ_ST_UCI_BAD_A     0x31u
#define WZ_ST_UCI_BAD_E     0x32u
#define WZ_ST_UCI_K_GT_E    0x33u
#define WZ_ST_UCI_LLR_ERR   0x34u
#define WZ_ST_UCI_DTX       0x35u
#define WZ_ST_UCI_CRC_FAIL  0x36u

/* UCI COMPLETION RECORD, 32 bytes at UCI_CMPL_BASE + 32 * (index mod size) */
#define WZ_UCI_CMPL_W0      0x00u
#define WZ_UCI_CMPL_FLAGS   0x04u
#define WZ_UCI_CMPL_W2      0x08u
#define WZ_UCI_CMPL_METRIC  0x0Cu
#define WZ_UCI_CMPL_MAG0    0x10u
#define WZ_UCI_CMPL_MAG1    0x14u
#define WZ_UCI_CMPL_COOKIE  0x18u

#define WZ_UCI_CMPL_TAG_SHIFT      0u
#define WZ_UCI_CMPL_TAG_MASK       0x0000FFFFu
#define WZ_UCI_CMPL_STATUS_SHIFT   16u
#define WZ_UCI_CMPL_STATUS_MASK    0x00FF0000u
#define WZ_UCI_CMPL_C_SHIFT        24u
#define WZ_UCI_CMPL_C_MASK         0xFF000000u
#define WZ_UCI_CMPL_BITS_SHIFT     0u
#define WZ_UCI_CMPL_BITS_MASK      0x0000FFFFu
#define WZ_UCI_CMPL_INDEX_SHIFT    16u
#define WZ_UCI_CMPL_INDEX_MASK     0xFFFF0000u
#define WZ_UCI_CMPL_METRIC0_SHIFT  0u
#define WZ_UCI_CMPL_METRIC0_MASK   0x00000FFFu
#define WZ_UCI_CMPL_METRIC1_SHIFT  16u
#define WZ_UCI_CMPL_METRIC1_MASK   0x0FFF0000u
#define WZ_UCI_CMPL_MAG_SHIFT      0u
#define WZ_UCI_CMPL_MAG_MASK       0x00FFFFFFu

/* UCI completion flags, word 1 */
#define WZ_UCI_CF_DTX0        0x0001u
#define WZ_UCI_CF_DTX1        0x0002u
#define WZ_UCI_CF_CRC_FAIL0   0x0004u
#define WZ_UCI_CF_CRC_FAIL1   0x0008u
#define WZ_UCI_CF_LLR_ERR     0x0010u
#define WZ_UCI_CF_OUT_ERR     0x0020u
#define WZ_UCI_CF_ABORT_SEEN  0x0040u

#endif
