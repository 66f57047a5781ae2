#ifndef ZAM_REGS_H
#define ZAM_REGS_H

/* Register offsets */
#define ZAM_ID                      0x000u
#define ZAM_CTRL                    0x004u
#define ZAM_STATUS                  0x008u
#define ZAM_IRQ_STATUS              0x010u
#define ZAM_IRQ_ENABLE              0x014u
#define ZAM_ERRLOG_INFO             0x020u
#define ZAM_ERRLOG_ADDR_LO          0x024u
#define ZAM_ERRLOG_ADDR_HI          0x028u
#define ZAM_ERRLOG_CLEAR            0x02Cu
#define ZAM_ERRLOG_OVERFLOW         0x030u
#define ZAM_CNT_ECC_SINGLE          0x034u
#define ZAM_CNT_ILLEGAL             0x038u
#define ZAM_CNT_BARRIER_ERR         0x03Cu
#define ZAM_CNT_WATCH_FULL          0x040u
#define ZAM_ECC_INJECT              0x050u
#define ZAM_BARRIER_CLEAR           0x060u
#define ZAM_PERF_CLEAR              0x070u
#define ZAM_PERF_OPS                0x080u
#define ZAM_PERF_PASSES             0x084u
#define ZAM_PERF_MERGED             0x088u
#define ZAM_PERF_FILLS              0x08Cu
#define ZAM_PERF_WRITE_BACKS        0x090u
#define ZAM_PERF_RECALLS            0x094u
#define ZAM_PERF_WAKES              0x098u
#define ZAM_PERF_RELEASES           0x09Cu
#define ZAM_PERF_SET_FULL_HOLD      0x0A0u

/* Reset values */
#define ZAM_ID_VALUE                0x5A414D01u
#define ZAM_CTRL_RESET              0x00000001u
#define ZAM_STATUS_RESET            0x00000001u
#define ZAM_IRQ_ENABLE_RESET        0x00000001u

/* CTRL */
#define ZAM_CTRL_MERGE_EN           (1u << 0)

/* STATUS */
#define ZAM_STATUS_IDLE             (1u << 0)
#define ZAM_STATUS_USED_SHIFT       8
#define ZAM_STATUS_USED_MASK        (0x7Fu << ZAM_STATUS_USED_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define ZAM_IRQ_ECC_DOUBLE          (1u << 0)
#define ZAM_IRQ_POISON              (1u << 1)
#define ZAM_IRQ_ILLEGAL             (1u << 2)
#define ZAM_IRQ_BARRIER             (1u << 3)
#define ZAM_IRQ_ECC_SINGLE          (1u << 4)
#define ZAM_IRQ_WATCH_FULL          (1u << 5)
#define ZAM_IRQ_ALL                 0x3Fu

/* ERRLOG_INFO */
#define ZAM_ERRLOG_VALID            (1u << 31)
#define ZAM_ERRLOG_KIND_SHIFT       0
#define ZAM_ERRLOG_KIND_MASK        (0x7u << ZAM_ERRLOG_KIND_SHIFT)
#define ZAM_ERRLOG_WORD_SHIFT       8
#define ZAM_ERRLOG_WORD_MASK        (0x7u << ZAM_ERRLOG_WORD_SHIFT)
#define ZAM_ERRLOG_SYNDROME_SHIFT   16
#define ZAM_ERRLOG_SYNDROME_MASK    (0xFFu << ZAM_ERRLOG_SYNDROME_SHIFT)
#define ZAM_ERRLOG_ADDR_HI_MASK     0x3FFu

/* Error kinds in ERRLOG_INFO */
#define ZAM_ERR_ECC_DOUBLE          0u
#define ZAM_ERR_POISON              1u
#define ZAM_ERR_ILLEGAL             2u
#define ZAM_ERR_BARRIER             3u
#define ZAM_ERR_ECC_SINGLE          4u
#define ZAM_ERR_WATCH_FULL          5u

/* ERRLOG_CLEAR */
#define ZAM_ERRLOG_CLEAR_GO         (1u << 0)

/* ECC_INJECT */
#define ZAM_ECC_INJECT_ARM          (1u << 0)
#define ZAM_ECC_INJECT_DOUBLE       (1u << 1)
#define ZAM_ECC_INJECT_BIT_SHIFT    8
#define ZAM_ECC_INJECT_BIT_MASK     (0x7Fu << ZAM_ECC_INJECT_BIT_SHIFT)

/* BARRIER_CLEAR */
#define ZAM_BARRIER_CLEAR_GO        (1u << 31)
#define ZAM_BARRIER_CLEAR_ID_MASK   0xFFu

/* PERF_CLEAR */
#define ZAM_PERF_CLEAR_GO           (1u << 0)

#endif
