// Demapper widths, fields and timing
`ifndef MGW_DM_DEFS_VH
`define MGW_DM_DEFS_VH

// Symbol stream
`define MGW_DM_COMP_W         8
`define MGW_DM_DIMS           4
`define MGW_DM_SYM_W          32
`define MGW_DM_SYMS_PER_BEAT  128
`define MGW_DM_BEAT_W         4096
`define MGW_DM_BEATS_GROUP    256
`define MGW_DM_BEAT_IDX_W     8

// Symbol components within a symbol
`define MGW_DM_XI             7:0
`define MGW_DM_XQ             15:8
`define MGW_DM_YI             23:16
`define MGW_DM_YQ             31:24

// Engine words: 342 a group, the last one holding 32 symbols
`define MGW_DM_UNITS          96
`define MGW_DM_WORD_W         3072
`define MGW_DM_WORDS_GROUP    342
`define MGW_DM_WORD_IDX_W     9
`define MGW_DM_LAST_SYMS      32

// Labels and LLRs
`define MGW_DM_BITS           6
`define MGW_DM_POINTS         64
`define MGW_DM_LLR_W          6
`define MGW_DM_LLR_MAX        31
`define MGW_DM_UNIT_OUT_W(hard)  ((hard) ? 6 : 36)
`define MGW_DM_RES_W(hard)       (96 * `MGW_DM_UNIT_OUT_W(hard))

// Table: entry i is the point labelled i
// Entry bits per dimension d (XI, XQ, YI, YQ): index [4d+2:4d], sign [4d+3] (1 = negative)
`define MGW_DM_MAGS           8
`define MGW_DM_MAG_W          6
`define MGW_DM_IDX_W          3
`define MGW_DM_ENTRY_W        16
`define MGW_DM_TAB_W          1024
`define MGW_DM_MAGS_W         192
`define MGW_DM_ENERGY_W       14
`define MGW_DM_ENERGIES_W     896
`define MGW_DM_SHIFT_W        4
`define MGW_DM_KEEP_ONES      3

// Picks of the table copies: per point and dimension a one-hot index [7:0] and the sign [8]
`define MGW_DM_PICK_W         9
`define MGW_DM_PICK_SIGN      8
`define MGW_DM_PICKS_W        2304

// Arithmetic of one symbol, with CUT low bits dropped from every product and CUT + 1 from
// every energy
`define MGW_DM_CUT            5
`define MGW_DM_PROD_W         9
`define MGW_DM_PART_E_W       8
`define MGW_DM_PART_ES_W      512
`define MGW_DM_METRIC_W       12
`define MGW_DM_DIFF_W         12

// Symbol unit pipeline: the stage at which each table field is read, and the latency
// Stage 0 is the unit's input register. A field read at stage s must change exactly when a
// group's first word enters stage s.
`define MGW_DM_STAGE_MAG      0
`define MGW_DM_STAGE_TAB      1
`define MGW_DM_STAGE_SHIFT(hard) ((hard) ? 1 : 7)
`define MGW_DM_SYM_LAT(hard)     ((hard) ? 7 : 9)

// Output stream, with a block of the staircase framing every 32 beats
`define MGW_DM_FRAME_BEATS    128
`define MGW_DM_BLOCK_BEATS    32
`define MGW_DM_GROUP_BEATS_OUT 384

// Registers
`define MGW_DM_ADDR_W         12
`define MGW_DM_CTRL_STAIR     4
`define MGW_DM_COUNTERS       4
`define MGW_DM_COUNTER_W      48
`define MGW_DM_IRQ_W          5
`define MGW_DM_SAT_COUNT_W    10

`endif
