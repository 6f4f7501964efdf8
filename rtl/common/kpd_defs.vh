// Kenton-PDCCH shared widths, field positions and codes
`ifndef KPD_DEFS_VH
`define KPD_DEFS_VH

// block size
`define KPD_CELLS            4
`define KPD_CELL_W           2
`define KPD_CTX_PER_CELL     8
`define KPD_CTX_W            3
`define KPD_CTX_ID_W         5
`define KPD_BUFS             4
`define KPD_BUF_W            2
`define KPD_SEQ_W            8
`define KPD_CAUSE_W          16
`define KPD_CAUSES           12

// slot timing fields
`define KPD_FRAME_W          10
`define KPD_SLOT_W           7
`define KPD_BWP_W            2
`define KPD_SYM_W            4
`define KPD_MU_W             3

// LLR stream
`define KPD_LLR_W            6
`define KPD_LLRS_PER_BEAT    16
`define KPD_LLR_TDATA_W      96
`define KPD_LLR_TUSER_W      30
`define KPD_PRB_W            9
`define KPD_NPRB             275
`define KPD_REG_LLRS         18
`define KPD_ROW_W            108
`define KPD_ROW_ADDR_W       10

// TUSER fields of the LLR stream
`define KPD_TU_CELL          1:0
`define KPD_TU_SLOT          8:2
`define KPD_TU_SYM           12:9
`define KPD_TU_REG           21:13
`define KPD_TU_RE            25:22
`define KPD_TU_NRE           29:26

// result stream
`define KPD_DCI_TDATA_W      64
`define KPD_DCI_BEATS        4
`define KPD_AMAX             140
`define KPD_KMAX             164
`define KPD_KMIN             36
`define KPD_K_W              8
`define KPD_A_W              8

// result header beat
`define KPD_RH_CELL          1:0
`define KPD_RH_FRAME         11:2
`define KPD_RH_SLOT          18:12
`define KPD_RH_SYM           22:19
`define KPD_RH_SET           28:23
`define KPD_RH_AL            31:29
`define KPD_RH_CCE           39:32
`define KPD_RH_RNTI_TYPE     42:40
`define KPD_RH_SIZE          50:43
`define KPD_RH_MARGIN        62:51

// decode descriptor
`define KPD_DESC_W           64
`define KPD_D_CORESET        1:0
`define KPD_D_FIRST_SYM      5:2
`define KPD_D_LAST_SYM       9:6
`define KPD_D_CCE            17:10
`define KPD_D_AL             20:18
`define KPD_D_K              28:21
`define KPD_D_SIZE_MASK      32:29
`define KPD_D_SCR_RNTI       33
`define KPD_D_CLASS          34
`define KPD_D_RNTI_MASK      42:35
`define KPD_D_SET_MASK       52:43

// CORESET geometry carried with a gather job
`define KPD_GEOM_W           128
`define KPD_G_BITMAP         44:0
`define KPD_G_RB_OFFSET      53:45
`define KPD_G_DURATION       55:54
`define KPD_G_INTERLEAVED    56
`define KPD_G_BUNDLE         58:57
`define KPD_G_ILV_SIZE       60:59
`define KPD_G_SHIFT          69:61
`define KPD_G_NBUNDLES       78:70
`define KPD_G_ILV_COLS       87:79
`define KPD_G_NID            103:88
`define KPD_G_CRNTI          119:104
`define KPD_G_WIN_SYM        123:120

// configuration RAM: words per cell and offsets
`define KPD_CFG_WORDS        256
`define KPD_CFG_ADDR_W       10
`define KPD_CW_BWP           8'h00
`define KPD_CW_CELL_ID       8'h04
`define KPD_CW_SIZE          8'h08
`define KPD_CW_RNTI          8'h10
`define KPD_CW_CORESET       8'h20
`define KPD_CW_SSSET         8'h68
`define KPD_CORESET_WORDS    6
`define KPD_SSSET_WORDS      3
`define KPD_CORESETS_PER_BWP 3
`define KPD_SETS_PER_BWP     10

// context snapshot: words per context and offsets
`define KPD_SNAP_WORDS       64
`define KPD_SNAP_ADDR_W      11
`define KPD_SW_HEADER        6'd0
`define KPD_SW_CRNTI         6'd1
`define KPD_SW_WINDOW        6'd2
`define KPD_SW_SIZE          6'd4
`define KPD_SW_SET           6'd8
`define KPD_SW_CORESET       6'd20
`define KPD_SW_RNTI          6'd32

// descriptor RAM
`define KPD_DESC_PER_CTX     64
`define KPD_DESC_ADDR_W      11

// decoder
// A layout build may set KPD_NMAX lower (128 at least) to lay the decoder
// out at a reduced size; the list, lanes and sorter stay as they are.
`ifndef KPD_NMAX
`define KPD_NMAX             512
`endif
`define KPD_NLOG_W           4
`define KPD_CH_LLR_W         8
`define KPD_PM_W             12
`define KPD_LIST             8
`define KPD_PATH_W           3

// RNTI types
`define KPD_RNTI_C           3'd0
`define KPD_RNTI_MCS_C       3'd1
`define KPD_RNTI_CS          3'd2
`define KPD_RNTI_TC          3'd3
`define KPD_RNTI_SI          3'd4
`define KPD_RNTI_P           3'd5
`define KPD_RNTI_RA          3'd6
`define KPD_RNTI_GROUP       3'd7

// error causes, one bit each in ERR_STATUS and ERR_COUNT
`define KPD_E_TICK_OVERRUN   0
`define KPD_E_OCC_OVERFLOW   1
`define KPD_E_OCC_CROSSING   2
`define KPD_E_CSS_OVER_LIMIT 3
`define KPD_E_OVERBOOK_SCELL 4
`define KPD_E_SIZE_BUDGET    5
`define KPD_E_K_GT_E         6
`define KPD_E_CFG_GEOMETRY   7
`define KPD_E_INPUT_SHORT    8
`define KPD_E_INPUT_UNPLAN   9
`define KPD_E_INPUT_FRAMING  10
`define KPD_E_OVERBOOK_PCELL 11

`endif
