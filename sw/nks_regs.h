/* Nooksack-BPL register map, as doc/interface.rst defines it. */
#ifndef NKS_REGS_H
#define NKS_REGS_H

#include <stdint.h>

/* REGISTER ADDRESSES */
#define NKS_ID                  0x0000u
#define NKS_CTRL                0x0004u
#define NKS_STATUS              0x0008u
#define NKS_IRQ_STATUS          0x000Cu
#define NKS_IRQ_ENABLE          0x0010u
#define NKS_STATION             0x0014u
#define NKS_RX_CFG              0x0018u
#define NKS_ROBO_GI             0x001Cu
#define NKS_TX_ABORT            0x0020u
#define NKS_TX_QUEUE            0x0024u
#define NKS_MISSED_COUNT        0x0030u
#define NKS_DROPPED_COUNT       0x0034u
#define NKS_FC_FAIL_COUNT       0x0038u
#define NKS_PB_LEN_ERR_COUNT    0x003Cu
#define NKS_ORPHAN_COUNT        0x0040u
#define NKS_VERSION             0x0044u
#define NKS_RIFS                0x0100u
#define NKS_CIFS                0x0104u
#define NKS_EIFS                0x0108u
#define NKS_BIFS                0x010Cu
#define NKS_RESP_WAIT           0x0110u
#define NKS_LFSR_SEED           0x0114u
#define NKS_LINE_CFG            0x0118u
#define NKS_LINE_PERIOD         0x011Cu
#define NKS_BACKOFF(p, b)       (0x0140u + 16u * (uint32_t)(p) + 4u * (uint32_t)(b))
#define NKS_BACKOFF_STATE(p)    (0x0180u + 4u * (uint32_t)(p))
#define NKS_ACCESS_REGION(n)    (0x0200u + 4u * (uint32_t)(n))
#define NKS_TM_REGION(n)        (0x0280u + 4u * (uint32_t)(n))
#define NKS_TM_COMMIT           0x0300u
#define NKS_TM_STAGE_CFG        0x0304u
#define NKS_BAND_STAGE          0x0308u
#define NKS_MASK_INFO           0x030Cu
#define NKS_MAP_INFO_A(n)       (0x0400u + 8u * (uint32_t)(n))
#define NKS_MAP_INFO_B(n)       (0x0404u + 8u * (uint32_t)(n))
#define NKS_TME_CTRL            0x0500u
#define NKS_TME_MARGIN          0x0504u
#define NKS_TME_THRESH(i)       (0x0508u + 4u * (uint32_t)(i))
#define NKS_TME_CMD             0x0518u
#define NKS_TME_STATUS          0x051Cu
#define NKS_TME_READ            0x0520u
#define NKS_TME_CODES           0x0524u
#define NKS_TME_SNR0            0x0528u
#define NKS_TME_SNR1            0x052Cu
#define NKS_TME_REGION_A(r)     (0x0580u + 16u * (uint32_t)(r))
#define NKS_TME_REGION_B(r)     (0x0584u + 16u * (uint32_t)(r))
#define NKS_TME_REGION_C(r)     (0x0588u + 16u * (uint32_t)(r))
#define NKS_TM_STAGE(w)         (0x1000u + 4u * (uint32_t)(w))
#define NKS_MASK_STAGE(w)       (0x1400u + 4u * (uint32_t)(w))

#define NKS_ID_VALUE            0x4E4B5301u
#define NKS_VERSION_VALUE       0x00000100u
#define NKS_VERSION_MAJOR(v)    (((v) >> 8) & 0xFFu)
#define NKS_VERSION_MINOR(v)    ((v) & 0xFFu)
#define NKS_TX_QUEUE_COUNT(v)   ((v) & 0x3Fu)
#define NKS_TX_QUEUE_HEAD(v)    (((v) >> 8) & 0xFFu)
#define NKS_MASK_INFO_USED(v)   ((v) & 0x7FFu)
#define NKS_MASK_INFO_BAND(v)   (((v) >> 16) & 0x1u)
#define NKS_TM_STAGE_WORDS      256u
#define NKS_MASK_STAGE_WORDS    64u
#define NKS_NUM_MAPS            16u
#define NKS_NUM_ACCESS_REGIONS  16u
#define NKS_NUM_TM_REGIONS      8u
#define NKS_AU_CYCLES           4096u

/* CTRL */
#define NKS_CTRL_TX_EN          (1u << 0)
#define NKS_CTRL_RX_EN          (1u << 1)
#define NKS_CTRL_AUTO_SACK      (1u << 2)

/* STATUS */
#define NKS_STATUS_LINE_LOCKED  (1u << 0)
#define NKS_STATUS_LINE_FREE    (1u << 1)
#define NKS_STATUS_TX_BUSY      (1u << 2)
#define NKS_STATUS_RX_BUSY      (1u << 3)
#define NKS_STATUS_COMMIT_PEND  (1u << 4)
#define NKS_STATUS_RESERVED_TM  (1u << 5)
#define NKS_STATUS_PREAMBLE_READY (1u << 6)
#define NKS_STATUS_TXQ(v)       (((v) >> 8) & 0x3Fu)

/* RX_CFG */
#define NKS_RX_CFG_ITER(n)      ((uint32_t)(n) & 0x1Fu)
#define NKS_RX_CFG_EARLY_STOP   (1u << 8)

/* IRQ_STATUS and IRQ_ENABLE */
#define NKS_IRQ_TX_STATUS       (1u << 0)
#define NKS_IRQ_RX_FC           (1u << 1)
#define NKS_IRQ_RX_PB           (1u << 2)
#define NKS_IRQ_COMMIT_DONE     (1u << 3)
#define NKS_IRQ_COMMIT_REFUSED  (1u << 4)
#define NKS_IRQ_MISSED          (1u << 5)
#define NKS_IRQ_LINE_LOST       (1u << 6)
#define NKS_IRQ_LEN_ERR         (1u << 7)
#define NKS_IRQ_UNDERRUN        (1u << 8)
#define NKS_IRQ_TME_DONE        (1u << 9)
#define NKS_IRQ_TME_FULL        (1u << 10)

/* BACKOFF */
#define NKS_BACKOFF_CW(v)       ((uint32_t)(v) & 0xFFu)
#define NKS_BACKOFF_DC(v)       (((uint32_t)(v) & 0xFu) << 8)

/* BACKOFF_STATE, fields of a read value */
#define NKS_BOS_BPC(v)          ((uint32_t)(v) & 0x3u)
#define NKS_BOS_DEFERRAL(v)     (((uint32_t)(v) >> 4) & 0xFu)
#define NKS_BOS_COUNT(v)        (((uint32_t)(v) >> 8) & 0xFFu)
#define NKS_BOS_HELD            (1u << 16)

/* ACCESS_REGION */
#define NKS_AR_START(au)        ((uint32_t)(au) & 0xFFFu)
#define NKS_AR_KIND(k)          (((uint32_t)(k) & 0x3u) << 12)
#define NKS_AR_LINK(l)          (((uint32_t)(l) & 0xFFu) << 16)
#define NKS_AR_VALID            (1u << 31)
#define NKS_AR_BEACON           0u
#define NKS_AR_CSMA             1u
#define NKS_AR_TDMA             2u
#define NKS_AR_STAY_OUT         3u

/* TM_REGION */
#define NKS_TMR_START(au)       ((uint32_t)(au) & 0xFFFu)
#define NKS_TMR_MAP(m)          (((uint32_t)(m) & 0xFu) << 16)
#define NKS_TMR_VALID           (1u << 31)

/* TM_COMMIT */
#define NKS_COMMIT_MAP(m)       ((uint32_t)(m) & 0xFu)
#define NKS_COMMIT_MASK         (1u << 8)
#define NKS_COMMIT_REFUSED      (1u << 30)
#define NKS_COMMIT_PENDING      (1u << 31)

/* Limits of a mask commit: used carriers, kept SYNCP carriers 8m (m = 10 to
   153), and usable probe carriers (SYNCP carriers m, m - 1 and m - 2 kept) */
#define NKS_MIN_USED_CARRIERS   128u
#define NKS_SYNCP_MIN           18u
#define NKS_PROBE_FLOOR         16u

/* TM_STAGE_CFG and MAP_INFO */
#define NKS_RATE_1_2            0u
#define NKS_RATE_16_21          1u
#define NKS_RATE_8_9            2u
#define NKS_STAGE_RATE(r)       ((uint32_t)(r) & 0x3u)
#define NKS_STAGE_GI(gi)        (((uint32_t)(gi) & 0x1FFFu) << 16)
#define NKS_MAP_BITS(v)         ((v) & 0x7FFFu)
#define NKS_MAP_RESERVED(v)     (((v) >> 15) & 0x1u)
#define NKS_MAP_CARRIERS(v)     (((v) >> 16) & 0x7FFu)
#define NKS_MAP_RATE(v)         ((v) & 0x3u)
#define NKS_MAP_GI(v)           (((v) >> 16) & 0x1FFFu)
#define NKS_MAP_VALID(v)        (((v) >> 31) & 0x1u)

/* TONE-MAP ESTIMATOR */
#define NKS_TME_ENABLE          (1u << 0)
#define NKS_TME_AVERAGE_LOG2(k) (((uint32_t)(k) & 0x7u) << 4)
#define NKS_TME_RATES(m)        (((uint32_t)(m) & 0x7u) << 8)
#define NKS_TME_REGIONS(m)      (((uint32_t)(m) & 0xFFu) << 16)
#define NKS_TME_MARGIN_SET(m, o1, o2) \
  (((uint32_t)(m) & 0xFFu) | (((uint32_t)(o1) & 0xFFu) << 8) | (((uint32_t)(o2) & 0xFFu) << 16))
#define NKS_TME_THRESH_SET(lo, hi) (((uint32_t)(lo) & 0x1FFu) | (((uint32_t)(hi) & 0x1FFu) << 16))
#define NKS_TME_CLEAR           0u
#define NKS_TME_EVALUATE        1u
#define NKS_TME_CMD_SET(kind, regions) (((uint32_t)(kind) & 0x1u) | (((uint32_t)(regions) & 0xFFu) << 8))
#define NKS_TME_BUSY            (1u << 0)
#define NKS_TME_READ_PENDING    (1u << 1)
#define NKS_TME_CMD_BUSY        (1u << 31)
#define NKS_TME_READ_REQ_PENDING (1u << 31)
#define NKS_TME_FULL(v, r)      (((v) >> (8 + (r))) & 0x1u)
#define NKS_TME_EVALUATED(v, r) (((v) >> (16 + (r))) & 0x1u)
#define NKS_TME_READ_SET(r, g)  (((uint32_t)(r) & 0x7u) | (((uint32_t)(g) & 0x1FFu) << 16))
#define NKS_TME_CODE(v, k)      (((v) >> (4 * (k))) & 0xFu)
#define NKS_TME_SEEN(v, k)      (((v) >> (16 + (k))) & 0x1u)
#define NKS_TME_CODES_RATE(v)   (((v) >> 20) & 0x3u)
#define NKS_TME_SEQUENCE_A(v)   (((v) >> 16) & 0xFFu)
#define NKS_TME_SEQUENCE_C(v)   (((v) >> 24) & 0xFFu)
#define NKS_TME_SNR_LO(v)       ((v) & 0x1FFu)
#define NKS_TME_SNR_HI(v)       (((v) >> 16) & 0x1FFu)
#define NKS_TME_COUNT(v)        ((v) & 0xFFu)
#define NKS_TME_IS_FULL(v)      (((v) >> 8) & 0x1u)
#define NKS_TME_IS_EVALUATED(v) (((v) >> 9) & 0x1u)
#define NKS_TME_RATE(v)         (((v) >> 10) & 0x3u)
#define NKS_TME_BAND(v)         (((v) >> 12) & 0x1u)
#define NKS_TME_BAND_REFUSED(v) (((v) >> 13) & 0x1u)
#define NKS_TME_BITS(v)         ((v) & 0x7FFFu)
#define NKS_TME_CARRIERS(v)     (((v) >> 16) & 0xFFFu)
#define NKS_TME_SNR_SUM(v)      ((v) & 0xFFFFFu)
#define NKS_NUM_TME_REGIONS     8u

/* TONE-MAP CODES */
#define NKS_TM_ZERO             0u
#define NKS_TM_BPSK             1u
#define NKS_TM_QPSK             2u
#define NKS_TM_8QAM             3u
#define NKS_TM_16QAM            4u
#define NKS_TM_64QAM            5u
#define NKS_TM_256QAM           6u
#define NKS_TM_1024QAM          7u
#define NKS_TM_4096QAM          8u

/* TX DESCRIPTOR, WORD 0 */
#define NKS_DESC_TAG(t)         ((uint32_t)(t) & 0xFFu)
#define NKS_DESC_TYPE(t)        (((uint32_t)(t) & 0x3u) << 8)
#define NKS_DESC_PB_SIZE(s)     (((uint32_t)(s) & 0x3u) << 10)
#define NKS_DESC_ROBO(r)        (((uint32_t)(r) & 0x3u) << 12)
#define NKS_DESC_MAP(m)         (((uint32_t)(m) & 0xFu) << 14)
#define NKS_DESC_COUNT(n)       (((uint32_t)(n) & 0x3Fu) << 18)
#define NKS_DESC_PRIORITY(p)    (((uint32_t)(p) & 0x3u) << 24)
#define NKS_DESC_RESPONSE       (1u << 26)
#define NKS_DESC_TDMA           (1u << 27)
#define NKS_DESC_REGION_MAP     (1u << 28)
#define NKS_FRAME_DATA          0u
#define NKS_FRAME_SOUND         2u
#define NKS_FRAME_BEACON        3u
#define NKS_PB_136              1u
#define NKS_PB_520              2u
#define NKS_ROBO_OFF            0u
#define NKS_ROBO_MINI           1u
#define NKS_ROBO_STD            2u
#define NKS_ROBO_HS             3u

/* TX DESCRIPTOR, WORD 1 */
#define NKS_DESC_DEST(d)        ((uint32_t)(d) & 0xFFu)
#define NKS_DESC_LINK(l)        (((uint32_t)(l) & 0xFFu) << 8)

/* PB BODY LENGTHS IN WORDS */
#define NKS_PB136_WORDS         33u
#define NKS_PB520_WORDS         129u

/* RX FC STREAM RECORDS */
#define NKS_REC_KIND(v)         ((v) & 0xFu)
#define NKS_REC_FC              1u
#define NKS_REC_TX_STATUS       2u
#define NKS_REC_FC_PASS         (1u << 4)
#define NKS_REC_FC_ADMITTED     (1u << 5)
#define NKS_REC_FC_MISSED       (1u << 6)
#define NKS_REC_TX_TAG(v)       (((v) >> 8) & 0xFFu)
#define NKS_REC_TX_RESULT(v)    (((v) >> 16) & 0x3u)
#define NKS_REC_TX_ACKED        (1u << 18)
#define NKS_REC_TX_COLLIDED     (1u << 19)
#define NKS_REC_TX_LATE_CUT     (1u << 20)
#define NKS_TX_SENT             0u
#define NKS_TX_UNDERRUN         1u
#define NKS_TX_REJECTED         2u
#define NKS_TX_ABORTED          3u

/* RX PB STATUS BEAT */
#define NKS_PBS_FRAME(v)        ((v) & 0xFFu)
#define NKS_PBS_INDEX(v)        (((v) >> 8) & 0x1Fu)
#define NKS_PBS_RESULT(v)       (((v) >> 13) & 0x3u)
#define NKS_PBS_ITERATIONS(v)   (((v) >> 15) & 0x1Fu)
#define NKS_PBS_MEAN_LLR(v)     (((v) >> 20) & 0xFFu)
#define NKS_PB_PASS             0u
#define NKS_PB_FAIL             1u
#define NKS_PB_DROPPED          2u
#define NKS_PB_SHORT            3u

#endif
