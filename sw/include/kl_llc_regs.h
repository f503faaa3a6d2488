/* Kithara-LLC registers */

#ifndef KL_LLC_REGS_H
#define KL_LLC_REGS_H

/* Identification values */
#define KL_REG_ID_VALUE             0x4B4C4C43u
#define KL_REG_VERSION_VALUE        0x00010002u

/* Global registers, byte offsets */
#define KL_REG_ID                   0x0000u
#define KL_REG_VERSION              0x0004u
#define KL_REG_BUILD                0x0008u
#define KL_REG_INIT_STATUS          0x0010u
#define KL_REG_IRQ_STATUS           0x0020u
#define KL_REG_IRQ_ENABLE           0x0024u
#define KL_REG_STASH_CLASS          0x0030u
#define KL_REG_EPOCH_LOG2           0x0034u
#define KL_REG_SCRUB_CTRL           0x0038u
#define KL_REG_SCRUB_INTERVAL       0x003Cu

/* Class tables */
#define KL_REG_WAY_MASK_BASE        0x0040u
#define KL_REG_QUOTA_BASE           0x0080u
#define KL_REG_MBW_BASE             0x00C0u
#define KL_REG_CLASS_STRIDE         4u
#define KL_REG_WAY_MASK(c)          (KL_REG_WAY_MASK_BASE + (c) * KL_REG_CLASS_STRIDE)
#define KL_REG_QUOTA(c)             (KL_REG_QUOTA_BASE + (c) * KL_REG_CLASS_STRIDE)
#define KL_REG_MBW(c)               (KL_REG_MBW_BASE + (c) * KL_REG_CLASS_STRIDE)

/* Maintenance */
#define KL_REG_MNT_CTRL             0x0100u
#define KL_REG_MNT_STATUS           0x0104u
#define KL_REG_MNT_SETWAY           0x0108u
#define KL_REG_MNT_START_LO         0x0110u
#define KL_REG_MNT_START_HI         0x0114u
#define KL_REG_MNT_END_LO           0x0118u
#define KL_REG_MNT_END_HI           0x011Cu

/* Per-slice windows */
#define KL_REG_SLICE_BASE           0x1000u
#define KL_REG_SLICE_STRIDE         0x0400u
#define KL_REG_SLICE_WORDS          256u
#define KL_SLICE_REG(s, w)          (KL_REG_SLICE_BASE + (s) * KL_REG_SLICE_STRIDE + (w) * 4u)

/* REG_BUILD fields */
#define KL_BUILD_SLICES(v)          ((v) & 0xFFu)
#define KL_BUILD_WAYS(v)            (((v) >> 8) & 0xFFu)
#define KL_BUILD_CORES(v)           (((v) >> 16) & 0xFFu)
#define KL_BUILD_SETS_LOG2(v)       (((v) >> 24) & 0xFFu)

/* REG_INIT_STATUS fields */
#define KL_INIT_SLICE(s)            (1u << (s))
#define KL_INIT_ALL                 (1u << 31)

/* REG_IRQ_STATUS and REG_IRQ_ENABLE bits */
#define KL_IRQ_INIT_DONE            (1u << 0)
#define KL_IRQ_MNT_DONE             (1u << 1)
#define KL_IRQ_ERR                  (1u << 2)

/* Configuration ranges and reset values */
#define KL_QUOTA_MIN                1u
#define KL_QUOTA_MAX                61u
#define KL_QUOTA_RESET              61u
#define KL_EPOCH_LOG2_MIN           10u
#define KL_EPOCH_LOG2_MAX           16u
#define KL_EPOCH_LOG2_RESET         12u
#define KL_STASH_CLASS_RESET        0u
#define KL_SCRUB_INTERVAL_RESET     0x0400u

/* REG_MBW fields */
#define KL_MBW_RATE(v)              ((v) & 0xFFu)
#define KL_MBW_BURST(v)             (((v) >> 8) & 0x3Fu)
#define KL_MBW_EN                   (1u << 16)
#define KL_MBW(en, burst, rate) \
  (((rate) & 0xFFu) | (((burst) & 0x3Fu) << 8) | ((en) ? KL_MBW_EN : 0u))
#define KL_MBW_RESET                0x00003FFFu

/* REG_SCRUB_CTRL bits */
#define KL_SCRUB_ENABLE             (1u << 0)

/* REG_MNT_CTRL fields */
#define KL_MNT_OP_CLEAN             1u
#define KL_MNT_OP_INV               2u
#define KL_MNT_OP_CLEAN_INV         3u
#define KL_MNT_SCOPE_SETWAY         0u
#define KL_MNT_SCOPE_ALL            1u
#define KL_MNT_SCOPE_RANGE          2u
#define KL_MNT_CTRL(op, scope)      ((op) | ((scope) << 2))
#define KL_MNT_START                (1u << 31)

/* REG_MNT_STATUS bits */
#define KL_MNT_BUSY                 (1u << 0)
#define KL_MNT_DONE                 (1u << 1)

/* REG_MNT_SETWAY fields */
#define KL_MNT_SETWAY(slice, set, way) \
  (((set) & 0xFFFFu) | (((way) & 0xFu) << 16) | (((slice) & 0x7u) << 24))

/* Slice window, word indices */
#define KL_SREG_LOOKUPS             0x00u
#define KL_SREG_HITS                0x01u
#define KL_SREG_MISSES              0x02u
#define KL_SREG_FILLS               0x03u
#define KL_SREG_EVICTIONS           0x04u
#define KL_SREG_WRITEBACKS          0x05u
#define KL_SREG_SNOOPS              0x06u
#define KL_SREG_BACKINV             0x07u
#define KL_SREG_ESCAPE              0x08u
#define KL_SREG_WINNERS             0x09u
#define KL_SREG_ATOMICS             0x0Au
#define KL_SREG_ATOMIC_ERRORS       0x0Bu
#define KL_SREG_CNT_CLEAR           0x0Fu
#define KL_SREG_OCC(c)              (0x10u + (c))
#define KL_SREG_CLS_HITS(c)         (0x20u + (c))
#define KL_SREG_CLS_MISSES(c)       (0x30u + (c))
#define KL_SREG_ERR_INFO            0x40u
#define KL_SREG_ERR_LOC             0x41u
#define KL_SREG_ERR_LINE_LO         0x42u
#define KL_SREG_ERR_LINE_HI         0x43u
#define KL_SREG_ERR_CNT(type)       (0x48u + (type) - 1u)
#define KL_SREG_ERR_CLEAR           0x5Fu
#define KL_SREG_MBW_RD(c)           (0x60u + (c))
#define KL_SREG_MBW_WR(c)           (0x70u + (c))
#define KL_SREG_MBW_HELD(c)         (0x80u + (c))

/* SREG_ESCAPE and SREG_WINNERS fields */
#define KL_ESCAPE_POINT(v, i)       (((v) >> (4 * (i))) & 0xFu)
#define KL_WINNER(v, c)             (((v) >> (2 * (c))) & 0x3u)

/* SREG_ERR_INFO and SREG_ERR_LOC fields */
#define KL_ERR_TYPE(v)              ((v) & 0xFu)
#define KL_ERR_SYNDROME(v)          (((v) >> 8) & 0xFFu)
#define KL_ERR_OVERFLOW             (1u << 31)
#define KL_ERR_SET(v)               ((v) & 0xFFFFu)
#define KL_ERR_WAY(v)               (((v) >> 16) & 0xFu)

/* Error types */
#define KL_ERR_NONE                 0u
#define KL_ERR_TAG_CE               1u
#define KL_ERR_TAG_UE               2u
#define KL_ERR_TAG_HARD             3u
#define KL_ERR_DATA_CE              4u
#define KL_ERR_DATA_UE              5u
#define KL_ERR_MEM_RD               6u
#define KL_ERR_MEM_WR               7u
#define KL_ERR_PROTOCOL             8u
#define KL_ERR_REPL_PARITY          9u

/* Protocol error syndrome */
#define KL_PERR_KIND(syn)           ((syn) & 0xFu)
#define KL_PERR_CORE(syn)           (((syn) >> 4) & 0xFu)
#define KL_PERR_REQ_OPCODE          1u
#define KL_PERR_COMP_ACK            2u
#define KL_PERR_SNP_RESP            3u
#define KL_PERR_DAT_UP              4u
#define KL_PERR_SLICE_ID            5u
#define KL_PERR_AT_OPERAND          6u

/* Tag error syndrome: the raw entry read as valid and dirty */
#define KL_TERR_DIRTY               (1u << 7)

#endif
