/* Gladiolus-LSU register map */
#ifndef GL_LSU_REGS_H
#define GL_LSU_REGS_H

/* Every register is 64 bits wide at an 8-byte aligned offset */
#define GL_LSU_REG_BYTES 8u

/* Run-time enables, reset value 0x7 */
#define GL_LSU_CTRL 0x000u
#define GL_LSU_CTRL_VP_EN (1u << 0)
#define GL_LSU_CTRL_VPF_EN (1u << 1)
#define GL_LSU_CTRL_MDP_EN (1u << 2)
#define GL_LSU_CTRL_RESET 0x7u

/* Error flags, write 1 to clear */
#define GL_LSU_ERR_STATUS 0x008u
#define GL_LSU_ERR_STATUS_VALID (1u << 0)
#define GL_LSU_ERR_STATUS_PROTOCOL (1u << 1)

/* Physical address of the logged imprecise error, 56 bits */
#define GL_LSU_ERR_ADDR 0x010u
#define GL_LSU_ERR_ADDR_MASK 0x00ffffffffffffffull

/* Source of the logged imprecise error */
#define GL_LSU_ERR_INFO 0x018u
#define GL_LSU_ERR_INFO_SOURCE_MASK 0x7u
#define GL_LSU_ERR_SRC_NONE 0u
#define GL_LSU_ERR_SRC_OWNERSHIP 1u
#define GL_LSU_ERR_SRC_WRITEBACK 2u
#define GL_LSU_ERR_SRC_WRITE_NC 3u

/* Build options, read only */
#define GL_LSU_BUILD 0x020u
#define GL_LSU_BUILD_VP (1u << 0)
#define GL_LSU_BUILD_VPF (1u << 1)
#define GL_LSU_BUILD_MDP (1u << 2)

/* 64-bit event counters, writable, cleared by reset */
#define GL_LSU_CNT_BASE 0x100u
#define GL_LSU_CNT_COUNT 15u
#define GL_LSU_CNT_LOADS 0x100u
#define GL_LSU_CNT_STORES 0x108u
#define GL_LSU_CNT_HITS 0x110u
#define GL_LSU_CNT_MISSES 0x118u
#define GL_LSU_CNT_FILL_BYTES 0x120u
#define GL_LSU_CNT_PRED_MADE 0x128u
#define GL_LSU_CNT_PRED_USED 0x130u
#define GL_LSU_CNT_PRED_WRONG 0x138u
#define GL_LSU_CNT_VT_HITS 0x140u
#define GL_LSU_CNT_PF_ISSUED 0x148u
#define GL_LSU_CNT_PF_DROPPED 0x150u
#define GL_LSU_CNT_PF_FILLED 0x158u
#define GL_LSU_CNT_VIOLATIONS 0x160u
#define GL_LSU_CNT_EXPOSED_FLUSHES 0x168u
#define GL_LSU_CNT_BANK_CONFLICTS 0x170u

#endif
