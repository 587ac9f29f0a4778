#ifndef DKD_REGS_H
#define DKD_REGS_H

#include <stdint.h>

/* memory map */
#define DKD_ITCM_BASE 0x00000000u
#define DKD_ITCM_SIZE 0x00010000u
#define DKD_DTCM_BASE 0x00020000u
#define DKD_DTCM_SIZE 0x00020000u
#define DKD_SYS_BASE 0x00040000u
#define DKD_SYS_SIZE 0x00010000u
#define DKD_DEV_BASE 0x40000000u
#define DKD_CACHE_BASE 0x80000000u

/* system register offsets, from DKD_SYS_BASE for the core and from 0 for APB */
#define DKD_SR_ID 0x0000u
#define DKD_SR_PRIMARY 0x0004u
#define DKD_SR_BUSERR 0x0008u
#define DKD_SR_BUSERR_ADDR 0x000Cu
#define DKD_SR_CTX_STATE 0x0010u
#define DKD_SR_RQ_COUNT 0x0014u
#define DKD_SR_CTX_TID 0x0018u
#define DKD_SR_CNT_CTRL 0x0100u
#define DKD_SR_CNT_CYCLE_LO 0x0108u
#define DKD_SR_CNT_CYCLE_HI 0x010Cu
#define DKD_SR_CNT_ISSUE(slot) (0x0110u + 4u * (slot))
#define DKD_SR_CNT_RETPKT(ctx) (0x0120u + 4u * (ctx))
#define DKD_SR_CNT_RETOP(ctx) (0x0130u + 4u * (ctx))
#define DKD_SR_CNT_PSTALL 0x0140u
#define DKD_SR_ECC_CTRL 0x0200u
#define DKD_SR_ECC_STATUS 0x0204u
#define DKD_SR_ECC_DTCM_ADDR 0x0208u
#define DKD_SR_ECC_ITCM_ADDR 0x020Cu
#define DKD_SR_ECC_DTCM_COUNT 0x0210u
#define DKD_SR_ECC_ITCM_COUNT 0x0214u
#define DKD_SR_ECC_INJECT 0x0218u
#define DKD_SR_ECC_WALK 0x021Cu
#define DKD_SR_INTC_CFG(src) (0x1000u + 4u * (src))
#define DKD_SR_INTC_PEND_LO 0x1100u
#define DKD_SR_INTC_PEND_HI 0x1104u
#define DKD_SR_INTC_THRESH(ctx) (0x1110u + 4u * (ctx))
#define DKD_SR_INTC_LEVEL_LO 0x1120u
#define DKD_SR_INTC_LEVEL_HI 0x1124u
#define DKD_SR_DBG_CTRL(ctx) (0x2000u + 0x100u * (ctx))
#define DKD_SR_DBG_STATUS(ctx) (0x2004u + 0x100u * (ctx))
#define DKD_SR_DBG_PC(ctx) (0x2008u + 0x100u * (ctx))
#define DKD_SR_DBG_CAUSE(ctx) (0x200Cu + 0x100u * (ctx))

#define DKD_SR_ID_VALUE 0x444B0100u

/* register fields */
#define DKD_CNT_CTRL_ENABLE (1u << 0)
#define DKD_CNT_CTRL_CLEAR (1u << 1)
#define DKD_INTC_CFG_PRIO(p) ((uint32_t)(p) & 0xFu)
#define DKD_INTC_CFG_EDGE (1u << 4)
#define DKD_INTC_CFG_ENABLE (1u << 5)
#define DKD_INTC_CFG_TARGET(ctx) (((uint32_t)(ctx) & 0x3u) << 8)
#define DKD_DBG_CTRL_HALT (1u << 0)
#define DKD_DBG_CTRL_RESUME (1u << 1)
#define DKD_DBG_STATUS_HALTED (1u << 0)
#define DKD_ECC_CTRL_DTCM (1u << 0)
#define DKD_ECC_CTRL_ITCM (1u << 1)
#define DKD_ECC_STATUS_DCORR (1u << 0)
#define DKD_ECC_STATUS_DUNCORR (1u << 1)
#define DKD_ECC_STATUS_ICORR (1u << 2)
#define DKD_ECC_STATUS_IUNCORR (1u << 3)
#define DKD_ECC_INJECT_DTCM (1u << 0)
#define DKD_ECC_INJECT_ITCM (1u << 1)
#define DKD_ECC_INJECT_DDOUBLE (1u << 4)
#define DKD_ECC_INJECT_IDOUBLE (1u << 5)
#define DKD_ECC_WALK_DTCM (1u << 0)
#define DKD_ECC_WALK_ITCM (1u << 1)
#define DKD_CTX_STATE(reg, ctx) (((reg) >> (4u * (ctx))) & 0x7u)
#define DKD_CTX_TID(reg, ctx) (((reg) >> (8u * (ctx))) & 0xFFu)

/* context states */
#define DKD_CST_FREE 0u
#define DKD_CST_RUN 1u
#define DKD_CST_JOIN 2u
#define DKD_CST_WFI 3u
#define DKD_CST_HALT 4u

/* custom csr numbers */
#define DKD_CSR_PRIO 0x7C0
#define DKD_CSR_PRIMARY 0x7C1
#define DKD_CSR_LEVEL 0x7C2
#define DKD_CSR_TID 0xFC0

/* interrupt codes and vectors */
#define DKD_IRQ_CODE_SRC(src) (16u + (src))
#define DKD_IRQ_CODE_SCHED 80u
#define DKD_IRQ_CODE_BUSERR 81u
#define DKD_MIE_MEIE (1u << 11)
#define DKD_MIE_SCHED (1u << 16)
#define DKD_MIE_BUSERR (1u << 17)
#define DKD_VECTOR_STRIDE 64u

static inline volatile uint32_t *dkd_sysreg(uint32_t offset)
{
    return (volatile uint32_t *)(uintptr_t)(DKD_SYS_BASE + offset);
}

#endif
