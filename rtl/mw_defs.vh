// Mweru-SpMV shared definitions

`ifndef MW_DEFS_VH
`define MW_DEFS_VH

// Bus widths
`define MW_AXI_ADDR_W 48
`define MW_AXI_DATA_W 256
`define MW_AXI_STRB_W 32
`define MW_AXI_ID_W 4
`define MW_AXI_LEN_W 8
`define MW_APB_ADDR_W 12
`define MW_APB_DATA_W 32
`define MW_BEAT_BYTES 32
`define MW_MAX_BURST 8

// Datapath widths
`define MW_FP_W 64
`define MW_ROW_W 15
`define MW_COL_W 16
`define MW_LEN_W 15
`define MW_CNT_W 32
`define MW_TILE_NUM_W 32
`define MW_DIM_W 32
`define MW_XADDR_W 15
`define MW_STR_W 16
`define MW_STR_WIN 4
`define MW_STR_WIN_W 3
`define MW_JOB_ID_W 2
`define MW_STATUS_W 8
`define MW_DETAIL_W 64

// Floating-point latencies
`define MW_FP_ADD_LAT 6
`define MW_FP_MUL_LAT 6

// Precision and format codes
`define MW_PREC_B64 1'b0
`define MW_PREC_B32 1'b1
`define MW_FMT_ROW 1'b0
`define MW_FMT_BLOCK 1'b1
`define MW_NAN_B64 64'h7FF8_0000_0000_0000
`define MW_NAN_B32 32'h7FC0_0000

// Build table
`define MW_LARGE_LANES 16
`define MW_LARGE_RD_PORTS 8
`define MW_LARGE_TILE 16384
`define MW_SMALL_LANES 4
`define MW_SMALL_RD_PORTS 2
`define MW_SMALL_TILE 4096
`define MW_ID_VALUE 32'h4D57_0101

// Descriptor layout, byte offsets
`define MW_DESC_BYTES 128
`define MW_DESC_BEATS 4
`define MW_DESC_CTRL 7'h00
`define MW_DESC_TAG 7'h04
`define MW_DESC_M 7'h08
`define MW_DESC_N 7'h0C
`define MW_DESC_H 7'h10
`define MW_DESC_W 7'h14
`define MW_DESC_ALPHA 7'h20
`define MW_DESC_BETA 7'h28
`define MW_DESC_XADDR 7'h30
`define MW_DESC_YADDR 7'h38
`define MW_DESC_LTADDR 7'h40
`define MW_DESC_TTADDR 7'h48

// Descriptor control word fields
`define MW_DCTL_OPCODE 7:0
`define MW_DCTL_PREC 8
`define MW_DCTL_FMT 9
`define MW_DCTL_FENCE 10
`define MW_DCTL_IRQ 11
`define MW_DCTL_LANES 23:16
`define MW_OPCODE_SPMV 8'h01

// Lane table entry, byte offsets
`define MW_LT_ENTRY_BYTES 32
`define MW_LT_VAL 5'h00
`define MW_LT_IDX 5'h08
`define MW_LT_STR 5'h10

// Tile table word per lane
`define MW_TT_WORD_BYTES 8
`define MW_TT_NNZ 31:0
`define MW_TT_STR 63:32

// Structure entry fields
`define MW_SE_CONT 15
`define MW_SE_EMPTY 14
`define MW_SE_LEN 14:0
`define MW_SE_RUN 13:0
`define MW_SE_RUN_W 14
`define MW_BLOCK_LEN 8

// Completion record layout
`define MW_REC_BYTES 32
`define MW_REC_TAG 31:0
`define MW_REC_STATUS 39:32
`define MW_REC_UNIT 47:40
`define MW_REC_VALID 63
`define MW_REC_DETAIL 127:64
`define MW_REC_CYCLES 191:128
`define MW_REC_NNZ 255:192

// Status codes
`define MW_ST_OK 8'h00
`define MW_ST_DESC_INVALID 8'h01
`define MW_ST_READ_ERROR 8'h02
`define MW_ST_WRITE_ERROR 8'h03
`define MW_ST_COLUMN_RANGE 8'h04
`define MW_ST_LENGTH_MISMATCH 8'h05
`define MW_ST_ECC_ERROR 8'h06
`define MW_ST_TIMEOUT 8'h07
`define MW_ST_PRIOR_WRITE_ERROR 8'h08

// Descriptor-invalid detail bits
`define MW_DI_OPCODE 0
`define MW_DI_LANES 1
`define MW_DI_SIZE 2
`define MW_DI_TILE 3
`define MW_DI_ALIGN 4
`define MW_DI_ADDR 5
`define MW_DI_LANE_TABLE 6

// Register offsets
`define MW_REG_ID 12'h000
`define MW_REG_BUILD 12'h004
`define MW_REG_CTRL 12'h008
`define MW_REG_STATUS 12'h00C
`define MW_REG_IRQ_STATUS 12'h010
`define MW_REG_IRQ_ENABLE 12'h014
`define MW_REG_DRING_BASE_LO 12'h018
`define MW_REG_DRING_BASE_HI 12'h01C
`define MW_REG_DRING_SIZE 12'h020
`define MW_REG_DRING_PROD 12'h024
`define MW_REG_DRING_CONS 12'h028
`define MW_REG_CRING_BASE_LO 12'h02C
`define MW_REG_CRING_BASE_HI 12'h030
`define MW_REG_CRING_SIZE 12'h034
`define MW_REG_CRING_WR 12'h038
`define MW_REG_CRING_RD 12'h03C
`define MW_REG_AXI_ATTR 12'h040
`define MW_REG_TIMEOUT 12'h044
`define MW_REG_ECC_STATUS 12'h048
`define MW_REG_ECC_INJECT 12'h04C
`define MW_REG_ECC_ENTRY 12'h058
`define MW_REG_FATAL_TAG 12'h050
`define MW_REG_FATAL_STATUS 12'h054
`define MW_REG_CNT_JOBS 12'h060
`define MW_REG_CNT_NNZ_LO 12'h064
`define MW_REG_CNT_NNZ_HI 12'h068
`define MW_REG_CNT_BUSY_LO 12'h06C
`define MW_REG_CNT_BUSY_HI 12'h070
`define MW_REG_CNT_RD_BYTES_LO 12'h074
`define MW_REG_CNT_RD_BYTES_HI 12'h078
`define MW_REG_CNT_WR_BYTES_LO 12'h07C
`define MW_REG_CNT_WR_BYTES_HI 12'h080
`define MW_REG_CNT_ECC_CORR 12'h084
`define MW_REG_CNT_ECC_UNCORR 12'h088
`define MW_REG_CNT_LANE_SEL 12'h08C
`define MW_REG_CNT_LANE_BUSY 12'h090
`define MW_REG_CNT_LANE_NNZ 12'h094
`define MW_REG_CNT_LANE_STALL_X 12'h098
`define MW_REG_CNT_LANE_STALL_STREAM 12'h09C
`define MW_REG_CNT_LANE_STALL_Y 12'h0A0

// Register fields
`define MW_CTRL_ENABLE 0
`define MW_CTRL_RESUME 1
`define MW_CTRL_SLEEP_EN 2
`define MW_CTRL_CNT_CLEAR 3
`define MW_STAT_BUSY 0
`define MW_STAT_HALTED 1
`define MW_STAT_FATAL 2
`define MW_IRQ_DONE 0
`define MW_IRQ_ERROR 1
`define MW_IRQ_FATAL 2
`define MW_FATAL_STATUS 7:0
`define MW_FATAL_SOURCE 9:8
`define MW_FATAL_SOURCE_W 2
`define MW_FSRC_JOB 2'd0
`define MW_FSRC_DESC 2'd1
`define MW_FSRC_WRITE 2'd2
`define MW_ATTR_ARCACHE 3:0
`define MW_ATTR_AWCACHE 7:4
`define MW_ATTR_ARPROT 10:8
`define MW_ATTR_AWPROT 14:12
`define MW_ATTR_ARQOS 19:16
`define MW_ATTR_AWQOS 23:20
`define MW_INJ_X_SINGLE 0
`define MW_INJ_X_DOUBLE 1
`define MW_INJ_Y_SINGLE 2
`define MW_INJ_Y_DOUBLE 3
`define MW_INJ_BIT0 14:8
`define MW_INJ_BIT1 22:16
`define MW_ECC_STAT_COUNT 15:0
`define MW_ECC_STAT_FAIL 16
`define MW_ECC_DETAIL_Y 16
`define MW_ATTR_RESET 32'h0000_0033
`define MW_TIMEOUT_RESET 32'h0010_0000
`define MW_RING_IDX_W 16

// SECDED words
`define MW_ECC_W 72
`define MW_ECC_CHECK_W 8
`define MW_ECC_BIT_W 7
`define MW_ECC_CNT_W 6

// Counter widths
`define MW_CNT_WIDE_W 64
`define MW_CNT_SEL_W 4

// Lane cycle classes, lane to counters
`define MW_LCYC_W 2
`define MW_LCYC_STREAM 2'd0
`define MW_LCYC_NNZ 2'd1
`define MW_LCYC_X 2'd2
`define MW_LCYC_Y 2'd3

// Power manager
`define MW_PWR_HOLD 4
`define MW_PWR_IDLE_LIMIT 32

// Lane job token, decoder to lane
`define MW_LJOB_TILE_END 0
`define MW_LJOB_SEG_FIRST 1
`define MW_LJOB_SEG_LAST 2
`define MW_LJOB_ROW 17:3
`define MW_LJOB_LEN 32:18
`define MW_LJOB_WIDTH 47:33
`define MW_LJOB_XBASE 62:48
`define MW_LJOB_W 63

`endif
