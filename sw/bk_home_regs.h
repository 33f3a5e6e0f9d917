#ifndef BK_HOME_REGS_H
#define BK_HOME_REGS_H

#include <stdint.h>

/* register offsets */
#define BKH_REG_ID               0x000u
#define BKH_REG_CONFIG           0x004u
#define BKH_REG_STATUS           0x008u
#define BKH_REG_WINDOW_LO        0x010u
#define BKH_REG_WINDOW_HI        0x014u
#define BKH_REG_PT_CMD           0x020u
#define BKH_REG_ERR_STATUS       0x050u
#define BKH_REG_ERR_ADDR_LO      0x054u
#define BKH_REG_ERR_ADDR_HI      0x058u
#define BKH_REG_ERR_COUNT        0x05Cu
#define BKH_REG_IRQ_ENABLE       0x060u
#define BKH_REG_IRQ_STATUS       0x064u
#define BKH_REG_CNT_HI           0x0FCu
#define BKH_REG_CNT_BASE         0x100u
#define BKH_REG_CNT_STRIDE       4u
#define BKH_REG_CNT_LO(i)        (BKH_REG_CNT_BASE + BKH_REG_CNT_STRIDE * (uint32_t)(i))

/* ID */
#define BKH_ID_VALUE             0x424B4801u

/* CONFIG, read only; ways and sets as log2 */
#define BKH_CONFIG_AGENTS_SHIFT      0
#define BKH_CONFIG_AGENTS_MASK       0x0000001Fu
#define BKH_CONFIG_WAYS_LOG2_SHIFT   5
#define BKH_CONFIG_WAYS_LOG2_MASK    0x000000E0u
#define BKH_CONFIG_SETS_LOG2_SHIFT   8
#define BKH_CONFIG_SETS_LOG2_MASK    0x00000F00u
#define BKH_CONFIG_TXNS_SHIFT        12
#define BKH_CONFIG_TXNS_MASK         0x000FF000u
#define BKH_CONFIG_EVICTS_SHIFT      20
#define BKH_CONFIG_EVICTS_MASK       0x03F00000u
#define BKH_CONFIG_WBS_SHIFT         26
#define BKH_CONFIG_WBS_MASK          0xFC000000u
#define BKH_CONFIG_DEFAULT           0x820C0C69u
#define BKH_CONFIG_SMALL             0x10408423u

/* STATUS */
#define BKH_STATUS_INIT_DONE_SHIFT   0
#define BKH_STATUS_INIT_DONE         0x00000001u
#define BKH_STATUS_PT_BUSY_SHIFT     1
#define BKH_STATUS_PT_BUSY           0x00000002u

/* WINDOW_LO, WINDOW_HI: base address bits 31:28 and 47:32 */
#define BKH_WINDOW_LO_ENABLE_SHIFT   0
#define BKH_WINDOW_LO_ENABLE         0x00000001u
#define BKH_WINDOW_LO_BASE_SHIFT     28
#define BKH_WINDOW_LO_BASE_MASK      0xF0000000u
#define BKH_WINDOW_HI_BASE_SHIFT     0
#define BKH_WINDOW_HI_BASE_MASK      0x0000FFFFu
#define BKH_WINDOW_SIZE              0x10000000ull

/* PT_CMD */
#define BKH_PT_CMD_CLEAR_SHIFT       0
#define BKH_PT_CMD_CLEAR             0x00000001u

/* ERR_STATUS: code bits are write one to clear, first-error fields read only */
#define BKH_ERR_AGENT                1
#define BKH_ERR_WINDOW               2
#define BKH_ERR_SNP_MATCH            3
#define BKH_ERR_ACK_MATCH            4
#define BKH_ERR_WB_OWNER             5
#define BKH_ERR_FLIT                 6
#define BKH_ERR_AXI_READ             7
#define BKH_ERR_AXI_WRITE            8
#define BKH_ERR_AXI_ID               9
#define BKH_ERR_REQ_ID               10
#define BKH_ERR_SNP_DEVICE           11
#define BKH_ERR_RELEASE              12
#define BKH_ERR_BIT(code)            (1u << (code))
#define BKH_ERR_STATUS_CODES_MASK    0x00001FFEu
#define BKH_ERR_STATUS_FIRST_SHIFT   16
#define BKH_ERR_STATUS_FIRST_MASK    0x000F0000u
#define BKH_ERR_STATUS_AGENT_SHIFT   20
#define BKH_ERR_STATUS_AGENT_MASK    0x00F00000u

/* ERR_ADDR_LO holds address bits 31:0, ERR_ADDR_HI bits 47:32 */
#define BKH_ERR_ADDR_HI_SHIFT        0
#define BKH_ERR_ADDR_HI_MASK         0x0000FFFFu

/* ERR_COUNT saturates */
#define BKH_ERR_COUNT_MAX            0xFFFFFFFFu

/* IRQ_ENABLE, IRQ_STATUS */
#define BKH_IRQ_ERROR_SHIFT          0
#define BKH_IRQ_ERROR                0x00000001u
#define BKH_IRQ_PT_DONE_SHIFT        1
#define BKH_IRQ_PT_DONE              0x00000002u
#define BKH_IRQ_MASK                 0x00000003u

/* counter indices; read CNT_LO(i), then CNT_HI for bits 63:32 */
#define BKH_CNT_RD_SHARED            0
#define BKH_CNT_RD_OWN               1
#define BKH_CNT_UPGRADES             2
#define BKH_CNT_WRITEBACKS           3
#define BKH_CNT_SNOOPS               4
#define BKH_CNT_BACK_INV             5
#define BKH_CNT_MEM_READS            6
#define BKH_CNT_MEM_WRITES           7
#define BKH_CNT_ERROR_GRANTS         8
#define BKH_CNT_COUNT                9

#endif
