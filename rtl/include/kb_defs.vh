`ifndef KB_DEFS_VH
`define KB_DEFS_VH

// block and code
`define KB_CARRIERS 4
`define KB_ROWS 510
`define KB_PARITY 32
`define KB_INFO 478
`define KB_SYN_W 32
`define KB_POS_W 10
`define KB_GF_W 10
`define KB_ROW_W 9

// window
`define KB_BLOCK_SLOTS 6
`define KB_SET_SLOTS 6
`define KB_SLOT_W 3
`define KB_ACTIVE_SETS 5
`define KB_DELAY 5850
`define KB_ROW_TIMEOUT 64
`define KB_PRIMING_BLOCKS 3
`define KB_RETIRE_NUM 19
`define KB_RETIRE_DEN 10

// syndrome entry: syndrome, version tag, generation, epoch
`define KB_TAG_W 8
`define KB_GEN_W 4
`define KB_EPOCH_W 4
`define KB_ENTRY_W 48

// decoding pool
`define KB_LANES 16
`define KB_LANE_W 4
`define KB_INTERVAL 975
`define KB_FLOOR 2550
`define KB_FLIPS 8
`define KB_WEIGHT_W 8
`define KB_SD_CREDITS 6
`define KB_FT_CREDITS 6
`define KB_RD_LAT 2
`define KB_RET_LAT 2
`define KB_BCH_LATENCY 7
`define KB_MARK_LAT 16
`define KB_SCHED_DEPTH 2
`define KB_DEFICIT_W 16

// update network
`define KB_FT_BANKS 24
`define KB_FT_BANK_W 5
`define KB_JUDGE 4
`define KB_FLIP_SHARE 2
`define KB_FLIP_BANK 4
`define KB_RESULT_ENTRIES 24
// result_backlog width, saturating at 63 cycles
`define KB_BACKLOG_W 6
`define KB_WRITE_DEPTH 4
`define KB_S_LAT 7

// guard in cycles: the judgment cycle, S_LAT and the longest toggle write time L_FT
`define KB_L_FT 19
`define KB_GUARD_CYCLES (1 + `KB_S_LAT + `KB_L_FT)

// proof size
`define KB_PROOF_CARRIERS 2
`define KB_PROOF_LANES 4
`define KB_PROOF_ROWS 8
`define KB_PROOF_INTERVAL 24
`define KB_PROOF_FLOOR 40

// line and client
`define KB_LINE_W 320
`define KB_CLIENT_W 256
`define KB_WORDS_PER_BLOCK 952
`define KB_MARKER_W 48
`define KB_MARKER 48'hF3A51C6E0B97
`define KB_HEADER_W 20
`define KB_OVERHEAD 68
`define KB_MARKER_TOL 6
`define KB_LOCK_GOOD 2
`define KB_LOCK_BAD 4
`define KB_INGRESS_ROWS 8
`define KB_TX_FIFO_WORDS 16
`define KB_JUST_THRESHOLD 8
`define KB_CLIENT_BUFFER_WORDS 64
`define KB_PACE_LONG 975
`define KB_PACE_SHORT 974
`define KB_PACE_PERIOD 5

// Line lag of kb_enc, which kb_txfrm also needs: D of the pacing rule, the cycles from a
// transmit block start to a line word whose first bit is bit 0 of that block. When bit 0
// lies at bit p of a word that began in the block before, that word leaves
// floor(p L / B) cycles earlier: up to one cycle at 510 rows and two at 354. A word that
// straddles two blocks delays the later block by up to the second term, and the first
// covers the framer and encoder.
`define KB_TX_PIPELINE 10
`define KB_LINE_LAG(rows, pace_long) \
  (`KB_TX_PIPELINE + (`KB_LINE_W * (pace_long) + (rows) * (rows) - 1) / ((rows) * (rows)))

// scrambler x^31 + x^28 + 1
`define KB_SCR_W 31
`define KB_SCR_TAP 28

// receive states of kb_rxsync, as STATUS reads them
`define KB_RX_HUNT 2'd0
`define KB_RX_CONFIRM 2'd1
`define KB_RX_LOCK 2'd2

// flush causes of kb_rxsync, numbered as the alarms they raise (a disable raises none)
`define KB_CAUSE_LOL 2'd0
`define KB_CAUSE_RATE 2'd1
`define KB_CAUSE_LINE_STOP 2'd2
`define KB_CAUSE_DISABLE 2'd3

// alarm numbers within the byte of a carrier in IRQ_STATUS, IRQ_ENABLE and ALARM
`define KB_ALARM_LOL 0
`define KB_ALARM_RATE 1
`define KB_ALARM_LINE_STOP 2
`define KB_ALARM_BACKPRESSURE 3
`define KB_ALARM_DROP 4
`define KB_ALARM_UNDERRUN 5
`define KB_ALARM_UNCORR 6
`define KB_ALARM_LOCK 7

// registers
`define KB_APB_ADDR_W 12
`define KB_APB_DATA_W 32

`endif
