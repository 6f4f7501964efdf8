// kpd_ldpc shared widths, field positions and codes
`ifndef KPD_LDPC_DEFS_VH
`define KPD_LDPC_DEFS_VH

// decoder size, reduced only for layout
`ifndef KPD_LDPC_LANES
`define KPD_LDPC_LANES           384
`endif
`define KPD_LDPC_ZC_W            9
`define KPD_LDPC_ILS_W           3
`define KPD_LDPC_COLS_BG1        68
`define KPD_LDPC_COLS_BG2        52
`define KPD_LDPC_ROWS_BG1        46
`define KPD_LDPC_ROWS_BG2        42
`define KPD_LDPC_COL_W           7
`define KPD_LDPC_ROW_W           6
`define KPD_LDPC_ITER_W          6

// numeric widths
`define KPD_LDPC_LLR_W           8
`define KPD_LDPC_LLR_MAX         127
`define KPD_LDPC_ACC_W           12
`define KPD_LDPC_APP_W           10
`define KPD_LDPC_APP_MAX         511
`define KPD_LDPC_MAG_W           7
`define KPD_LDPC_MAG_MAX         127

// LLR input stream
`define KPD_LDPC_BEAT_LLRS       32
`define KPD_LDPC_LLR_TDATA_W     256
`define KPD_LDPC_TAG_W           8

// TB output and status streams
`define KPD_LDPC_TB_TDATA_W      128
`define KPD_LDPC_TB_TKEEP_W      16
`define KPD_LDPC_STS_W           64

// AXI4 master for the soft buffers
`define KPD_LDPC_AXI_ADDR_W      40
`define KPD_LDPC_AXI_DATA_W      256
`define KPD_LDPC_AXI_STRB_W      32
`define KPD_LDPC_AXI_ID_W        1
`define KPD_LDPC_AXI_BURST       16
`define KPD_LDPC_AXI_READ_BEATS  128
`define KPD_LDPC_AXI_READS       8
`define KPD_LDPC_CACHE_W         4
`define KPD_LDPC_PROT_W          3

// code block sizes
`define KPD_LDPC_TBS_W           21
`define KPD_LDPC_TBS_MAX         1277992
`define KPD_LDPC_G_W             24
`define KPD_LDPC_C_W             9
`define KPD_LDPC_K_W             14
`define KPD_LDPC_E_W             19
`define KPD_LDPC_ES_W            18
`define KPD_LDPC_NCB_W           15
`define KPD_LDPC_WORD_W          10
`define KPD_LDPC_WORDS_MAX       792
`define KPD_LDPC_SEQ_W           4
`define KPD_LDPC_JOB_WORDS_W     19

// CB buffers: 16 single-port banks of 32-LLR words, word w in bank w mod 16
`define KPD_LDPC_BANKS           16
`define KPD_LDPC_BANK_DEPTH      50
`define KPD_LDPC_BANK_ADDR_W     6
`define KPD_LDPC_LOAD_WORDS      16
`define KPD_LDPC_LOAD_W          4096
`define KPD_LDPC_LOAD_LATENCY    2

// hard-decision buffer, read by kpd_ldpc_out
`define KPD_LDPC_HD_W            128
`define KPD_LDPC_HD_ADDR_W       7

// job FIFO
`define KPD_LDPC_JOBS            8
`define KPD_LDPC_JOB_LEVEL_W     4

// job descriptor, packed as kept in the job FIFO
`define KPD_LDPC_DESC_W          150
`define KPD_LDPC_D_TAG           7:0
`define KPD_LDPC_D_BG            8
`define KPD_LDPC_D_RV            10:9
`define KPD_LDPC_D_QM            14:11
`define KPD_LDPC_D_NL            17:15
`define KPD_LDPC_D_MAX_ITER      23:18
`define KPD_LDPC_D_ET            24
`define KPD_LDPC_D_COMBINE       25
`define KPD_LDPC_D_WRITE_BACK    26
`define KPD_LDPC_D_TBS           47:27
`define KPD_LDPC_D_G             71:48
`define KPD_LDPC_D_TBS_LBRM      92:72
`define KPD_LDPC_D_BASE          132:93
`define KPD_LDPC_D_STORED_LEN    142:133
`define KPD_LDPC_D_CACHE         146:143
`define KPD_LDPC_D_PROT          149:147

// CB parameters handed with a buffer from rx to a core
`define KPD_LDPC_CBP_W           83
`define KPD_LDPC_P_BG            0
`define KPD_LDPC_P_ZC            9:1
`define KPD_LDPC_P_ILS           12:10
`define KPD_LDPC_P_KPRIME        26:13
`define KPD_LDPC_P_FILLER        40:27
`define KPD_LDPC_P_NCBC          55:41
`define KPD_LDPC_P_COMB_LEN      65:56
`define KPD_LDPC_P_ROWS          71:66
`define KPD_LDPC_P_MAX_ITER      77:72
`define KPD_LDPC_P_ET            78
`define KPD_LDPC_P_SEQ           82:79

// job to rx command: one per CB, or one drop command for a descriptor error
`define KPD_LDPC_RXC_W           266
`define KPD_LDPC_RXC_KIND        0
`define KPD_LDPC_RXC_TAG         8:1
`define KPD_LDPC_RXC_FIRST       9
`define KPD_LDPC_RXC_LAST        10
`define KPD_LDPC_RXC_E           29:11
`define KPD_LDPC_RXC_QM          33:30
`define KPD_LDPC_RXC_E_STREAM    51:34
`define KPD_LDPC_RXC_STARTS      171:52
`define KPD_LDPC_RXC_OLD_LEN     181:172
`define KPD_LDPC_RXC_WRITE_BACK  182
`define KPD_LDPC_RXC_CBP         265:183
`define KPD_LDPC_KIND_CB         1'b0
`define KPD_LDPC_KIND_DROP       1'b1

// job to harq command: one per CB of a decoded job
`define KPD_LDPC_HQC_W           88
`define KPD_LDPC_HQC_ADDR        39:0
`define KPD_LDPC_HQC_RD_LEN      49:40
`define KPD_LDPC_HQC_WR_LEN      59:50
`define KPD_LDPC_HQC_FIRST       60
`define KPD_LDPC_HQC_LAST        61
`define KPD_LDPC_HQC_JOB_WORDS   80:62
`define KPD_LDPC_HQC_CACHE       84:81
`define KPD_LDPC_HQC_PROT        87:85

// job to out command: one per CB of a decoded job, or one status-only command
`define KPD_LDPC_OUTC_W          71
`define KPD_LDPC_OUTC_KIND       1:0
`define KPD_LDPC_OUTC_TAG        9:2
`define KPD_LDPC_OUTC_FIRST      10
`define KPD_LDPC_OUTC_LAST       11
`define KPD_LDPC_OUTC_SEQ        15:12
`define KPD_LDPC_OUTC_KPRIME     29:16
`define KPD_LDPC_OUTC_CBS        38:30
`define KPD_LDPC_OUTC_TBS        59:39
`define KPD_LDPC_OUTC_CRC24A     60
`define KPD_LDPC_OUTC_STORED_LEN 70:61
`define KPD_LDPC_OUT_CB          2'd0
`define KPD_LDPC_OUT_DROP        2'd1
`define KPD_LDPC_OUT_MISSING     2'd2

// status beat
`define KPD_LDPC_S_TAG           7:0
`define KPD_LDPC_S_FLAGS         15:8
`define KPD_LDPC_S_TB_CRC_FAIL   8
`define KPD_LDPC_S_DESC_ERROR    9
`define KPD_LDPC_S_MISSING       10
`define KPD_LDPC_S_SHORT         11
`define KPD_LDPC_S_LONG          12
`define KPD_LDPC_S_READ_ERROR    13
`define KPD_LDPC_S_WRITE_ERROR   14
`define KPD_LDPC_S_DECODED       15
`define KPD_LDPC_S_CBS           24:16
`define KPD_LDPC_S_CB_FAILS      33:25
`define KPD_LDPC_S_STORED_LEN    43:34
`define KPD_LDPC_S_ITERATIONS    59:44
`define KPD_LDPC_ITERS_W         16

// register map, byte offsets
`define KPD_LDPC_APB_ADDR_W      12
`define KPD_LDPC_R_ID            12'h000
`define KPD_LDPC_R_VERSION       12'h004
`define KPD_LDPC_R_CTRL          12'h008
`define KPD_LDPC_R_STATUS        12'h00C
`define KPD_LDPC_R_IRQ_STATUS    12'h010
`define KPD_LDPC_R_IRQ_ENABLE    12'h014
`define KPD_LDPC_R_MAX_ITER      12'h018
`define KPD_LDPC_R_AXI_ATTR      12'h01C
`define KPD_LDPC_R_JOB_DESC0     12'h020
`define KPD_LDPC_R_JOB_PUSH      12'h040
`define KPD_LDPC_R_JOBS          12'h080
`define KPD_LDPC_R_TB_CRC_FAIL   12'h084
`define KPD_LDPC_R_CB_CRC_FAIL   12'h088
`define KPD_LDPC_R_DESC_ERRORS   12'h08C
`define KPD_LDPC_R_FRAMING       12'h090
`define KPD_LDPC_R_AXI_ERRORS    12'h094
`define KPD_LDPC_R_PUSH_REJECTS  12'h098
`define KPD_LDPC_R_ITERATIONS    12'h09C
`define KPD_LDPC_ID_VALUE        32'h4B4C4450
`define KPD_LDPC_VERSION_VALUE   32'h00010000
`define KPD_LDPC_MAX_ITER_RESET  6'd8

// interrupt bits of IRQ_STATUS and IRQ_ENABLE
`define KPD_LDPC_IRQ_W           6
`define KPD_LDPC_IRQ_JOB_DONE    0
`define KPD_LDPC_IRQ_DESC_ERROR  1
`define KPD_LDPC_IRQ_FRAMING     2
`define KPD_LDPC_IRQ_AXI_ERROR   3
`define KPD_LDPC_IRQ_CRC_FAIL    4
`define KPD_LDPC_IRQ_PUSH_REJECT 5

`endif
