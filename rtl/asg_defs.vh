// Shared widths, fields, codes and stream formats of the stereo engine.
`ifndef ASG_DEFS_VH
`define ASG_DEFS_VH

// IDENTIFICATION
`define ASG_ID_VALUE          32'h4153_474D
`define ASG_VERSION_VALUE     32'h0001_0200

// PIXELS, DESCRIPTORS, COSTS
`define ASG_PIX_W             12
`define ASG_CENSUS_W          62
`define ASG_GRAD_W            12
`define ASG_GRADS_W           48
`define ASG_COST_W            7
`define ASG_COST_MAX          7'd127
`define ASG_LR_W              8
`define ASG_SUM_W             10
`define ASG_DISP_W            16
`define ASG_DISP_INVALID      16'hFFFF
`define ASG_MARGIN_W          6
`define ASG_CONF_W            8
`define ASG_COORD_W           16

// gradient order inside a grads bus (each field ASG_GRAD_W bits)
`define ASG_GRAD_LEFT         0
`define ASG_GRAD_UPLEFT       1
`define ASG_GRAD_UP           2
`define ASG_GRAD_UPRIGHT      3

// confidence byte
`define ASG_CONF_VALID        7
`define ASG_CONF_MEMERR       6
`define ASG_CONF_MARGIN_MSB   5

// JOB DESCRIPTOR FIELDS
`define ASG_ADDR_W            32
`define ASG_STRIDE_W          16
`define ASG_WIDTH_W           16
`define ASG_COL_W             11  // column of a stripe job, 0 to 2047
`define ASG_HEIGHT_W          16
`define ASG_HEIGHT_MIN        16'd8
`define ASG_HEIGHT_MAX        16'd2033
`define ASG_NDISP_W           8
`define ASG_PEN_W             8
`define ASG_PEN_MAX           8'd127
`define ASG_SHIFT_W           4
`define ASG_WIN_W             3
`define ASG_THRESH_W          12
`define ASG_RATIO_W           8
`define ASG_TAG_W             8
`define ASG_SPK_SIZE_W        8
`define ASG_SPK_DIFF_W        8
`define ASG_STRIPE_PASS_W     8
`define ASG_STRIPE_MARGIN_W   8

// STRIPE MODE
`define ASG_WIDTH_BYPASS_MAX  16'd2048
`define ASG_WIDTH_RECTIFY_MAX 16'd2033
`define ASG_BOUND_W           12  // pass bound column, 0 to 2048
`define ASG_STRIP_COLUMN_W    5
`define ASG_PASSES_MAX        32

// BUILD_SPK register
`define ASG_SPK_ROWS_W        6

// REGISTER OFFSETS (byte addresses on the 12-bit APB bus)
`define ASG_REG_ID            12'h000
`define ASG_REG_VERSION       12'h004
`define ASG_REG_BUILD         12'h008
`define ASG_REG_BUILD_SPK     12'h00C
`define ASG_REG_CMD           12'h010
`define ASG_REG_SUBMIT_TAG    12'h014
`define ASG_REG_STATUS        12'h018
`define ASG_REG_REFUSE        12'h01C
`define ASG_REG_COMPLETION    12'h020
`define ASG_REG_IRQ_STATUS    12'h024
`define ASG_REG_IRQ_ENABLE    12'h028
`define ASG_REG_LEFT_ADDR     12'h040
`define ASG_REG_RIGHT_ADDR    12'h044
`define ASG_REG_GRID_ADDR     12'h048
`define ASG_REG_DISP_ADDR     12'h04C
`define ASG_REG_CONF_ADDR     12'h050
`define ASG_REG_LEFT_STRIDE   12'h054
`define ASG_REG_RIGHT_STRIDE  12'h058
`define ASG_REG_GRID_STRIDE   12'h05C
`define ASG_REG_DISP_STRIDE   12'h060
`define ASG_REG_CONF_STRIDE   12'h064
`define ASG_REG_SIZE          12'h068
`define ASG_REG_DISPARITY     12'h06C
`define ASG_REG_PENALTY       12'h070
`define ASG_REG_MATCH         12'h074
`define ASG_REG_MODE          12'h078
`define ASG_REG_SPECKLE       12'h07C
`define ASG_REG_STRIPE        12'h080
`define ASG_REG_CNT_DONE      12'h100
`define ASG_REG_CNT_ABORTED   12'h104
`define ASG_REG_CNT_BUS_ERR   12'h108
`define ASG_REG_CNT_PROT_ERR  12'h10C
`define ASG_REG_CNT_CYCLES    12'h110
`define ASG_REG_CNT_MISSES    12'h114
`define ASG_REG_CNT_SPECKLE   12'h118
`define ASG_REG_ECC_CORR      12'h120
`define ASG_REG_ECC_UNCORR    12'h140

// CMD bits
`define ASG_CMD_SUBMIT        0
`define ASG_CMD_ABORT         1
`define ASG_CMD_CLEAR_CNT     2

// STATUS fields
`define ASG_STATUS_RUNNING    0
`define ASG_STATUS_ABORTING   1
`define ASG_STATUS_HALTED     2
`define ASG_STATUS_QUEUE_LSB  4
`define ASG_STATUS_QUEUE_MSB  6
`define ASG_STATUS_COMPL_LSB  8
`define ASG_STATUS_COMPL_MSB  11

// REFUSE bits (sticky, write 1 to clear)
`define ASG_REFUSE_INVALID    0
`define ASG_REFUSE_QUEUE_FULL 1
`define ASG_REFUSE_COMPL_FULL 2
`define ASG_REFUSE_ABORTING   3
`define ASG_REFUSE_HALTED     4
`define ASG_REFUSE_WIDTH      16
`define ASG_REFUSE_HEIGHT     17
`define ASG_REFUSE_DISP       18
`define ASG_REFUSE_PENALTY    19
`define ASG_REFUSE_WINDOW     20
`define ASG_REFUSE_ALIGN      21
`define ASG_REFUSE_STRIDE     22
`define ASG_REFUSE_STRIPE     23

// COMPLETION record
`define ASG_COMPL_TAG_MSB     7
`define ASG_COMPL_STATUS_LSB  8
`define ASG_COMPL_STATUS_MSB  11
`define ASG_COMPL_MEMERR      12
`define ASG_COMPL_VALID       31

// job status codes
`define ASG_JOB_DONE          4'd1
`define ASG_JOB_ABORTED       4'd2
`define ASG_JOB_BUS_ERROR     4'd3
`define ASG_JOB_PROT_ERROR    4'd4

// IRQ bits
`define ASG_IRQ_COMPLETE      0
`define ASG_IRQ_ABORT_DONE    1
`define ASG_IRQ_ERROR         2
`define ASG_IRQ_ECC           3
`define ASG_IRQ_HALT          4
`define ASG_IRQ_W             5

// RAM classes for SECDED counters
`define ASG_RAM_CLASS_CACHE   0
`define ASG_RAM_CLASS_PIXLINE 1
`define ASG_RAM_CLASS_DESC    2
`define ASG_RAM_CLASS_PATH    3
`define ASG_RAM_CLASS_GRID    4
`define ASG_RAM_CLASS_MEDIAN  5
`define ASG_RAM_CLASS_SPECKLE 6
`define ASG_RAM_CLASSES       7

// AXI
`define ASG_AXI_ID_W          4
`define ASG_AXI_DATA_W        64
`define ASG_AXI_STRB_W        8
`define ASG_AXI_LEN_W         8
`define ASG_AXI_MAX_BEATS     16
`define ASG_AXI_OUTSTANDING   8
`define ASG_AXI_SIZE_8B       3'd3
`define ASG_AXI_BURST_INCR    2'b01
`define ASG_AXI_CACHE         4'b0011
`define ASG_AXI_PROT          3'b000
`define ASG_AXI_RESP_OKAY     2'b00
`define ASG_AXI_RESP_EXOKAY   2'b01
`define ASG_AXI_RESP_SLVERR   2'b10
`define ASG_AXI_RESP_DECERR   2'b11
`define ASG_ARID_LEFT         4'd0
`define ASG_ARID_RIGHT        4'd1
`define ASG_ARID_GRID         4'd2
`define ASG_AWID_DISP         4'd0
`define ASG_AWID_CONF         4'd1

// read client request length (bytes, 1 to 4096)
`define ASG_REQ_BYTES_W       13

// read client response credit, in 64-bit words
`define ASG_RCACHE_RSP_WORDS  64
`define ASG_WARP_RSP_WORDS    16

// SECDED event counts per RAM class and cycle
`define ASG_ECC_CNT_W         4
`define ASG_ECC_INC_W         5

// drain bound after a stop, in cycles without a response
`define ASG_DRAIN_TIMEOUT     4096

`endif
