// Field offsets of the labeller's records, pipeline tokens and events.
// Included inside the labeller's modules, whose parameters give CW, SW, EW and
// the widths of asg_spk_label.vh.
// Each module uses a part of the layout.
/* verilator lint_off UNUSEDPARAM */

// REGION RECORD (fields RAM word)
localparam REC_KIND = 0;  // 2 bits
localparam REC_AREA = 2;  // 9 bits
localparam REC_BAL = 11;  // 2 bits, list A length minus list B length
localparam REC_HAS_B = 13;
localparam REC_LAST_ROW = 14;  // 2 bits, row modulo 4
localparam REC_LAST_COL = 16;  // CW bits
localparam REC_TAIL_A = 16 + CW;  // SW bits, the winner entry in a LOST record
localparam REC_HEAD_B = 16 + CW + SW;
localparam REC_TAIL_B = 16 + CW + 2 * SW;
localparam REC_ROOT = 16 + CW + 3 * SW;  // slot of the region's first pixel

localparam [1:0] KIND_LIVE = 2'd0;
localparam [1:0] KIND_TOMB = 2'd1;  // region kept
localparam [1:0] KIND_LOST = 2'd2;  // merged away

// ROW-ABOVE WORD
localparam UP_DISP = 0;  // 16 bits
localparam UP_KEPT = 16;
localparam UP_LABEL = 17;  // EW bits
localparam UP_REP_V = 17 + EW;
localparam UP_REP = 18 + EW;  // EW bits

// ROOT LIST WORD
localparam ENT_ROOT = 0;  // EW bits
localparam ENT_V = EW;

// SOURCE OF A LOOKED-UP VALUE
localparam [1:0] SRC_NONE = 2'd0;
localparam [1:0] SRC_RAM = 2'd1;
localparam [1:0] SRC_PIPE = 2'd2;  // a write of the six slots before

// PIPELINE TOKEN
localparam T_V = 0;  // slot holds a pixel or a root-list position
localparam T_LAB = 1;  // pixel of a labelled row
localparam T_FIRST = 2;
localparam T_LAST = 3;
localparam T_X = 4;  // CW bits
localparam T_CUR = 4 + CW;  // 16 bits
localparam T_CUR_V = 20 + CW;
localparam T_UP_DISP = 21 + CW;  // 16 bits
localparam T_UP_V = 37 + CW;  // pixel above valid and its word readable
localparam T_UP_KEPT = 38 + CW;
localparam T_UP_NAMED = 39 + CW;  // label above names a region
localparam T_LABEL = 40 + CW;  // EW bits
localparam T_REP_V = 40 + CW + EW;
localparam T_REP = 41 + CW + EW;
localparam T_JU = 41 + CW + 2 * EW;
localparam T_NEED = 42 + CW + 2 * EW;
localparam T_P1 = 43 + CW + 2 * EW;
localparam T_P1_SRC = 43 + CW + 3 * EW;
localparam T_ROOT = 45 + CW + 3 * EW;
localparam T_ROOT_SRC = 45 + CW + 4 * EW;
localparam T_REC = 47 + CW + 4 * EW;
localparam T_REC_SRC = 47 + CW + 4 * EW + REC_W;
localparam T_ENT_V = 49 + CW + 4 * EW + REC_W;
localparam T_ENT = 50 + CW + 4 * EW + REC_W;
localparam T_ENT_REC = 50 + CW + 5 * EW + REC_W;
localparam T_ENT_SRC = 50 + CW + 5 * EW + 2 * REC_W;
localparam T_ECC = 52 + CW + 5 * EW + 2 * REC_W;  // ECC_N pairs {uncorr, corr}
localparam ECC_N = 7;

// ECC pairs of a token, one per read
localparam E_LINE = 0;
localparam E_UP = 1;
localparam E_LIST = 2;
localparam E_HOP1 = 3;
localparam E_HOP2 = 4;
localparam E_REC = 5;
localparam E_ENT = 6;

// EVENT (writes decided for one slot)
localparam PW_W = 1 + 2 * EW;  // {valid, entry, data}
localparam FW_W = 1 + EW + REC_W;
localparam EV_PW1 = 0;
localparam EV_PW2 = PW_W;  // the replay write
localparam EV_PREC_V = 2 * PW_W;  // record of the replay target
localparam EV_PREC = 2 * PW_W + 1;
localparam EV_FW1 = 2 * PW_W + 1 + REC_W;
localparam EV_FW2 = EV_FW1 + FW_W;
localparam EV_FW3 = EV_FW2 + FW_W;
/* verilator lint_on UNUSEDPARAM */
