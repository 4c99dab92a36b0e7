/* Mangawhai-FEC register map */
#ifndef MGW_REGS_H
#define MGW_REGS_H

/* Register offsets */
#define MGW_REG_ID            0x000u
#define MGW_REG_BUILD         0x004u
#define MGW_REG_CTRL          0x008u
#define MGW_REG_SCALE         0x00Cu
#define MGW_REG_WEIGHTS       0x010u
#define MGW_REG_THRESH        0x014u
#define MGW_REG_COMMIT        0x018u
#define MGW_REG_ITER56        0x01Cu
#define MGW_REG_ACT_CTRL      0x020u
#define MGW_REG_ACT_SCALE     0x024u
#define MGW_REG_ACT_WEIGHTS   0x028u
#define MGW_REG_ACT_THRESH    0x02Cu
#define MGW_REG_IRQ_STATUS    0x030u
#define MGW_REG_IRQ_ENABLE    0x034u
#define MGW_REG_SNAPSHOT      0x038u
#define MGW_REG_ACT_ITER56    0x03Cu
#define MGW_REG_COUNTER_BASE  0x040u
#define MGW_REG_COUNTER_LO(i) (MGW_REG_COUNTER_BASE + 8u * (unsigned)(i))
#define MGW_REG_COUNTER_HI(i) (MGW_REG_COUNTER_BASE + 8u * (unsigned)(i) + 4u)
#define MGW_REG_ENC_CTRL      0x100u

/* Identification */
#define MGW_ID_VALUE          0x4D475746u
#define MGW_BUILD_HARD        (1u << 0)
#define MGW_BUILD_LANES_SHIFT 8
#define MGW_BUILD_LANES_MASK  (0x1Fu << MGW_BUILD_LANES_SHIFT)
#define MGW_BUILD_VER_SHIFT   16
#define MGW_BUILD_VER_MASK    (0xFFFFu << MGW_BUILD_VER_SHIFT)

/* CTRL and ACT_CTRL */
#define MGW_CTRL_ITERS_SHIFT  0
#define MGW_CTRL_ITERS_MASK   (0x7u << MGW_CTRL_ITERS_SHIFT)
#define MGW_CTRL_STAIR        (1u << 3)
#define MGW_CTRL_WINDOW_SHIFT 4
#define MGW_CTRL_WINDOW_MASK  (0x7u << MGW_CTRL_WINDOW_SHIFT)
#define MGW_CTRL_MODE6        (1u << 7)
#define MGW_CTRL_ES           (1u << 8)
#define MGW_ITERS_MIN         1u
#define MGW_ITERS_MAX         4u
#define MGW_WINDOW_MAX        4u
#define MGW_ITERS_MAX_6       6u
#define MGW_WINDOW_MAX_6      6u

/* SCALE and ACT_SCALE */
#define MGW_SCALE_MASK        0xFFu
#define MGW_SCALE_FRAC_BITS   4

/* WEIGHTS and ACT_WEIGHTS, weight k in 1..4 */
#define MGW_WEIGHT_SHIFT(k)   (8 * ((k) - 1))
#define MGW_WEIGHT_MASK(k)    (0x1Fu << MGW_WEIGHT_SHIFT(k))

/* THRESH and ACT_THRESH, threshold k in 1..4 */
#define MGW_THRESH_SHIFT(k)   (8 * ((k) - 1))
#define MGW_THRESH_MASK(k)    (0x3Fu << MGW_THRESH_SHIFT(k))

/* ITER56 and ACT_ITER56 */
#define MGW_ITER56_W5_SHIFT   0
#define MGW_ITER56_W5_MASK    (0x1Fu << MGW_ITER56_W5_SHIFT)
#define MGW_ITER56_W6_SHIFT   8
#define MGW_ITER56_W6_MASK    (0x1Fu << MGW_ITER56_W6_SHIFT)
#define MGW_ITER56_T5_SHIFT   16
#define MGW_ITER56_T5_MASK    (0x3Fu << MGW_ITER56_T5_SHIFT)
#define MGW_ITER56_T6_SHIFT   24
#define MGW_ITER56_T6_MASK    (0x3Fu << MGW_ITER56_T6_SHIFT)

/* ENC_CTRL */
#define MGW_ENC_CTRL_STAIR    (1u << 0)

/* COMMIT and SNAPSHOT */
#define MGW_COMMIT_REQUEST    (1u << 0)
#define MGW_COMMIT_PENDING    (1u << 0)
#define MGW_SNAPSHOT_REQUEST  (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define MGW_IRQ_DROP          (1u << 0)
#define MGW_IRQ_FRAMING       (1u << 1)
#define MGW_IRQ_UNCORR        (1u << 2)
#define MGW_IRQ_SAT           (1u << 3)
#define MGW_IRQ_ENC_FRAMING   (1u << 4)
#define MGW_IRQ_CHAIN_BREAK   (1u << 5)
#define MGW_IRQ_ALL           0x3Fu

/* Counter indexes */
#define MGW_CNT_FRAMES_IN     0
#define MGW_CNT_DROP_SOF      1
#define MGW_CNT_DROP_DECODE   2
#define MGW_CNT_FRAMING_ERR   3
#define MGW_CNT_FRAMES_OUT    4
#define MGW_CNT_UNCORRECTABLE 5
#define MGW_CNT_CORR_ONES     6
#define MGW_CNT_CORR_ZEROS    7
#define MGW_CNT_ENC_FRAMES    16
#define MGW_CNT_ENC_FRAMING_ERR 17
#define MGW_CNT_FAIL_ITER5    18
#define MGW_CNT_FAIL_ITER6    19
#define MGW_CNT_VETO_ITER5    20
#define MGW_CNT_VETO_ITER6    21
#define MGW_CNT_CHAIN_BREAKS  22
#define MGW_CNT_DROP_EGRESS   23
#define MGW_COUNTERS          24

/* Failed and vetoed codewords of iteration k in 1..6; iterations 5 and 6 follow the encoder */
#define MGW_CNT_FAIL_ITER(k)  ((k) <= 4 ? 7 + (k) : 13 + (k))
#define MGW_CNT_VETO_ITER(k)  ((k) <= 4 ? 11 + (k) : 15 + (k))
#define MGW_COUNTER_HI_MASK   0xFFFFu
#define MGW_COUNTER_MAX       0xFFFFFFFFFFFFull

/* Status word, tuser[33:2] of the last output beat */
#define MGW_STS_SEQ_SHIFT     0
#define MGW_STS_SEQ_MASK      (0xFFFFu << MGW_STS_SEQ_SHIFT)
#define MGW_STS_HALVES_SHIFT  16
#define MGW_STS_HALVES_MASK   (0xFu << MGW_STS_HALVES_SHIFT)
#define MGW_STS_EARLY         (1u << 20)
#define MGW_STS_FAILS_SHIFT   21
#define MGW_STS_FAILS_MASK    (0x1FFu << MGW_STS_FAILS_SHIFT)
#define MGW_STS_UNCORR        (1u << 30)

/* Status word of a staircase block, where the fields at 16 to 20 and 31 differ */
#define MGW_STS_DECODES_SHIFT 16
#define MGW_STS_DECODES_MASK  (0xFu << MGW_STS_DECODES_SHIFT)
#define MGW_STS_CHAIN_START   (1u << 20)
#define MGW_STS_CHAIN_END     (1u << 31)

/* Reset values */
#define MGW_BUILD_VERSION     0x0003u
#define MGW_RST_BUILD_SOFT    0x00031000u
#define MGW_RST_BUILD_HARD    0x00031001u
#define MGW_RST_CTRL          0x00000144u
#define MGW_RST_SCALE         0x00000007u
#define MGW_RST_WEIGHTS       0x08060505u
#define MGW_RST_THRESH        0x0D0B0706u
#define MGW_RST_ITER56        0x0D0C0808u
#define MGW_RST_IRQ_ENABLE    0x00000000u
#define MGW_RST_ENC_CTRL      0x00000000u

/* Receive top windows */
#define MGW_RX_DEC_BASE       0x0000u
#define MGW_RX_DM_BASE        0x1000u

/* Demapper register offsets, within the demapper window */
#define MGW_DM_REG_ID         0x000u
#define MGW_DM_REG_BUILD      0x004u
#define MGW_DM_REG_CTRL       0x008u
#define MGW_DM_REG_COMMIT     0x00Cu
#define MGW_DM_REG_IRQ_STATUS 0x010u
#define MGW_DM_REG_IRQ_ENABLE 0x014u
#define MGW_DM_REG_SNAPSHOT   0x018u
#define MGW_DM_REG_COUNTER_BASE 0x020u
#define MGW_DM_REG_COUNTER_LO(i) (MGW_DM_REG_COUNTER_BASE + 8u * (unsigned)(i))
#define MGW_DM_REG_COUNTER_HI(i) (MGW_DM_REG_COUNTER_BASE + 8u * (unsigned)(i) + 4u)
#define MGW_DM_REG_MAG_BASE   0x040u
#define MGW_DM_REG_MAG(d, h)  (MGW_DM_REG_MAG_BASE + 8u * (unsigned)(d) + 4u * (unsigned)(h))
#define MGW_DM_REG_POINT_BASE 0x100u
#define MGW_DM_REG_POINT(i)   (MGW_DM_REG_POINT_BASE + 4u * (unsigned)(i))

/* Demapper identification */
#define MGW_DM_ID_VALUE       0x4D47444Du
#define MGW_DM_BUILD_HARD     (1u << 0)
#define MGW_DM_BUILD_VER_SHIFT 16
#define MGW_DM_BUILD_VER_MASK (0xFFFFu << MGW_DM_BUILD_VER_SHIFT)

/* DM_CTRL */
#define MGW_DM_CTRL_SHIFT_SHIFT 0
#define MGW_DM_CTRL_SHIFT_MASK (0xFu << MGW_DM_CTRL_SHIFT_SHIFT)
#define MGW_DM_CTRL_STAIR     (1u << 4)

/* DM_COMMIT and DM_SNAPSHOT */
#define MGW_DM_COMMIT_REQUEST (1u << 0)
#define MGW_DM_COMMIT_SYSTEM  (1u << 1)
#define MGW_DM_COMMIT_PENDING (1u << 0)
#define MGW_DM_COMMIT_PENDING_SYSTEM (1u << 1)
#define MGW_DM_COMMIT_VALID   (1u << 2)
#define MGW_DM_SNAPSHOT_REQUEST (1u << 0)

/* DM_IRQ_STATUS and DM_IRQ_ENABLE */
#define MGW_DM_IRQ_RESYNC     (1u << 0)
#define MGW_DM_IRQ_DISCARD    (1u << 1)
#define MGW_DM_IRQ_LLR_SAT    (1u << 2)
#define MGW_DM_IRQ_SAT        (1u << 3)
#define MGW_DM_IRQ_COMMIT     (1u << 4)
#define MGW_DM_IRQ_ALL        0x1Fu

/* DM_MAG(d, h): magnitude a(d, 4h + k) in byte lane k, dimension d 0 XI, 1 XQ, 2 YI, 3 YQ */
#define MGW_DM_DIMS           4
#define MGW_DM_MAGS           8
#define MGW_DM_MAG_SHIFT(k)   (8 * (k))
#define MGW_DM_MAG_MASK(k)    (0x3Fu << MGW_DM_MAG_SHIFT(k))
#define MGW_DM_MAG_MAX        0x3Fu

/* DM_POINT(i): index j(i, d) and sign s(i, d) of dimension d */
#define MGW_DM_POINTS         64
#define MGW_DM_POINT_INDEX_SHIFT(d) (4 * (d))
#define MGW_DM_POINT_INDEX_MASK(d) (0x7u << MGW_DM_POINT_INDEX_SHIFT(d))
#define MGW_DM_POINT_SIGN(d)  (1u << (4 * (d) + 3))
#define MGW_DM_POINT_MASK     0xFFFFu

/* Demapper counter indexes */
#define MGW_DM_CNT_GROUPS     0
#define MGW_DM_CNT_RESYNCS    1
#define MGW_DM_CNT_DISCARDED  2
#define MGW_DM_CNT_SAT_LLRS   3
#define MGW_DM_COUNTERS       4

#endif
