// Babbler-LLC shared definitions

`ifndef BBL_DEFS_VH
`define BBL_DEFS_VH

// Basic sizes
`define BBL_ADDR_W 40
`define BBL_LINE_ADDR_W 34
`define BBL_OFFSET_W 6
`define BBL_WORDS 16
`define BBL_WORD_W 32
`define BBL_WORD_IDX_W 4
`define BBL_MASK_W 16
`define BBL_LINE_W 512
`define BBL_HALF_W 256
`define BBL_HALF_WORDS 8
`define BBL_AGENTS 16
`define BBL_AGENT_W 4
`define BBL_NODE_W 5
`define BBL_SLICES 4
`define BBL_SLICE_W 2
`define BBL_TXN_W 5
`define BBL_TSB_ENTRIES 32
`define BBL_TSB_IDX_W 5
`define BBL_CLASS_W 2
`define BBL_CLASSES 3

// Slice select is line-address bits [1:0] (byte address bits [7:6])
`define BBL_SLICE_LSB 0

// Node IDs: agents 0 to 15, home slice s at 16 + s
`define BBL_NODE_SLICE_BIT 4

// Requester classes
`define BBL_CLASS_CPU 2'd0
`define BBL_CLASS_CU 2'd1
`define BBL_CLASS_ACC 2'd2

// Class map reset value: agents 0-3 CPU, 4-11 CU, 12-15 ACC (2 bits per agent)
`define BBL_CLASS_MAP_RESET 32'hAA55_5500

// Message types: request plane
`define BBL_MSG_W 5
`define BBL_REQ_V 5'h01
`define BBL_REQ_S 5'h02
`define BBL_REQ_WT 5'h03
`define BBL_REQ_WTDATA 5'h04
`define BBL_REQ_O 5'h05
`define BBL_REQ_ODATA 5'h06
`define BBL_REQ_WB 5'h07
`define BBL_REQ_WTFWD 5'h08

// Message types: forward plane
`define BBL_FWD_REQ_V 5'h09
`define BBL_FWD_REQ_S 5'h0A
`define BBL_FWD_REQ_O 5'h0B
`define BBL_FWD_REQ_ODATA 5'h0C
`define BBL_FWD_INV 5'h0D
`define BBL_FWD_RVK_O 5'h0E
`define BBL_FWD_WB_ACK 5'h0F
`define BBL_FWD_WTFWD 5'h10

// Message types: response plane
`define BBL_RSP_V 5'h11
`define BBL_RSP_S 5'h12
`define BBL_RSP_O 5'h13
`define BBL_RSP_ODATA 5'h14
`define BBL_RSP_INV_ACK 5'h15
`define BBL_RSP_NACK 5'h16
`define BBL_RSP_RVK_O 5'h17
`define BBL_RSP_WT 5'h18
`define BBL_RSP_WTDATA 5'h19
`define BBL_RSP_ERR 5'h1A

// Atomic operation codes (header amo field, ReqWTdata only)
`define BBL_AMO_W 4
`define BBL_AMO_SWAP 4'h0
`define BBL_AMO_ADD 4'h1
`define BBL_AMO_AND 4'h2
`define BBL_AMO_OR 4'h3
`define BBL_AMO_XOR 4'h4
`define BBL_AMO_MIN 4'h5
`define BBL_AMO_MAX 4'h6
`define BBL_AMO_MINU 4'h7
`define BBL_AMO_MAXU 4'h8
`define BBL_AMO_LAST 4'h8

// Error codes carried in the amo field of RspErr
`define BBL_ERR_TYPE 4'h1
`define BBL_ERR_MASK 4'h2
`define BBL_ERR_CLASS 4'h3
`define BBL_ERR_HOME 4'h4
`define BBL_ERR_AMO 4'h5

// Flit header, common to all three planes
`define BBL_HDR_W 84
`define BBL_HDR_TYPE_LSB 0
`define BBL_HDR_TYPE_MSB 4
`define BBL_HDR_SRC_LSB 5
`define BBL_HDR_SRC_MSB 9
`define BBL_HDR_DST_LSB 10
`define BBL_HDR_DST_MSB 14
`define BBL_HDR_ADDR_LSB 15
`define BBL_HDR_ADDR_MSB 48
`define BBL_HDR_MASK_LSB 49
`define BBL_HDR_MASK_MSB 64
`define BBL_HDR_REQ_LSB 65
`define BBL_HDR_REQ_MSB 68
`define BBL_HDR_TXN_LSB 69
`define BBL_HDR_TXN_MSB 73
`define BBL_HDR_HTXN_LSB 74
`define BBL_HDR_HTXN_MSB 78
`define BBL_HDR_AMO_LSB 79
`define BBL_HDR_AMO_MSB 82
`define BBL_HDR_HALF_BIT 83

// Request flit: header, 512-bit line payload, 16-bit word poison
`define BBL_REQ_FLIT_W 612
`define BBL_REQ_DATA_LSB 84
`define BBL_REQ_DATA_MSB 595
`define BBL_REQ_POISON_LSB 596
`define BBL_REQ_POISON_MSB 611

// Forward and response flits: header, 256-bit half-line payload, 8-bit word poison
`define BBL_HALF_FLIT_W 348
`define BBL_FLIT_DATA_LSB 84
`define BBL_FLIT_DATA_MSB 339
`define BBL_FLIT_POISON_LSB 340
`define BBL_FLIT_POISON_MSB 347

// Credit depths seen at the links
`define BBL_REQ_POOL_CREDITS 8
`define BBL_FWD_CREDITS 4
`define BBL_RSP_CREDITS 4
`define BBL_CREDIT_W 4

// Home line states (directory)
`define BBL_LSTATE_W 2
`define BBL_LSTATE_V 2'd0
`define BBL_LSTATE_S 2'd1
`define BBL_LSTATE_O 2'd2

// Directory entry: state, dirty, owned mask, owners, sharers, fatal
`define BBL_DIR_W 100
`define BBL_DIR_STATE_LSB 0
`define BBL_DIR_STATE_MSB 1
`define BBL_DIR_DIRTY_BIT 2
`define BBL_DIR_OWNED_LSB 3
`define BBL_DIR_OWNED_MSB 18
`define BBL_DIR_OWNERS_LSB 19
`define BBL_DIR_OWNERS_MSB 82
`define BBL_DIR_SHARERS_LSB 83
`define BBL_DIR_SHARERS_MSB 98
`define BBL_DIR_FATAL_BIT 99

// Directory entry with ACC_EN off: one owner per line
`define BBL_DIRC_W 24
`define BBL_DIRC_STATE_LSB 0
`define BBL_DIRC_STATE_MSB 1
`define BBL_DIRC_DIRTY_BIT 2
`define BBL_DIRC_OWNER_LSB 3
`define BBL_DIRC_OWNER_MSB 6
`define BBL_DIRC_SHARERS_LSB 7
`define BBL_DIRC_SHARERS_MSB 22
`define BBL_DIRC_FATAL_BIT 23

// SECDED: check bits for a given data width (Hamming plus overall parity)
`define BBL_ECC_WORD_W 39
`define BBL_ECC_WORD_CHECK 7

// Data-array poison: stored check pattern that always decodes as uncorrectable
`define BBL_POISON_CHECK 7'h5C
`define BBL_POISON_DATA 32'hDEAD_BEEF

// AXI4 master
`define BBL_AXI_ID_W 4
`define BBL_AXI_DATA_W 256
`define BBL_AXI_USER_W 8
`define BBL_AXI_LEN 8'd1
`define BBL_AXI_SIZE 3'd5
`define BBL_AXI_BURST_INCR 2'b01
`define BBL_AXI_RESP_OKAY 2'b00
`define BBL_AXI_RESP_SLVERR 2'b10
`define BBL_AXI_RESP_DECERR 2'b11
`define BBL_AXI_READS 16
`define BBL_AXI_WRITES 8

// APB
`define BBL_APB_ADDR_W 12
`define BBL_APB_DATA_W 32

// LLC register map (byte offsets)
`define BBL_REG_ID 12'h000
`define BBL_REG_CTRL 12'h004
`define BBL_REG_CLASS_MAP 12'h008
`define BBL_REG_WEIGHTS 12'h00C
`define BBL_REG_QUOTAS 12'h010
`define BBL_REG_WAYS_CPU 12'h014
`define BBL_REG_WAYS_CU 12'h018
`define BBL_REG_WAYS_ACC 12'h01C
`define BBL_REG_IRQ_STATUS 12'h020
`define BBL_REG_ERR_INJECT 12'h024
`define BBL_REG_IRQ_ENABLE 12'h028
`define BBL_REG_CNT_CTRL 12'h02C
`define BBL_REG_MAINT_BASE_L 12'h030
`define BBL_REG_MAINT_BASE_H 12'h034
`define BBL_REG_MAINT_LAST_L 12'h038
`define BBL_REG_MAINT_LAST_H 12'h03C
`define BBL_REG_MAINT_CMD 12'h040
`define BBL_REG_MAINT_STATUS 12'h044
`define BBL_REG_BUILD 12'h048
`define BBL_REG_SLICE_BASE 12'h100
`define BBL_REG_SLICE_STRIDE 12'h100
`define BBL_SREG_STATUS 8'h00
`define BBL_SREG_ERR_ADDR_LO 8'h04
`define BBL_SREG_ERR_ADDR_HI 8'h08
`define BBL_SREG_ERR_INFO 8'h0C
`define BBL_SREG_CE_COUNT 8'h10
`define BBL_SREG_UE_COUNT 8'h14
`define BBL_SREG_ILLEGAL_COUNT 8'h18
`define BBL_SREG_IRQ_CAUSE 8'h1C
`define BBL_SREG_ERR_LOC 8'h20
`define BBL_SREG_COUNTERS 8'h40
`define BBL_SREG_CLASS_STRIDE 8'h20
`define BBL_ID_VALUE 32'hBB11_0100

// Build register: option bits and release number
`define BBL_BUILD_AMO_BIT 0
`define BBL_BUILD_ACC_BIT 1
`define BBL_BUILD_PRED_BIT 2
`define BBL_BUILD_MINOR_LSB 8
`define BBL_BUILD_MINOR_MSB 15
`define BBL_BUILD_MAJOR_LSB 16
`define BBL_BUILD_MAJOR_MSB 23
`define BBL_RELEASE_MAJOR 8'd1
`define BBL_RELEASE_MINOR 8'd0

// Register reset values
`define BBL_WEIGHTS_RESET 32'h0004_0804
`define BBL_QUOTAS_RESET 32'h000C_0C0C
`define BBL_WAYS_RESET 32'h0000_FFFF
`define BBL_WEIGHT_W 8
`define BBL_QUOTA_W 6
`define BBL_TSB_RESERVED 4

// Interrupt causes (IRQ_ENABLE and per-slice IRQ_CAUSE bits)
`define BBL_IRQ_CAUSES 5
`define BBL_IRQ_CORRECTED 0
`define BBL_IRQ_UNCORRECTABLE 1
`define BBL_IRQ_FATAL 2
`define BBL_IRQ_AXI 3
`define BBL_IRQ_MAINT_DONE 4
`define BBL_IRQ_ENABLE_RESET 32'h0000_001E

// Error injection register fields
`define BBL_INJ_SLICE_LSB 0
`define BBL_INJ_SLICE_MSB 1
`define BBL_INJ_ARRAY_LSB 2
`define BBL_INJ_ARRAY_MSB 3
`define BBL_INJ_DOUBLE_BIT 4
`define BBL_INJ_ARMED_BIT 5
`define BBL_INJ_BIT_LSB 8
`define BBL_INJ_BIT_MSB 14
`define BBL_INJ_WORD_LSB 16
`define BBL_INJ_WORD_MSB 19
`define BBL_ARRAY_W 2
`define BBL_ARRAY_DATA 2'd0
`define BBL_ARRAY_TAG 2'd1
`define BBL_ARRAY_DIR 2'd2
`define BBL_ARRAY_AXI 2'd3
`define BBL_INJ_BIT_W 7
`define BBL_SYNDROME_W 8

// Error location register fields
`define BBL_LOC_WAY_LSB 16

// Counter control and maintenance command fields
`define BBL_CNT_FREEZE_BIT 0
`define BBL_CNT_CLEAR_BIT 1
`define BBL_MAINT_OP_W 2
`define BBL_MAINT_NONE 2'd0
`define BBL_MAINT_FLUSH 2'd1
`define BBL_MAINT_INVALIDATE 2'd2
`define BBL_MAINT_SLICES_LSB 4
`define BBL_MAINT_SLICES_MSB 7
`define BBL_ADDR_HI_W 8

// Per-class counters (index inside a class block of eight)
`define BBL_CNT_EVENTS 6
`define BBL_CNT_LOOKUPS 3'd0
`define BBL_CNT_HITS 3'd1
`define BBL_CNT_MISSES 3'd2
`define BBL_CNT_FORWARDS 3'd3
`define BBL_CNT_RETRIES 3'd4
`define BBL_CNT_ERRORS 3'd5
`define BBL_CNT_STRIDE 4

// Accelerator cache registers
`define BBL_ACC_REG_CONFIG 4'h0
`define BBL_ACC_REG_CTRL 4'h4
`define BBL_ACC_REG_STATUS 4'h8
`define BBL_ACC_REG_BUILD 4'hC
`define BBL_ACC_RETRY_RESET 8'd8
`define BBL_ACC_CTRL_FLUSH_BIT 8
`define BBL_ACC_CTRL_CLEAR_ERROR_BIT 9
`define BBL_ACC_STATUS_IDLE_BIT 0
`define BBL_ACC_STATUS_SWEEP_BIT 1
`define BBL_ACC_STATUS_WRITE_ERROR_BIT 2

// Accelerator configuration word fields
`define BBL_ACFG_R_EN_BIT 0
`define BBL_ACFG_R_OP_BIT 1
`define BBL_ACFG_R_TYPE_LSB 2
`define BBL_ACFG_R_TYPE_MSB 3
`define BBL_ACFG_R_CID_LSB 4
`define BBL_ACFG_R_CID_MSB 7
`define BBL_ACFG_W_EN_BIT 8
`define BBL_ACFG_W_OP_BIT 9
`define BBL_ACFG_W_TYPE_LSB 10
`define BBL_ACFG_W_TYPE_MSB 11
`define BBL_ACFG_W_CID_LSB 12
`define BBL_ACFG_W_CID_MSB 15
`define BBL_ACFG_RTYPE_V 2'd0
`define BBL_ACFG_RTYPE_ODATA 2'd1
`define BBL_ACFG_WTYPE_WT 2'd0
`define BBL_ACFG_WTYPE_WTFWD 2'd1
`define BBL_ACFG_WTYPE_O 2'd2

// Pipeline operation kinds
`define BBL_OP_KIND_W 3
`define BBL_OP_REQ 3'd0
`define BBL_OP_WAKE 3'd1
`define BBL_OP_DONE 3'd2
`define BBL_OP_MAINT 3'd3
`define BBL_OP_SCRUB 3'd4
`define BBL_OP_AMO 3'd5

// Type field of a maintenance operation, a code that no message uses
`define BBL_MSG_MAINT 5'h1F

// Slice resources
`define BBL_WAYS 16
`define BBL_WAY_W 4
`define BBL_WB_SLOTS 8
`define BBL_WB_SLOT_W 3
`define BBL_INGRESS_SLOTS 8
`define BBL_INGRESS_SLOT_W 3
`define BBL_TSB_COUNT_W 5

// Scrub queue entries
`define BBL_SCRUB_DEPTH 4

// MESI L2 channels of the translation unit
`define BBL_L2_GETS 2'd0
`define BBL_L2_GETM 2'd1
`define BBL_L2_PUTS 2'd2
`define BBL_L2_PUTM 2'd3
`define BBL_L2_DATA 2'd0
`define BBL_L2_PUTACK 2'd1
`define BBL_L2_FWD_GETS 2'd0
`define BBL_L2_FWD_GETM 2'd1
`define BBL_L2_FWD_INV 2'd2
`define BBL_L2_FWD_GETV 2'd3

// Accelerator datapath operations
`define BBL_DP_LOAD 3'd0
`define BBL_DP_STORE 3'd1
`define BBL_DP_AMO 3'd2
`define BBL_DP_FENCE 3'd3

`endif
