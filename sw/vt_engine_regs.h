#ifndef VT_ENGINE_REGS_H
#define VT_ENGINE_REGS_H

/* ADDRESS MAP */
#define VT_CSR_BASE                 0x00000u
#define VT_AN_BASE                  0x01000u
#define VT_STREAM_BASE              0x08000u
#define VT_STREAM_STRIDE            128u
#define VT_STREAM_COUNT             256u
#define VT_STREAM_EXT_BASE          0x10000u
#define VT_TPL_BASE                 0x20000u
#define VT_TPL_SIZE                 0x20000u
#define VT_RESULT_BASE              0x40000u
#define VT_RESULT_STRIDE            128u
#define VT_RESULT_COUNT             1024u
#define VT_CNT_BASE                 0x00400u
#define VT_CNT_STRIDE               8u
#define VT_CNT_COUNT                16u

#define VT_STREAM_ADDR(s, w)        (VT_STREAM_BASE + (s) * VT_STREAM_STRIDE + (w) * 4u)
#define VT_STREAM_EXT_ADDR(s, w)    (VT_STREAM_EXT_BASE + (s) * VT_STREAM_STRIDE + (w) * 4u)
#define VT_RESULT_ADDR(s, w)        (VT_RESULT_BASE + (s) * VT_RESULT_STRIDE + (w) * 4u)
#define VT_LAT_HIST_BASE            0x60000u
#define VT_LAT_HIST_STRIDE          128u
#define VT_LAT_HIST_BINS            16u
#define VT_LAT_HIST_LO_ADDR(s, b)   (VT_LAT_HIST_BASE + (s) * VT_LAT_HIST_STRIDE + (b) * 8u)
#define VT_LAT_HIST_HI_ADDR(s, b)   (VT_LAT_HIST_BASE + (s) * VT_LAT_HIST_STRIDE + (b) * 8u + 4u)
#define VT_LAT_HIST_HI_MASK         0x000000FFu
#define VT_TPL_ADDR(byte)           (VT_TPL_BASE + ((byte) & ~3u))
#define VT_CNT_LO_ADDR(i)           (VT_CNT_BASE + (i) * VT_CNT_STRIDE)
#define VT_CNT_HI_ADDR(i)           (VT_CNT_BASE + (i) * VT_CNT_STRIDE + 4u)

/* CONTROL AND STATUS */
#define VT_ID                       0x000u
#define VT_ID_VALUE                 0x56544741u
#define VT_VERSION                  0x004u
#define VT_VERSION_VALUE            0x00010001u
#define VT_VERSION_MAJOR_SHIFT      16
#define VT_VERSION_MAJOR_MASK       0xFFFF0000u
#define VT_VERSION_MINOR_SHIFT      0
#define VT_VERSION_MINOR_MASK       0x0000FFFFu

#define VT_CTRL                     0x008u
#define VT_CTRL_TX_RESET            (1u << 0)
#define VT_CTRL_RX_RESET            (1u << 1)

#define VT_CMD                      0x00Cu
#define VT_CMD_STREAM_COMMIT        (1u << 0)
#define VT_CMD_AN_COMMIT            (1u << 1)
#define VT_CMD_SNAPSHOT             (1u << 2)
#define VT_CMD_PORT_CLEAR           (1u << 3)
#define VT_CMD_RX_STATE_CLEAR       (1u << 4)
#define VT_CMD_RX_COUNT_CLEAR       (1u << 5)

#define VT_STATUS                   0x010u
#define VT_STATUS_COMMIT_BUSY       (1u << 0)
#define VT_STATUS_TX_IN_RESET       (1u << 1)
#define VT_STATUS_RX_IN_RESET       (1u << 2)
#define VT_STATUS_ACTIVE_BANK       (1u << 3)
#define VT_STATUS_TOD_WAIT          (1u << 4)

#define VT_STREAM_CMD               0x014u
#define VT_STREAM_CMD_STREAM_SHIFT  0
#define VT_STREAM_CMD_STREAM_MASK   0x000000FFu
#define VT_STREAM_CMD_OP_SHIFT      8
#define VT_STREAM_CMD_OP_MASK       0x00000300u
#define VT_STREAM_CMD_OP_START      1u
#define VT_STREAM_CMD_OP_STOP       2u
#define VT_STREAM_CMD_ALL           (1u << 16)

#define VT_START_KEY_LO             0x018u
#define VT_START_KEY_HI             0x01Cu
#define VT_START_KEY_HI_MASK        0x0000FFFFu
#define VT_STIME_LO                 0x020u
#define VT_STIME_HI                 0x024u
#define VT_STIME_HI_MASK            0x0000FFFFu

#define VT_PORT_IPG                 0x028u
#define VT_PORT_IPG_MASK            0x000000FFu
#define VT_PORT_IPG_DEFAULT         12u

/* TIME OF DAY */
#define VT_TOD_SEC                  0x040u
#define VT_TOD_NS                   0x044u
#define VT_TOD_FRAC                 0x048u
#define VT_TOD_INC_NS               0x04Cu
#define VT_TOD_INC_NS_ONLY          2u  /* any other value answers SLVERR */
#define VT_TOD_INC_NS_DEFAULT       2u
#define VT_TOD_INC_FRAC             0x050u
#define VT_TOD_INC_FRAC_DEFAULT     0x8F5C28F4u
#define VT_TOD_SET_SEC              0x054u
#define VT_TOD_SET_NS               0x058u
#define VT_TOD_STEP_SEC             0x05Cu
#define VT_TOD_STEP_NS              0x060u
#define VT_TOD_SLEW_FRAC            0x064u
#define VT_TOD_SLEW_FRAC_MAX        0x10000000u  /* largest magnitude accepted */
#define VT_TOD_SLEW_CYCLES          0x068u

#define VT_TOD_CMD                  0x06Cu
#define VT_TOD_CMD_SET              (1u << 0)
#define VT_TOD_CMD_STEP             (1u << 1)
#define VT_TOD_CMD_SLEW             (1u << 2)

#define VT_TOD_STATUS               0x070u
#define VT_TOD_STATUS_SLEW_ACTIVE   (1u << 0)
#define VT_TOD_STATUS_PPS_SEEN      (1u << 1)

#define VT_PPS_SEC                  0x074u
#define VT_PPS_NS                   0x078u
#define VT_PPS_FRAC                 0x07Cu

/* Bit b of word w is stream 32w + b */
#define VT_STREAM_RUNNING(w)        (0x080u + (w) * 4u)
#define VT_STREAM_RUNNING_WORDS     8u

/* SCHEDULER CONTROL */
#define VT_MIX_LEN(i)               (0x100u + (i) * 4u)
#define VT_MIX_WEIGHT(i)            (0x120u + (i) * 4u)
#define VT_MIX_ENTRIES              8u
#define VT_MIX_LEN_MASK             0x00003FFFu
#define VT_MIX_WEIGHT_MASK          0x000000FFu
#define VT_ABS_SKIP_SELECT          0x140u
#define VT_ABS_SKIP_SELECT_MASK     0x000000FFu
#define VT_ABS_SKIP_COUNT           0x144u
/* ABS_SKIP_COUNT saturates here until a start or a transmit reset */
#define VT_ABS_SKIP_COUNT_MAX       0xFFFFFFFFu

/* PORT COUNTERS */
#define VT_CNT_TX_FRAMES            0u
#define VT_CNT_TX_BYTES             1u
#define VT_CNT_TX_FCS_ERR           2u
#define VT_CNT_TX_SIG_NOFIT         3u
#define VT_CNT_RX_FRAMES            4u
#define VT_CNT_RX_BYTES             5u
#define VT_CNT_RX_FCS_ERR           6u
#define VT_CNT_RX_RUNT              7u
#define VT_CNT_RX_OVERSIZE          8u
#define VT_CNT_RX_CODE_ERR          9u
#define VT_CNT_RX_SIG_ERR           10u
#define VT_CNT_RX_UNTRACKED         11u
#define VT_CNT_TX_FRAMES_LAST_SEC   12u
#define VT_CNT_TX_BYTES_LAST_SEC    13u
#define VT_CNT_RX_FRAMES_LAST_SEC   14u
#define VT_CNT_RX_BYTES_LAST_SEC    15u
#define VT_CNT_TX_CSUM_SKIP         64u  /* beyond VT_CNT_COUNT, at 0x600 */

/* PORT HISTOGRAMS, BIN b AT COUNTER INDEX BASE + b */
#define VT_CNT_TX_SIZE_BASE         16u
#define VT_CNT_RX_SIZE_BASE         32u
#define VT_CNT_RX_GAP_BASE          48u
#define VT_SIZE_BINS                9u
#define VT_SIZE_BIN_64              0u
#define VT_SIZE_BIN_65_127          1u
#define VT_SIZE_BIN_128_255         2u
#define VT_SIZE_BIN_256_511         3u
#define VT_SIZE_BIN_512_1023        4u
#define VT_SIZE_BIN_1024_1518       5u
#define VT_SIZE_BIN_1519_MAX        6u
#define VT_SIZE_BIN_RUNT            7u
#define VT_SIZE_BIN_OVERSIZE        8u
#define VT_GAP_BINS                 9u

/* ANALYZER CONFIGURATION */
#define VT_AN_FIRST_SEQ             0x1000u
#define VT_AN_MAX_LEN               0x1004u
#define VT_AN_MAX_LEN_MASK          0x00003FFFu
#define VT_AN_MAX_LEN_DEFAULT       9216u
#define VT_AN_SIG_OFFSET            0x1008u
#define VT_AN_SIG_OFFSET_MASK       0x0000003Fu
#define VT_AN_LAT_EDGE(i)           (0x1040u + (i) * 4u)
#define VT_AN_LAT_EDGES             15u

/* STREAM TABLE WORDS */
#define VT_SW_GEN_CTRL              0u
#define VT_GEN_CTRL_MODE_SHIFT      0
#define VT_GEN_CTRL_MODE_MASK       0x00000003u
#define VT_GEN_CTRL_LEN_MODE_SHIFT  4
#define VT_GEN_CTRL_LEN_MODE_MASK   0x00000030u
#define VT_GEN_CTRL_ENABLE          (1u << 8)
#define VT_MODE_FIXED_GAP           0u
#define VT_MODE_RATE                1u
#define VT_MODE_BURST               2u
#define VT_MODE_ABSOLUTE            3u
#define VT_LEN_MODE_FIXED           0u
#define VT_LEN_MODE_STEPPED         1u
#define VT_LEN_MODE_RANDOM          2u
#define VT_LEN_MODE_WEIGHTED        3u

#define VT_SW_LEN_A                 1u
#define VT_SW_LEN_B                 2u
#define VT_SW_LEN_STEP              3u
#define VT_LEN_MASK                 0x00003FFFu
#define VT_SW_GAP                   4u
#define VT_GAP_MASK                 0x00FFFFFFu
#define VT_SW_PERIOD_LO             5u
#define VT_SW_PERIOD_HI             6u
#define VT_PERIOD_HI_MASK           0x0000FFFFu
#define VT_SW_PERIOD_REM            7u
#define VT_SW_PERIOD_DEN            8u
#define VT_SW_REPEAT                9u
#define VT_SW_FIRST_SEQ             10u
#define VT_SW_BURST_LEN             11u
#define VT_BURST_LEN_MASK           0x0000FFFFu
#define VT_SW_BURST_GAP             12u
#define VT_SW_LEN_SEED              13u
#define VT_SW_TIME_CTRL             14u
#define VT_TIME_CTRL_START_AT       (1u << 0)
#define VT_TIME_CTRL_STOP_AT        (1u << 1)

/* Stream table extension words, at VT_STREAM_EXT_ADDR */
#define VT_SX_START_SEC             0u
#define VT_SX_START_NS              1u
#define VT_SX_START_FRAC            2u
#define VT_SX_STOP_SEC              3u
#define VT_SX_STOP_NS               4u
#define VT_SX_ABS_PERIOD_SEC        5u
#define VT_SX_ABS_PERIOD_NS         6u
#define VT_SX_ABS_PERIOD_FRAC       7u

#define VT_SW_BLD_CTRL              16u
#define VT_BLD_CTRL_SIG_EN          (1u << 0)
#define VT_BLD_CTRL_SIG_FROM_END    (1u << 1)
#define VT_BLD_CTRL_PAYLOAD_SHIFT   2
#define VT_BLD_CTRL_PAYLOAD_MASK    0x0000000Cu
#define VT_PAYLOAD_INCREMENT        0u
#define VT_PAYLOAD_PRBS             1u
#define VT_BLD_CTRL_FCS_ERR         (1u << 4)

#define VT_SW_TPL_BASE              17u
#define VT_TPL_BASE_MASK            0x000007FFu
#define VT_SW_TPL_LEN               18u
#define VT_TPL_LEN_MASK             0x00003FFFu
#define VT_SW_SIG_OFFSET            19u
#define VT_SIG_OFFSET_MASK          0x00003FFFu
#define VT_SW_PRBS_SEED             20u
#define VT_PRBS_SEED_MASK           0x7FFFFFFFu

#define VT_SW_IP_CTRL               21u
#define VT_IP_CTRL_IP_EN            (1u << 0)
#define VT_IP_CTRL_IP_V6            (1u << 1)
#define VT_IP_CTRL_L4_EN            (1u << 2)
#define VT_IP_CTRL_OFFSET_SHIFT     8
#define VT_IP_CTRL_OFFSET_MASK      0x00003F00u
#define VT_IP_OFFSET_MAX            44u  /* no correction past it */

#define VT_SW_MOD_CTRL(m)           (22u + (m))
#define VT_MOD_CTRL_MODE_SHIFT      0
#define VT_MOD_CTRL_MODE_MASK       0x00000003u
#define VT_MOD_MODE_OFF             0u
#define VT_MOD_MODE_INCREMENT       1u
#define VT_MOD_MODE_DECREMENT       2u
#define VT_MOD_MODE_RANDOM          3u
#define VT_MOD_CTRL_LAST_SHIFT      8
#define VT_MOD_CTRL_LAST_MASK       0x00003F00u
#define VT_MOD_CTRL_WIDTH_SHIFT     16
#define VT_MOD_CTRL_WIDTH_MASK      0x001F0000u
#define VT_SW_MOD_MASK(m)           (26u + (m))
#define VT_MOD_COUNT                4u

/* Extension words, addressed with VT_STREAM_EXT_ADDR */
#define VT_SX_MOD_START(m)          (16u + 4u * (m))
#define VT_SX_MOD_END(m)            (17u + 4u * (m))
#define VT_SX_MOD_STEP(m)           (18u + 4u * (m))

/* PER-STREAM RESULT WORDS */
#define VT_RW_EXPECTED              0u
#define VT_RW_WINDOW_LO             1u
#define VT_RW_WINDOW_HI             2u
#define VT_RW_FILL                  3u
#define VT_RW_FILL_MASK             0x0000007Fu
#define VT_RW_IN_ORDER              4u
#define VT_RW_LOST                  6u
#define VT_RW_REORDERED             8u
#define VT_RW_DUPLICATE             10u
#define VT_RW_LATE                  12u
#define VT_RW_COUNT                 16u
#define VT_RW_COUNT_HI              17u  /* also holds RANGE_ERR */
#define VT_RW_COUNT_HI_MASK         0x0000FFFFu
#define VT_RW_RANGE_ERR_SHIFT       16
#define VT_RW_RANGE_ERR_MASK        0xFFFF0000u
#define VT_RW_LAT_MIN               18u
#define VT_RW_LAT_MAX               20u
#define VT_RW_LAT_SUM               22u
#define VT_RW_LAT_LAST              24u
#define VT_RW_PDV_MIN               26u
#define VT_RW_PDV_MAX               28u
#define VT_RW_PDV_SUM               30u

/* CAPTURE */
#define VT_CAP_RING_BASE            0x80000u
#define VT_CAP_RING_SIZE            0x10000u
#define VT_CAP_RING_ADDR(off)       (VT_CAP_RING_BASE + ((off) & 0xFFFCu))

#define VT_CAP_CMD                  0x200u
#define VT_CAP_CMD_ARM              (1u << 0)
#define VT_CAP_CMD_STOP             (1u << 1)
#define VT_CAP_CMD_TRIGGER          (1u << 2)

#define VT_CAP_STATUS               0x204u
#define VT_CAP_STATUS_ARMED         (1u << 0)
#define VT_CAP_STATUS_TRIGGERED     (1u << 1)
#define VT_CAP_STATUS_STOPPED       (1u << 2)
#define VT_CAP_STATUS_WRAPPED       (1u << 3)

#define VT_CAP_SLICE                0x208u
#define VT_CAP_SLICE_MASK           0x00003FFFu
#define VT_CAP_SLICE_DEFAULT        16383u
#define VT_CAP_PRE                  0x20Cu
#define VT_CAP_PRE_MASK             0x000007FFu
#define VT_CAP_POST                 0x210u
#define VT_CAP_POST_MASK            0x00000FFFu
#define VT_CAP_TRIG_MASK            0x214u
#define VT_CAP_TRIG_FCS             (1u << 0)
#define VT_CAP_TRIG_RUNT            (1u << 1)
#define VT_CAP_TRIG_OVERSIZE        (1u << 2)
#define VT_CAP_TRIG_CODE            (1u << 3)
#define VT_CAP_TRIG_LOST            (1u << 4)
#define VT_CAP_TRIG_DUPLICATE       (1u << 5)
#define VT_CAP_TRIG_REORDERED       (1u << 6)
#define VT_CAP_TRIG_LATE            (1u << 7)
#define VT_CAP_TRIG_LAT_RANGE       (1u << 8)
#define VT_CAP_TRIG_MATCH           (1u << 9)
#define VT_CAP_MATCH_OFFSET         0x218u
#define VT_CAP_MATCH_OFFSET_MASK    0x00003FFFu
#define VT_CAP_MATCH_DATA(w)        (0x220u + (w) * 4u)
#define VT_CAP_MATCH_MASK(w)        (0x230u + (w) * 4u)
#define VT_CAP_TRIG_POS             0x240u
#define VT_CAP_FIRST_POS            0x244u
#define VT_CAP_WRITE_POS            0x248u
#define VT_CAP_RECORDS              0x24Cu
#define VT_CAP_TRIG_INDEX           0x250u
#define VT_CAP_SKIP_WORD            0x254u  /* always reads 0 */
#define VT_CAP_SKIP_BUSY            0x258u

/* CAPTURE RECORD HEADER, byte offsets in a record */
#define VT_CAP_HDR_BYTES            16u
#define VT_CAP_HDR_RX_SEC           0u
#define VT_CAP_HDR_RX_NS            4u
#define VT_CAP_HDR_LEN              8u
#define VT_CAP_HDR_LEN_MASK         0x00003FFFu
#define VT_CAP_HDR_LOST             (1u << 14)
#define VT_CAP_HDR_LAT_RANGE        (1u << 15)
#define VT_CAP_HDR_STORED_SHIFT     16
#define VT_CAP_HDR_STORED_MASK      0x3FFF0000u
#define VT_CAP_HDR_TRIGGER          (1u << 30)
#define VT_CAP_HDR_INFO             12u
#define VT_CAP_HDR_STREAM_MASK      0x0000FFFFu
#define VT_CAP_HDR_FRAC_SHIFT       16
#define VT_CAP_HDR_FRAC_MASK        0x00FF0000u
#define VT_CAP_HDR_FCS_ERR          (1u << 24)
#define VT_CAP_HDR_RUNT             (1u << 25)
#define VT_CAP_HDR_OVERSIZE         (1u << 26)
#define VT_CAP_HDR_CODE_ERR         (1u << 27)
#define VT_CAP_HDR_SIG_OK           (1u << 28)
#define VT_CAP_HDR_SEQ_SHIFT        29
#define VT_CAP_HDR_SEQ_MASK         0xE0000000u
#define VT_CAP_RECORD_BYTES(stored) (VT_CAP_HDR_BYTES + (((stored) + 7u) & ~7u))

#endif
