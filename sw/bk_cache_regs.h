#ifndef BK_CACHE_REGS_H
#define BK_CACHE_REGS_H

#include <stdint.h>

/* register offsets */
#define BK_REG_ID                0x000u
#define BK_REG_AGENT             0x004u
#define BK_REG_STATUS            0x008u
#define BK_REG_WINDOW_LO         0x010u
#define BK_REG_WINDOW_HI         0x014u
#define BK_REG_MAINT_START_LO    0x020u
#define BK_REG_MAINT_START_HI    0x024u
#define BK_REG_MAINT_END_LO      0x028u
#define BK_REG_MAINT_END_HI      0x02Cu
#define BK_REG_MAINT_CMD         0x030u
#define BK_REG_MAINT_STATUS      0x034u
#define BK_REG_FLIP_PAGE         0x040u
#define BK_REG_FLIP_CMD          0x044u
#define BK_REG_FLIP_STATUS       0x048u
#define BK_REG_ERR_STATUS        0x050u
#define BK_REG_ERR_ADDR_LO       0x054u
#define BK_REG_ERR_ADDR_HI       0x058u
#define BK_REG_ERR_COUNT         0x05Cu
#define BK_REG_IRQ_ENABLE        0x060u
#define BK_REG_IRQ_STATUS        0x064u
#define BK_REG_CNT_BASE          0x100u
#define BK_REG_CNT_STRIDE        8u
#define BK_REG_CNT_LO(i)         (BK_REG_CNT_BASE + BK_REG_CNT_STRIDE * (uint32_t)(i))
#define BK_REG_CNT_HI(i)         (BK_REG_CNT_BASE + BK_REG_CNT_STRIDE * (uint32_t)(i) + 4u)

/* ID */
#define BK_ID_VALUE              0x424B4301u

/* AGENT */
#define BK_AGENT_ID_SHIFT        0
#define BK_AGENT_ID_MASK         0x0000000Fu

/* STATUS */
#define BK_STATUS_INIT_DONE_SHIFT    0
#define BK_STATUS_INIT_DONE          0x00000001u
#define BK_STATUS_MAINT_BUSY_SHIFT   1
#define BK_STATUS_MAINT_BUSY         0x00000002u
#define BK_STATUS_FLIP_BUSY_SHIFT    2
#define BK_STATUS_FLIP_BUSY          0x00000004u

/* WINDOW_LO, WINDOW_HI: base address bits 31:28 and 47:32 */
#define BK_WINDOW_LO_ENABLE_SHIFT 0
#define BK_WINDOW_LO_ENABLE      0x00000001u
#define BK_WINDOW_LO_BASE_SHIFT  28
#define BK_WINDOW_LO_BASE_MASK   0xF0000000u
#define BK_WINDOW_HI_BASE_SHIFT  0
#define BK_WINDOW_HI_BASE_MASK   0x0000FFFFu
#define BK_WINDOW_SIZE           0x10000000ull

/* MAINT_START_LO/HI, MAINT_END_LO/HI: line address bits 31:8 and 47:32 */
#define BK_MAINT_LO_ADDR_SHIFT   8
#define BK_MAINT_LO_ADDR_MASK    0xFFFFFF00u
#define BK_MAINT_HI_ADDR_SHIFT   0
#define BK_MAINT_HI_ADDR_MASK    0x0000FFFFu
#define BK_LINE_SHIFT            8

/* MAINT_CMD, exactly one bit per command */
#define BK_MAINT_CMD_FLUSH_SHIFT 0
#define BK_MAINT_CMD_FLUSH       0x00000001u
#define BK_MAINT_CMD_INVAL_SHIFT 1
#define BK_MAINT_CMD_INVAL       0x00000002u

/* MAINT_STATUS, done and refused are write one to clear */
#define BK_MAINT_STATUS_BUSY_SHIFT    0
#define BK_MAINT_STATUS_BUSY          0x00000001u
#define BK_MAINT_STATUS_DONE_SHIFT    1
#define BK_MAINT_STATUS_DONE          0x00000002u
#define BK_MAINT_STATUS_REFUSED_SHIFT 2
#define BK_MAINT_STATUS_REFUSED       0x00000004u

/* FLIP_PAGE: page index inside the window, address bits 27:12 */
#define BK_FLIP_PAGE_SHIFT       0
#define BK_FLIP_PAGE_MASK        0x0000FFFFu
#define BK_PAGE_SHIFT            12

/* FLIP_CMD */
#define BK_FLIP_CMD_GO_SHIFT        0
#define BK_FLIP_CMD_GO              0x00000001u
#define BK_FLIP_CMD_TO_DEVICE_SHIFT 1
#define BK_FLIP_CMD_TO_DEVICE       0x00000002u

/* FLIP_STATUS, done and refused are write one to clear */
#define BK_FLIP_STATUS_BUSY_SHIFT    0
#define BK_FLIP_STATUS_BUSY          0x00000001u
#define BK_FLIP_STATUS_DONE_SHIFT    1
#define BK_FLIP_STATUS_DONE          0x00000002u
#define BK_FLIP_STATUS_REFUSED_SHIFT 2
#define BK_FLIP_STATUS_REFUSED       0x00000004u

/* ERR_STATUS bit numbers, which are the error codes */
#define BK_ERR_GRANT_IDLE        1
#define BK_ERR_GRANT_SECTOR      2
#define BK_ERR_WB_ACK            3
#define BK_ERR_FLIT_COUNT        4
#define BK_ERR_SNP_DEVICE        5
#define BK_ERR_GRANT_STATUS      6
#define BK_ERR_AXI_READ          7
#define BK_ERR_AXI_WRITE         8
#define BK_ERR_FLIP_BUSY         9
#define BK_ERR_AXI_ID            10
#define BK_ERR_BIT(code)         (1u << (code))
#define BK_ERR_STATUS_MASK       0x000007FEu

/* ERR_ADDR_LO holds address bits 31:0, ERR_ADDR_HI bits 47:32 */
#define BK_ERR_ADDR_HI_SHIFT     0
#define BK_ERR_ADDR_HI_MASK      0x0000FFFFu

/* ERR_COUNT saturates */
#define BK_ERR_COUNT_MAX         0xFFFFFFFFu

/* IRQ_ENABLE, IRQ_STATUS */
#define BK_IRQ_ERROR_SHIFT        0
#define BK_IRQ_ERROR              0x00000001u
#define BK_IRQ_MAINT_DONE_SHIFT   1
#define BK_IRQ_MAINT_DONE         0x00000002u
#define BK_IRQ_FLIP_DONE_SHIFT    2
#define BK_IRQ_FLIP_DONE          0x00000004u
#define BK_IRQ_FLIP_REFUSED_SHIFT 3
#define BK_IRQ_FLIP_REFUSED       0x00000008u
#define BK_IRQ_MASK               0x0000000Fu

/* counter indices */
#define BK_CNT_HITS              0
#define BK_CNT_MISSES            1
#define BK_CNT_FILLS_HOST        2
#define BK_CNT_FILLS_MEM         3
#define BK_CNT_WB_HOST           4
#define BK_CNT_WB_MEM            5
#define BK_CNT_UPGRADES          6
#define BK_CNT_SNOOPS            7
#define BK_CNT_SNOOP_DATA        8
#define BK_CNT_VICTIM_HITS       9
#define BK_CNT_FLIPS             10
#define BK_CNT_ERRORS            11
#define BK_CNT_COUNT             12

#endif
