// Shared widths, fields and timing
`ifndef MGW_DEFS_VH
`define MGW_DEFS_VH

// Code and array
`define MGW_N              256
`define MGW_K              239
`define MGW_STRIPES        16
`define MGW_TILE           16
`define MGW_BANKS          16
`define MGW_SETS           4
`define MGW_SET_W          2
`define MGW_POS_W          8

// Per-position widths (argument: 1 for the hard build)
`define MGW_IN_W(hard)     ((hard) ? 1 : 6)
`define MGW_CH_W(hard)     ((hard) ? 1 : 4)
`define MGW_ST_W(hard)     ((hard) ? 1 : 2)

// Stored channel value, soft build (sign-magnitude)
`define MGW_CH_MAG         2:0
`define MGW_CH_SIGN        3
`define MGW_MAG_MAX        7

// Stored state, soft build (hard build keeps bit 0 only)
`define MGW_ST_H           0
`define MGW_ST_F           1

// Beats and streams
`define MGW_LLR_PER_BEAT   512
`define MGW_BEATS_IN       128
`define MGW_BEATS_OUT      120
`define MGW_INFO_W         478
`define MGW_INFO_TUSER_W   34
`define MGW_TUSER_SOF      0
`define MGW_TUSER_UPPER    1
`define MGW_TUSER_STATUS   33:2

// Encoder streams
`define MGW_ENC_IN_W       478
`define MGW_ENC_OUT_W      512
`define MGW_ENC_BEATS_IN   120
`define MGW_ENC_BEATS_OUT  128
`define MGW_ENC_PAR_W      17
`define MGW_ENC_COL_W      17

// Status word
`define MGW_STATUS_W       32
`define MGW_STS_SEQ        15:0
`define MGW_STS_HALVES     19:16
`define MGW_STS_EARLY      20
`define MGW_STS_FAILS      29:21
`define MGW_STS_UNCORR     30
`define MGW_STS_DECODES    19:16
`define MGW_STS_CHAIN_START 20
`define MGW_STS_CHAIN_END  31

// Frame configuration, latched at an accepted start of frame
`define MGW_CFG_W          83
`define MGW_CFG_ITERS      2:0
`define MGW_CFG_WINDOW     5:3
`define MGW_CFG_ES         6
`define MGW_CFG_SCALE      14:7
`define MGW_CFG_W1         19:15
`define MGW_CFG_W2         24:20
`define MGW_CFG_W3         29:25
`define MGW_CFG_W4         34:30
`define MGW_CFG_T1         40:35
`define MGW_CFG_T2         46:41
`define MGW_CFG_T3         52:47
`define MGW_CFG_T4         58:53
`define MGW_CFG_MODE       59
`define MGW_CFG_W5         64:60
`define MGW_CFG_W6         69:65
`define MGW_CFG_T5         75:70
`define MGW_CFG_T6         81:76
`define MGW_CFG_STAIR      82
`define MGW_WEIGHT_W       5
`define MGW_THRESH_W       6
`define MGW_SCALE_W        8

// Stripe tag, carried from the read request to the write-back
// The staircase mode reads stripe[2:0] as the pair stripe, half[1:0] as the decode number less
// one and pair as the pair number mod 16. The product modes set both write enables and both
// first flags alike.
`define MGW_TAG_W          34
`define MGW_TAG_SET        1:0
`define MGW_TAG_COL        2
`define MGW_TAG_STRIPE     6:3
`define MGW_TAG_CHAN       7
`define MGW_TAG_HALF       11:8
`define MGW_TAG_STAIR      12
`define MGW_TAG_PAIR       16:13
`define MGW_TAG_WE_LO      17
`define MGW_TAG_WE_HI      18
`define MGW_TAG_FIRST_LO   19
`define MGW_TAG_FIRST_HI   20
`define MGW_TAG_FORCE      21
`define MGW_TAG_WEIGHT     26:22
`define MGW_TAG_THRESH     32:27
`define MGW_TAG_VETO       33

// Lane controls, the top bits of the tag, copied for each lane
// LO covers codeword positions 0 to 127 and HI positions 128 to 255.
`define MGW_TAG_LANE       33:19
`define MGW_LANE_W         15
`define MGW_LANE_FIRST_LO  0
`define MGW_LANE_FIRST_HI  1
`define MGW_LANE_FORCE     2
`define MGW_LANE_WEIGHT    7:3
`define MGW_LANE_THRESH    13:8
`define MGW_LANE_VETO      14

// Half-iteration and iteration indexes, and the limits of the two modes
`define MGW_HALF_W         4
`define MGW_ITER_W         3
`define MGW_ITERS_MAX      4
`define MGW_ITERS_MAX_6    6
`define MGW_MODE_4         1'b0
`define MGW_MODE_6         1'b1

// Staircase-code mode: blocks, stream, steps, copy and launch
`define MGW_SC_ROWS        128
`define MGW_SC_INFO        111
`define MGW_SC_TILES       8
`define MGW_SC_BEATS       32
`define MGW_SC_ROWS_BEAT   4
`define MGW_SC_INFO_W      444
`define MGW_SC_GAP         8
`define MGW_SC_PERIOD      40
`define MGW_SC_STEP_LEAD   5
`define MGW_SC_FLUSH_LEAD  5
`define MGW_SC_SLOT        8
`define MGW_SC_STEP        32
`define MGW_SC_SLOTS       4
`define MGW_SC_DECODES     4
`define MGW_SC_FLUSH_STEPS 6
`define MGW_SC_COPY_STEP   6
`define MGW_SC_COPY_OFS    48
`define MGW_SC_COPY_SPACE  2
`define MGW_SC_BLOCK_W     4
`define MGW_SC_STORE_SLOTS 8
`define MGW_SC_SLOT_FREE_BEAT 28
`define MGW_SC_LAUNCH      342
`define MGW_LATENCY_S      348

// Lane result widths
`define MGW_CNT_W          9
`define MGW_CORR_W         17
`define MGW_STAMP_W        12
`define MGW_SEQ_W          16

// Timing contract, in clock cycles
`define MGW_SLOT           16
`define MGW_FB_REQ_LEAD    2
`define MGW_FB_RD_LAT      4
`define MGW_LANE_LAT       10
`define MGW_LANE_FLAG_LAT  9
`define MGW_FB_WR_LAT      2
`define MGW_BDD_LAT        7
`define MGW_BDD_LR_OFS     2
`define MGW_FB_CH_WR_LAT   1
`define MGW_EG_RD_LAT      4
`define MGW_EG_ROT_LAT     2
`define MGW_IDLE_MAX       16
`define MGW_IDLE_MAX_6     96
`define MGW_FILL_LAT       4
`define MGW_WAIT_MAX       32
`define MGW_DECODE_CYCLES  256
`define MGW_LAUNCH         435
`define MGW_EG_OUT_LAT     6
`define MGW_LATENCY        441

// Timing of the six-iteration mode: the decode start counts from t0 + START_6
`define MGW_START_6        227
`define MGW_DECODE_CYCLES_6 384
`define MGW_LAUNCH_6       643
`define MGW_LATENCY_6      649
`define MGW_ENC_LAT        3
`define MGW_ENC_LAT_S      3

// Monitor counters
`define MGW_COUNTERS       24
`define MGW_COUNTER_W      48
`define MGW_IRQ_W          6

// Register reset values
`define MGW_RST_ITERS      3'd4
`define MGW_RST_WINDOW     3'd4
`define MGW_RST_ES         1'b1
`define MGW_RST_SCALE      8'h07
`define MGW_RST_W1         5'd5
`define MGW_RST_W2         5'd5
`define MGW_RST_W3         5'd6
`define MGW_RST_W4         5'd8
`define MGW_RST_T1         6'd6
`define MGW_RST_T2         6'd7
`define MGW_RST_T3         6'd11
`define MGW_RST_T4         6'd13
`define MGW_RST_MODE       1'b0
`define MGW_RST_W5         5'd8
`define MGW_RST_W6         5'd8
`define MGW_RST_T5         6'd12
`define MGW_RST_T6         6'd13
`define MGW_RST_STAIR      1'b0

`endif
