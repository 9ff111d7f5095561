// Erlian-DBA shared definitions

`ifndef ELD_DEFS_VH
`define ELD_DEFS_VH

// Build limits
`define ELD_MAX_PORTS 8
`define ELD_PORT_W 3
`define ELD_ONU_W 8
`define ELD_ALLOC_W 10
`define ELD_GONU_W 11
`define ELD_GALLOC_W 13

// Frame timing
`define ELD_FRAME_WORDS 38880
`define ELD_POS_W 16
`define ELD_FRAME_W 32
`define ELD_STAMP_W 8
`define ELD_OFFSET_W 12
`define ELD_MAX_LEAD 2

// Limits on effective settings
`define ELD_RESPONSE_MAX_WORDS 21
`define ELD_MARGIN_PRE_SLACK 18
`define ELD_SCRUB_INTERVAL_MIN 5

// Per-frame limits
`define ELD_MAX_ALLOCS_FRAME 512
`define ELD_MAX_BURSTS_FRAME 256
`define ELD_MIN_GRANT_FLOOR 16
`define ELD_REPORT_WORDS 2
`define ELD_REPORT_WORDS_25G 1
`define ELD_MAP_WORST_ENTRIES 772
`define ELD_MAP_FIFO_DEPTH 1024
`define ELD_TIMELINE_DEPTH 3088
`define ELD_TIMELINE_FRAMES 4

// Rates and counters
`define ELD_RATE_W 16
`define ELD_CREDIT_W 18
`define ELD_OCC_W 22
`define ELD_REPORT_OCC_W 24
`define ELD_AGE_W 4
`define ELD_SINCE_W 8
`define ELD_WEIGHT_W 8
`define ELD_POLL_W 8
`define ELD_EQD_W 18

// Burst profile rates
`define ELD_RATE_10G 1'b0
`define ELD_RATE_25G 1'b1
`define ELD_WORD_10G_W 32
`define ELD_WORD_BYTES_10G 4
`define ELD_WORD_BYTES_25G 10

// PHY word as captured each line cycle (input FIFO entry)
`define ELD_PHY_DATA_W 80
`define ELD_FEC_CORR_W 4
`define ELD_LINE_DATA_LSB 0
`define ELD_LINE_VALID 80
`define ELD_LINE_BURST_START 81
`define ELD_LINE_DELIM 82
`define ELD_LINE_SIGNAL 83
`define ELD_LINE_FEC_VALID 84
`define ELD_LINE_FEC_CORR_LSB 85
`define ELD_LINE_FEC_UNCORR 89
`define ELD_LINE_BOUNDARY 90
`define ELD_LINE_FRAME_START 91
`define ELD_LINE_RATE 92
`define ELD_LINE_ENTRY_W 93

// Upstream payload beat
`define ELD_BEAT_W 256
`define ELD_BEAT_BYTES 32
`define ELD_BEAT_LANES 8
`define ELD_LANE_W 32

// ONU report (two words)
`define ELD_RPT_ALLOC_MSB 28
`define ELD_RPT_ALLOC_LSB 16
`define ELD_RPT_OCC_HI_MSB 15
`define ELD_RPT_OCC_HI_LSB 0
`define ELD_RPT_OCC_LO_MSB 31
`define ELD_RPT_OCC_LO_LSB 24
`define ELD_RPT_CRC_MSB 15
`define ELD_RPT_CRC_LSB 0
`define ELD_CRC16_POLY 16'h1021
`define ELD_CRC16_INIT 16'hFFFF

// Map descriptor types, bits [63:60]
`define ELD_DESC_TYPE_MSB 63
`define ELD_DESC_TYPE_LSB 60
`define ELD_DESC_HEADER 4'h1
`define ELD_DESC_WINDOW 4'h2
`define ELD_DESC_BURST 4'h3
`define ELD_DESC_ALLOC 4'h4
`define ELD_DESC_TRAILER 4'hF

// Frame header: port [59:57], withheld [56], lead [55:54], frame [31:0]
`define ELD_HDR_PORT_MSB 59
`define ELD_HDR_PORT_LSB 57
`define ELD_HDR_WITHHELD 56
`define ELD_HDR_LEAD_MSB 55
`define ELD_HDR_LEAD_LSB 54
`define ELD_HDR_FRAME_MSB 31
`define ELD_HDR_FRAME_LSB 0

// Window: kind [59:58], onu [57:50], continued [49], rate [48], start [47:32], length [15:0]
`define ELD_WIN_KIND_MSB 59
`define ELD_WIN_KIND_LSB 58
`define ELD_WIN_ONU_MSB 57
`define ELD_WIN_ONU_LSB 50
`define ELD_WIN_CONTINUED 49
`define ELD_WIN_RATE 48
`define ELD_WIN_START_MSB 47
`define ELD_WIN_START_LSB 32
`define ELD_WIN_LEN_MSB 15
`define ELD_WIN_LEN_LSB 0
`define ELD_WIN_QUIET 2'd0
`define ELD_WIN_DISCOVERY 2'd1
`define ELD_WIN_RANGING 2'd2
`define ELD_WIN_MIN_LEN 21

// Burst: onu [59:52], start [51:36], preamble [35:30], delim code [29:28], rate [27], eqd [17:0]
`define ELD_BST_ONU_MSB 59
`define ELD_BST_ONU_LSB 52
`define ELD_BST_START_MSB 51
`define ELD_BST_START_LSB 36
`define ELD_BST_PRE_MSB 35
`define ELD_BST_PRE_LSB 30
`define ELD_BST_DELIM_MSB 29
`define ELD_BST_DELIM_LSB 28
`define ELD_BST_RATE 27
`define ELD_BST_EQD_MSB 17
`define ELD_BST_EQD_LSB 0

// Allocation: alloc [57:48], start [47:32], length [15:0]
`define ELD_ALC_ALLOC_MSB 57
`define ELD_ALC_ALLOC_LSB 48
`define ELD_ALC_START_MSB 47
`define ELD_ALC_START_LSB 32
`define ELD_ALC_LEN_MSB 15
`define ELD_ALC_LEN_LSB 0

// Timeline entry: the descriptor fields the supervisor reads
`define ELD_TL_W 52
`define ELD_TL_RATE 51
`define ELD_TL_BURST 50
`define ELD_TL_KIND_MSB 49
`define ELD_TL_KIND_LSB 48
`define ELD_TL_HEADER 2'd0
`define ELD_TL_WINDOW 2'd1
`define ELD_TL_ALLOC 2'd2
`define ELD_TL_TRAILER 2'd3
`define ELD_TL_FRAME_MSB 31
`define ELD_TL_FRAME_LSB 0
`define ELD_TL_HDR_WITHHELD 32
`define ELD_TL_WIN_KIND_MSB 42
`define ELD_TL_WIN_KIND_LSB 41
`define ELD_TL_WIN_CONTINUED 40
`define ELD_TL_WIN_ONU_MSB 39
`define ELD_TL_WIN_ONU_LSB 32
`define ELD_TL_ALC_ALLOC_MSB 41
`define ELD_TL_ALC_ALLOC_LSB 32
`define ELD_TL_START_MSB 31
`define ELD_TL_START_LSB 16
`define ELD_TL_LEN_MSB 15
`define ELD_TL_LEN_LSB 0
`define ELD_TL_BST_ONU_MSB 49
`define ELD_TL_BST_ONU_LSB 42
`define ELD_TL_BST_START_MSB 41
`define ELD_TL_BST_START_LSB 26
`define ELD_TL_BST_PRE_MSB 25
`define ELD_TL_BST_PRE_LSB 20
`define ELD_TL_BST_DELIM_MSB 19
`define ELD_TL_BST_DELIM_LSB 18
`define ELD_TL_BST_EQD_MSB 17
`define ELD_TL_BST_EQD_LSB 0

// Trailer: allocations [57:48], bursts [40:32], end cursor [15:0]
`define ELD_TRL_NALLOC_MSB 57
`define ELD_TRL_NALLOC_LSB 48
`define ELD_TRL_NBURST_MSB 40
`define ELD_TRL_NBURST_LSB 32
`define ELD_TRL_END_MSB 15
`define ELD_TRL_END_LSB 0

// SLA entry (96 data bits)
`define ELD_SLA_DATA_W 96
`define ELD_SLA_FIXED_LSB 0
`define ELD_SLA_ASSURED_LSB 16
`define ELD_SLA_NONASSURED_LSB 32
`define ELD_SLA_MAX_LSB 48
`define ELD_SLA_WEIGHT_LSB 64
`define ELD_SLA_ONU_LSB 72
`define ELD_SLA_POLL_LSB 80
`define ELD_SLA_BE_ENABLE 88
`define ELD_SLA_ENABLE 89
`define ELD_SLA_COOP 90

// Report slot (32 data bits, one per frame parity)
`define ELD_SLOT_DATA_W 32
`define ELD_SLOT_OCC_LSB 0
`define ELD_SLOT_STAMP_LSB 23
`define ELD_SLOT_VALID 31

// Hint slot (32 data bits, one per map-frame parity)
`define ELD_HSLOT_WORDS_LSB 0
`define ELD_HSLOT_STAMP_LSB 16
`define ELD_HSLOT_VALID 31

// Fronthaul hint beat: words [15:0], map frame [31:16], global allocation [44:32]
`define ELD_HINT_W 64
`define ELD_HINT_WORDS_MSB 15
`define ELD_HINT_WORDS_LSB 0
`define ELD_HINT_FRAME_MSB 31
`define ELD_HINT_FRAME_LSB 16
`define ELD_HINT_ALLOC_MSB 44
`define ELD_HINT_ALLOC_LSB 32
`define ELD_HINT_FRAME_W 16
`define ELD_HINT_RESET_FRAME 16'd1
`define ELD_HINT_AHEAD 16
`define ELD_HINT_NEXT 2

// DBA state entry (219 data bits): credits, last good report, running sums
// since that report, the grant and hinted words of the last three map frames
// and whether the map frame before them held a grant
`define ELD_STATE_DATA_W 219
`define ELD_ST_FIXED_LSB 0
`define ELD_ST_ASSURED_LSB 18
`define ELD_ST_OCC_LSB 36
`define ELD_ST_AGE_LSB 58
`define ELD_ST_GSINCE_LSB 62
`define ELD_ST_GRANT0_LSB 84
`define ELD_ST_SINCE_LSB 100
`define ELD_ST_HSINCE_LSB 108
`define ELD_ST_STAMP_LSB 130
`define ELD_ST_HINT0_LSB 138
`define ELD_ST_GRANT1_LSB 154
`define ELD_ST_HINT1_LSB 170
`define ELD_ST_GRANT2_LSB 186
`define ELD_ST_HINT2_LSB 202
`define ELD_ST_GR3 218
`define ELD_ST_STAMP_W 8
`define ELD_ST_RECORD_DEPTH 3

// ONU entry (32 data bits)
`define ELD_ONU_DATA_W 32
`define ELD_ONU_EQD_LSB 0
`define ELD_ONU_PRE_LSB 18
`define ELD_ONU_DELIM_LSB 24
`define ELD_ONU_ACTIVE 26
`define ELD_ONU_RATE 27

// SECDED check widths
`define ELD_SLA_CHECK_W 8
`define ELD_SLOT_CHECK_W 7
`define ELD_STATE_CHECK_W 9
`define ELD_ONU_CHECK_W 7
`define ELD_HSLOT_CHECK_W 7

// Tables
`define ELD_TBL_SLA 2'd0
`define ELD_TBL_REPORT 2'd1
`define ELD_TBL_STATE 2'd2
`define ELD_TBL_ONU 2'd3
// Host table select beside the two-bit codes above, once the select is three bits wide
`define ELD_TBL_HINT 3'd4
`define ELD_TABLE_RD_LATENCY 3

// Register map: regions (byte addresses, 20-bit space)
`define ELD_AXIL_ADDR_W 20
`define ELD_AXIL_DATA_W 64
`define ELD_REGION_GLOBAL 20'h00000
`define ELD_REGION_PORT 20'h00400
`define ELD_PORT_STRIDE 20'h00080
`define ELD_REGION_ERR 20'h01000
`define ELD_RECORD_STRIDE 20'h00040
`define ELD_REGION_SLA_SHADOW 20'h20000
`define ELD_REGION_REPORT 20'h40000
`define ELD_REGION_STATE 20'h60000
`define ELD_REGION_ONU 20'h80000
`define ELD_REGION_SLA_ACTIVE 20'hA0000
`define ELD_REGION_HINT 20'hC0000
`define ELD_REGION_STATE_HIGH 20'hE0000

// Global registers
`define ELD_REG_ID 12'h000
`define ELD_REG_CTRL 12'h008
`define ELD_REG_STATUS 12'h010
`define ELD_REG_FRAME 12'h018
`define ELD_REG_PASS_CYCLES 12'h020
`define ELD_REG_SUP_CFG 12'h028
`define ELD_REG_QUIET 12'h030
`define ELD_REG_COMMIT 12'h038
`define ELD_REG_SCRUB 12'h040
`define ELD_REG_IRQ 12'h048
`define ELD_REG_DISCOVERY 12'h050
`define ELD_REG_DBA_STATS 12'h058
`define ELD_REG_DISCOVERY_INFO 12'h060
`define ELD_REG_EQD_TARGET 12'h068
`define ELD_REG_HINTS 12'h070
`define ELD_REG_HINT_DISCARDS 12'h078
`define ELD_REG_HINT_USE 12'h080
`define ELD_ID_MAGIC 32'h454C_4442
`define ELD_ID_VERSION 8'h12

// Per-port registers (offset inside a port block)
`define ELD_PREG_CTRL 7'h00
`define ELD_PREG_CAPACITY 7'h08
`define ELD_PREG_BURST 7'h10
`define ELD_PREG_OFFSET 7'h18
`define ELD_PREG_OCC_MAX 7'h20
`define ELD_PREG_WINDOW 7'h28
`define ELD_PREG_COMMIT_STATUS 7'h30
`define ELD_PREG_ROTATION 7'h38
`define ELD_PREG_BURST_COUNT 7'h40
`define ELD_PREG_REPORTS 7'h48
`define ELD_PREG_DRIFT 7'h50
`define ELD_PREG_MAPS 7'h58
`define ELD_PREG_PAYLOAD 7'h60
`define ELD_PREG_RANGING 7'h68
`define ELD_PREG_LOST_EVENTS 7'h70
`define ELD_PREG_OCC_MAX25 7'h78

// Error records
`define ELD_NUM_RECORDS 13
`define ELD_REC_SLA 8
`define ELD_REC_REPORT 9
`define ELD_REC_STATE 10
`define ELD_REC_ONU 11
`define ELD_REC_HINT 12
`define ELD_RREG_FR 6'h00
`define ELD_RREG_CTLR 6'h08
`define ELD_RREG_STATUS 6'h10
`define ELD_RREG_ADDR 6'h18
`define ELD_RREG_MISC0 6'h20
`define ELD_RREG_MISC1 6'h28
`define ELD_RREG_PFGCTL 6'h30
`define ELD_RREG_PFGCDN 6'h38
`define ELD_REG_ERRGSR 12'hE00
`define ELD_REG_ERRDEVID 12'hFC8

// Record STATUS fields
`define ELD_ST_AV 31
`define ELD_ST_V 30
`define ELD_ST_UE 29
`define ELD_ST_OF 27
`define ELD_ST_MV 26
`define ELD_ST_CE_MSB 25
`define ELD_ST_CE_LSB 24
`define ELD_ST_DE 23
`define ELD_ST_PN 22
`define ELD_ST_UET_MSB 21
`define ELD_ST_UET_LSB 20
`define ELD_ST_CI 19
`define ELD_ST_IERR_MSB 15
`define ELD_ST_IERR_LSB 8
`define ELD_ST_SERR_MSB 7
`define ELD_ST_SERR_LSB 0

// Record CTLR fields
`define ELD_CTLR_ED 0
`define ELD_CTLR_UI 2
`define ELD_CTLR_FI 3
`define ELD_CTLR_CFI 8
`define ELD_CTLR_CRI 9

// Error severities on the record interface
`define ELD_SEV_CE 2'd0
`define ELD_SEV_DE 2'd1
`define ELD_SEV_UE 2'd2
`define ELD_SEV_CI 2'd3

// Error codes (STATUS.IERR)
`define ELD_IERR_FEC_CORRECTED 8'h01
`define ELD_IERR_RPT_CRC 8'h02
`define ELD_IERR_RPT_CLAMP 8'h03
`define ELD_IERR_RPT_ALLOC 8'h04
`define ELD_IERR_RPT_FEC 8'h05
`define ELD_IERR_RPT_TRUNC 8'h06
`define ELD_IERR_MISSING 8'h10
`define ELD_IERR_OVERLAP 8'h11
`define ELD_IERR_TRUNCATED 8'h12
`define ELD_IERR_EARLY 8'h13
`define ELD_IERR_LATE 8'h14
`define ELD_IERR_RATE_MISMATCH 8'h15
`define ELD_IERR_RNG_NONE 8'h18
`define ELD_IERR_RNG_ONU 8'h19
`define ELD_IERR_RNG_CRC 8'h1A
`define ELD_IERR_RNG_LOST 8'h1B
`define ELD_IERR_POISONED 8'h20
`define ELD_IERR_BUF_OVERFLOW 8'h30
`define ELD_IERR_ALLOC_DROPPED 8'h31
`define ELD_IERR_IN_OVERFLOW 8'h32
`define ELD_IERR_MAP_WITHHELD 8'h33
`define ELD_IERR_RPT_DROPPED 8'h34
`define ELD_IERR_MAP_TRIMMED 8'h35
`define ELD_IERR_PASS_OVERRUN 8'h36
`define ELD_IERR_EV_LOST 8'h37
`define ELD_IERR_ROGUE 8'h40
`define ELD_IERR_INJECTED 8'h7F
`define ELD_IERR_SINGLE_BIT 8'h01
`define ELD_IERR_DOUBLE_BIT 8'h02
`define ELD_IERR_RMW_DROPPED 8'h03
`define ELD_IERR_COPY_FORCED 8'h04
`define ELD_IERR_HOST_READ 8'h05

// Record sources (STATUS.SERR)
`define ELD_SERR_PORT 8'h01
`define ELD_SERR_SLA 8'h02
`define ELD_SERR_REPORT 8'h03
`define ELD_SERR_STATE 8'h04
`define ELD_SERR_ONU 8'h05
`define ELD_SERR_HINT 8'h06

// Burst classes
`define ELD_CLASS_ON_TIME 3'd0
`define ELD_CLASS_EARLY 3'd1
`define ELD_CLASS_LATE 3'd2
`define ELD_CLASS_MISSING 3'd3
`define ELD_CLASS_OVERLAP 3'd4
`define ELD_CLASS_TRUNCATED 3'd5
`define ELD_CLASS_RATE_MISMATCH 3'd6

// AXI responses
`define ELD_RESP_OKAY 2'b00
`define ELD_RESP_SLVERR 2'b10
`define ELD_RESP_DECERR 2'b11

`endif
