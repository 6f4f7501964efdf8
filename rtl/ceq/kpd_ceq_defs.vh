// kpd_ceq shared widths, field positions and codes
`ifndef KPD_CEQ_DEFS_VH
`define KPD_CEQ_DEFS_VH

// block size
`define KPD_CEQ_CELLS            4
`define KPD_CEQ_CELL_W           2
`ifndef KPD_CEQ_ANTENNAS
`define KPD_CEQ_ANTENNAS         4
`endif
`define KPD_CEQ_CORESETS         12
`define KPD_CEQ_CORESET_W        4
`define KPD_CEQ_DESCS            48
`define KPD_CEQ_NPRB             275
`define KPD_CEQ_PRB_W            9
`define KPD_CEQ_SLOT_W           7
`define KPD_CEQ_SYM_W            4

// RE input stream
`define KPD_CEQ_SAMPLE_W         16
`define KPD_CEQ_RE_W             32
`define KPD_CEQ_GROUP_RES        4
`define KPD_CEQ_GROUP_W          2
`ifndef KPD_CEQ_RE_TDATA_W
`define KPD_CEQ_RE_TDATA_W       512
`endif
`define KPD_CEQ_RE_TUSER_W       29

// TUSER fields of the RE stream
`define KPD_CEQ_TU_CELL          1:0
`define KPD_CEQ_TU_SLOT          8:2
`define KPD_CEQ_TU_SYM           12:9
`define KPD_CEQ_TU_CORESET       16:13
`define KPD_CEQ_TU_PRB           25:17
`define KPD_CEQ_TU_GROUP         27:26
`define KPD_CEQ_TU_RUN_END       28

// LLR output stream, the engine's LLR input
`define KPD_CEQ_LLR_W            6
`define KPD_CEQ_LLR_MAX          31
`define KPD_CEQ_LLRS_PER_BEAT    16
`define KPD_CEQ_LLR_TDATA_W      96
`define KPD_CEQ_LLR_TUSER_W      30
`define KPD_CEQ_RES_PER_BEAT     8
`define KPD_CEQ_REG_RES          9

// TUSER fields of the LLR stream
`define KPD_CEQ_LU_CELL          1:0
`define KPD_CEQ_LU_SLOT          8:2
`define KPD_CEQ_LU_SYM           12:9
`define KPD_CEQ_LU_REG           21:13
`define KPD_CEQ_LU_RE            25:22
`define KPD_CEQ_LU_NRE           29:26

// group stream between the units
`define KPD_CEQ_PAYLOAD_RES      3
`ifndef KPD_CEQ_PAYLOAD_W
`define KPD_CEQ_PAYLOAD_W        384
`endif
`define KPD_CEQ_GROUP_LLRS_W     36
`define KPD_CEQ_CREDIT_W         2

// CORESET descriptor, packed
`define KPD_CEQ_DESC_W           91
`define KPD_CEQ_D_VALID          0
`define KPD_CEQ_D_REF            1
`define KPD_CEQ_D_GRAN           2
`define KPD_CEQ_D_WIDTH          4:3
`define KPD_CEQ_D_DUR            6:5
`define KPD_CEQ_D_BUNDLE         8:7
`define KPD_CEQ_D_NID            24:9
`define KPD_CEQ_D_BWP_START      36:25
`define KPD_CEQ_D_FIRST_PRB      45:37
`define KPD_CEQ_D_BITMAP         90:46
`define KPD_CEQ_BITMAP_W         45
`define KPD_CEQ_NID_W            16
`define KPD_CEQ_BWP_START_W      12

// reference point codes
`define KPD_CEQ_REF_CRB0         1'b0
`define KPD_CEQ_REF_CORESET      1'b1

// precoder granularity codes
`define KPD_CEQ_GRAN_BUNDLE      1'b0
`define KPD_CEQ_GRAN_CONTIGUOUS  1'b1

// cell settings, packed
`define KPD_CEQ_CELL_CFG_W       55
`define KPD_CEQ_C_ENABLE         0
`define KPD_CEQ_C_ANTENNAS       2:1
`define KPD_CEQ_C_ALPHA          6:3
`define KPD_CEQ_C_LLR_SCALE      22:7
`define KPD_CEQ_C_NOISE_INIT     54:23

// antenna count codes
`define KPD_CEQ_ANT_1            2'd0
`define KPD_CEQ_ANT_2            2'd1
`define KPD_CEQ_ANT_4            2'd2

// DMRS sequence position
`define KPD_CEQ_RB_W             13
`define KPD_CEQ_JUMP_W           15
`define KPD_CEQ_GOLD_NC          1600
`define KPD_CEQ_REF_BITS         6
`define KPD_CEQ_CINIT_W          31
`define KPD_CEQ_DMRS_LATENCY     10

// estimator arithmetic
`define KPD_CEQ_LS_W             16
`define KPD_CEQ_SUM_W            19
`define KPD_CEQ_RECIP_W          17
`define KPD_CEQ_Z_W              35
`define KPD_CEQ_ZT_W             16
`define KPD_CEQ_SAMPLE_SQ_W      33
`define KPD_CEQ_GROUP_SQ_W       35
`define KPD_CEQ_NOISE_SUM_W      45
`define KPD_CEQ_NOISE_CNT_W      12
`define KPD_CEQ_SIGMA_W          32
`define KPD_CEQ_SCALE_W          16
`define KPD_CEQ_SHIFT_W          6
`define KPD_CEQ_SHIFT_MAX        47
`define KPD_CEQ_ALPHA_W          4

// output FIFO and credit
`define KPD_CEQ_FIFO_DEPTH       128
`define KPD_CEQ_FIFO_ADDR_W      7
`define KPD_CEQ_CREDIT_CNT_W     8
`define KPD_CEQ_FIFO_WIDTH       127

// registers
`define KPD_CEQ_ADDR_W           12
`define KPD_CEQ_ID_VALUE         32'h4B434551
`define KPD_CEQ_VERSION_VALUE    32'h01000000
`define KPD_CEQ_REG_ID           12'h000
`define KPD_CEQ_REG_VERSION      12'h004
`define KPD_CEQ_REG_CTRL         12'h008
`define KPD_CEQ_REG_STATUS       12'h00C
`define KPD_CEQ_REG_IRQ_STATUS   12'h010
`define KPD_CEQ_REG_IRQ_ENABLE   12'h014
`define KPD_CEQ_REG_COMMIT       12'h018
`define KPD_CEQ_REG_NOISE_FLOOR  12'h01C
`define KPD_CEQ_CELL_BASE        12'h100
`define KPD_CEQ_CELL_STRIDE      12'h040
`define KPD_CEQ_DESC_BASE        12'h400
`define KPD_CEQ_DESC_STRIDE      12'h010

// per-cell register offsets
`define KPD_CEQ_CR_CELL_CFG      6'h00
`define KPD_CEQ_CR_LLR_SCALE     6'h04
`define KPD_CEQ_CR_NOISE_INIT    6'h08
`define KPD_CEQ_CR_NOISE_EST     6'h0C
`define KPD_CEQ_CR_NOISE_SCALE   6'h10
`define KPD_CEQ_CR_DROPPED       6'h14
`define KPD_CEQ_CR_FRAMING       6'h18
`define KPD_CEQ_CR_OVERLAP       6'h1C
`define KPD_CEQ_CR_SATURATED     6'h20

// IRQ_STATUS bits
`define KPD_CEQ_IRQ_DROPPED      0
`define KPD_CEQ_IRQ_FRAMING      1
`define KPD_CEQ_IRQ_OVERLAP      2
`define KPD_CEQ_IRQ_FLOOR        3
`define KPD_CEQ_IRQ_COMMIT       4
`define KPD_CEQ_IRQ_BITS         5

// reset values
`define KPD_CEQ_LLR_SCALE_RESET  16'h0800
`define KPD_CEQ_NOISE_INIT_RESET 32'h00010000
`define KPD_CEQ_FLOOR_RESET      32'h00000001

`endif
