/* Register map of the hx_detector block. */
#ifndef HX_DETECTOR_REGS_H
#define HX_DETECTOR_REGS_H

/* OFFSETS */
#define HX_ID               0x000u
#define HX_CTRL             0x004u
#define HX_STATUS           0x008u
#define HX_IRQ_STATUS       0x00Cu
#define HX_IRQ_ENABLE       0x010u
#define HX_SET_LOCK         0x014u
#define HX_REFUSED          0x018u
#define HX_COMMIT           0x01Cu
#define HX_STG_SHAPE        0x020u
#define HX_STG_MOD          0x024u
#define HX_STG_K            0x028u
#define HX_STG_KGAMMA       0x02Cu
#define HX_STG_KAPPA        0x030u
#define HX_STG_LTV          0x034u
#define HX_STG_HTV          0x038u
#define HX_STG_LLR          0x03Cu
#define HX_CNT_JOBS         0x040u
#define HX_CNT_VECTORS      0x044u
#define HX_CNT_ERRORS       0x048u
#define HX_CNT_NODES_LO     0x04Cu
#define HX_CNT_NODES_HI     0x050u
#define HX_CNT_KSUM_LO      0x054u
#define HX_CNT_KSUM_HI      0x058u
#define HX_CNT_KDEC         0x05Cu
#define HX_ERRLOG_STATUS    0x060u
#define HX_ERRLOG_POP       0x064u
#define HX_SET_BASE(s)      (0x100u + 0x20u * (unsigned)(s))
#define HX_SET_SHAPE(s)     (HX_SET_BASE(s) + 0x00u)
#define HX_SET_MOD(s)       (HX_SET_BASE(s) + 0x04u)
#define HX_SET_K(s)         (HX_SET_BASE(s) + 0x08u)
#define HX_SET_KGAMMA(s)    (HX_SET_BASE(s) + 0x0Cu)
#define HX_SET_KAPPA(s)     (HX_SET_BASE(s) + 0x10u)
#define HX_SET_LTV(s)       (HX_SET_BASE(s) + 0x14u)
#define HX_SET_HTV(s)       (HX_SET_BASE(s) + 0x18u)
#define HX_SET_LLR(s)       (HX_SET_BASE(s) + 0x1Cu)

#define HX_ID_VALUE         0x48580102u

/* ID */
#define HX_ID_NAME(v)       (((v) >> 16) & 0xFFFFu)
#define HX_ID_MAJOR(v)      (((v) >> 8) & 0xFFu)
#define HX_ID_MINOR(v)      ((v) & 0xFFu)

/* CTRL */
#define HX_CTRL_IN_EN       (1u << 0)
#define HX_CTRL_CNT_CLR     (1u << 1)

/* STATUS */
#define HX_STATUS_BUSY      (1u << 0)
#define HX_STATUS_JOBS(v)   (((v) >> 8) & 0xFFu)

/* IRQ_STATUS and IRQ_ENABLE */
#define HX_IRQ_ERR          (1u << 0)
#define HX_IRQ_REFUSED      (1u << 1)
#define HX_IRQ_LOG_OVF      (1u << 2)
#define HX_IRQ_DONE         (1u << 3)

/* SHAPE */
#define HX_SHAPE_ENABLE         (1u << 0)
#define HX_SHAPE_STREAMS(n)     (((unsigned)(n) & 0xFu) << 4)
#define HX_SHAPE_ANTENNAS(m)    (((unsigned)(m) & 0xFu) << 8)
#define HX_SHAPE_KPOL(p)        (((unsigned)(p) & 0x3u) << 12)
#define HX_SHAPE_SIC            (1u << 16)
#define HX_SHAPE_REPORT         (1u << 17)
#define HX_SHAPE_PRIOR          (1u << 18)
#define HX_SHAPE_EXTRINSIC      (1u << 19)

#define HX_KPOL_FIXED       0u
#define HX_KPOL_CHANNEL     1u
#define HX_KPOL_GAMMA       2u
#define HX_KPOL_MIN         3u

/* MOD */
#define HX_MOD_QPSK         0u
#define HX_MOD_16QAM        1u
#define HX_MOD_64QAM        2u
#define HX_MOD_256QAM       3u
#define HX_MOD_1024QAM      4u
#define HX_MOD_FIELD(i, m)  (((unsigned)(m) & 0x7u) << (3u * (unsigned)(i)))

/* K and KGAMMA */
#define HX_K_FIELD0(k)      ((unsigned)(k) & 0x1Fu)
#define HX_K_FIELD1(k)      (((unsigned)(k) & 0x1Fu) << 8)
#define HX_K_FIELD2(k)      (((unsigned)(k) & 0x1Fu) << 16)

/* LLR */
#define HX_LLR_SCALE(s)     ((unsigned)(s) & 0xFFu)
#define HX_LLR_CLIP(c)      (((unsigned)(c) & 0x7Fu) << 8)

/* ERRLOG_POP */
#define HX_ERRLOG_VALID(v)  ((v) & 1u)
#define HX_ERRLOG_STATUS_OF(v) (((v) >> 1) & 0xFu)
#define HX_ERRLOG_TAG(v)    (((v) >> 5) & 0xFFu)
#define HX_ERRLOG_SET(v)    (((v) >> 13) & 0x7u)
#define HX_ERRLOG_GROUP(v)  (((v) >> 16) & 0xFFFFu)

/* JOB STATUS CODES */
#define HX_ST_OK            0u
#define HX_ST_TRUNCATED     1u
#define HX_ST_OVERLONG      2u
#define HX_ST_DISABLED      3u
#define HX_ST_COUNT         4u
#define HX_ST_RESERVED      5u
#define HX_ST_SHAPE         6u
#define HX_ST_SHORT         7u

/* STATUS BEAT, bits of the first 32-bit word */
#define HX_STB_CLAMPED      (1u << 12)
#define HX_STB_PRIOR_CUT    (1u << 13)

#endif
