// included inside each module body, so no include guard
/* verilator lint_off UNUSEDPARAM */

// block geometry
localparam integer PFD_N = 1024;
localparam integer PFD_LOG2N = 10;
localparam integer PFD_NA = 4;
localparam integer PFD_NU = 8;
localparam integer PFD_PAIRS = PFD_NA * PFD_NU;
localparam integer PFD_PREFIX_MIN = 16;
localparam integer PFD_PREFIX_MAX = 128;
localparam integer PFD_ITER_MAX = 8;
localparam integer PFD_QUEUE_DEPTH = 16;
localparam integer PFD_BANKS = 16;
localparam integer PFD_FLUSH_CYCLES = 8;

// port formats
localparam integer PFD_SAMPLE_W = 16;
localparam integer PFD_EST_W = 12;
localparam integer PFD_BLOCK_W = 16;
localparam integer PFD_CHECK_W = 8;
localparam integer PFD_TUSER_W = 1 + PFD_BLOCK_W + PFD_CHECK_W;
localparam integer PFD_N0_W = 20;
localparam integer PFD_EH_W = 4;
localparam integer PFD_AXIL_ADDR_W = 12;
localparam integer PFD_AXIL_DATA_W = 32;
localparam integer PFD_BITS_W = 32;
localparam integer PFD_STATUS_W = 32;
localparam integer PFD_STATUS_BEATS = 4;
localparam integer PFD_TAG_W = 8;

// transform formats
localparam integer PFD_TW_W = 16;
localparam integer PFD_TW_FRAC = 14;
localparam integer PFD_FWD_IN_W = 16;
localparam integer PFD_FWD_ACC_W = 27;
localparam integer PFD_FWD_OUT_SHIFT = 6;
localparam integer PFD_FWD_SOFT_SHIFT = 8;
localparam integer PFD_INV_IN_W = 24;
localparam integer PFD_INV_ACC_W = 35;
localparam integer PFD_INV_PEAK_BIAS = 9;
localparam integer PFD_INV_GAIN_BIAS = 13;
localparam integer PFD_R_W = 16;
localparam integer PFD_VS_W = 16;
localparam integer PFD_Z_W = 16;
localparam integer PFD_SHIFT_W = 5;

// solver formats
localparam integer PFD_VAR_W = 16;
localparam integer PFD_VAR_ONE = 32768;
localparam integer PFD_GAM_W = 18;
localparam integer PFD_GAM_NORM = 17;
localparam integer PFD_RECIP_W = 19;
localparam integer PFD_RECIP_IDX_W = 7;
localparam integer PFD_L_W = 20;
localparam integer PFD_L_FRAC = 12;
localparam integer PFD_C_W = 19;
localparam integer PFD_YS_W = 24;
localparam integer PFD_YS_FRAC = 8;
localparam integer PFD_X_W = 28;
localparam integer PFD_X_FRAC = 24;
localparam integer PFD_NORM_W = 6;
localparam integer PFD_GAIN_W = 32;
localparam integer PFD_GAIN_FRAC = 22;
localparam integer PFD_GAIN_ACC_W = 44;
localparam integer PFD_FLOOR_W = 17;
localparam integer PFD_FLOOR_MIN = 16;
localparam integer PFD_SLV_LATENCY = 60;

// combiner and metric formats
localparam integer PFD_E_W = 17;
localparam integer PFD_Y_W = 24;
localparam integer PFD_Y_FRAC = 12;
localparam integer PFD_Y_LSHIFT = 9;
localparam integer PFD_LLR_W = 8;
localparam integer PFD_LLR_MAX = 127;
localparam integer PFD_LLR_FRAC = 2;
localparam integer PFD_K2R2 = 46341;
localparam integer PFD_DEN_W = 18;
localparam integer PFD_DEN_MIN = 16;
localparam integer PFD_K16R10 = 103621;
localparam integer PFD_K10TH = 104858;
localparam integer PFD_KR10 = 20724;
localparam integer PFD_BS_W = 19;

// decoder
localparam integer PFD_STATES_MAX = 16;
localparam integer PFD_BRANCHES_MAX = 8;
localparam integer PFD_PM_W = 16;
localparam integer PFD_PM_INIT = 4096;
localparam integer PFD_WIN = 32;
localparam integer PFD_QPSK_STEPS = 1024;
localparam integer PFD_QPSK_MSG_BITS = 1022;
localparam integer PFD_QPSK_PAYLOAD_BITS = 1006;
localparam integer PFD_QAM_MSG_BITS = 3066;
localparam integer PFD_QAM_PAYLOAD_BITS = 3050;
localparam integer PFD_QAM_MESSAGE_W = 3;
localparam integer PFD_APP_W = 10;
localparam integer PFD_CRC_W = 16;
localparam integer PFD_CRC_POLY = 'h1021;
localparam integer PFD_CRC_INIT = 'hffff;

// job descriptor bus
localparam integer PFD_D_TAG = 0;
localparam integer PFD_D_BLOCK = 8;
localparam integer PFD_D_USERS = 24;
localparam integer PFD_D_ANTS = 32;
localparam integer PFD_D_PREFIX = 36;
localparam integer PFD_D_USER0 = 44;
localparam integer PFD_D_USER_W = 9;
localparam integer PFD_D_U_CAP = 0;
localparam integer PFD_D_U_BANK = 4;
localparam integer PFD_D_U_MODE = 8;
localparam integer PFD_D_INVALID = PFD_D_USER0 + PFD_NU * PFD_D_USER_W;
localparam integer PFD_DESC_W = PFD_D_INVALID + 1;

// unit boundary buses
localparam integer PFD_H_BUS_W = PFD_PAIRS * 2 * PFD_EST_W;
localparam integer PFD_R_BUS_W = PFD_NA * 2 * PFD_R_W;
localparam integer PFD_VBAR_BUS_W = PFD_NU * 2 * PFD_R_W;
localparam integer PFD_X_BUS_W = PFD_PAIRS * 2 * PFD_X_W;
localparam integer PFD_Y_BUS_W = PFD_NU * 2 * PFD_Y_W;
localparam integer PFD_Q0_BUS_W = PFD_NU * PFD_GAIN_W;
localparam integer PFD_VAR_BUS_W = PFD_NU * PFD_VAR_W;
localparam integer PFD_SH_BUS_W = PFD_NU * PFD_SHIFT_W;
localparam integer PFD_PAIR_W = 2 * 2 * PFD_SAMPLE_W;
localparam integer PFD_YPAIR_W = 2 * 2 * PFD_Y_W;
localparam integer PFD_MAP_CTX_LATENCY = 16;
localparam integer PFD_SV_W = 16;
localparam integer PFD_SV_FRAC = 14;

// user modes
localparam integer PFD_MODE_QPSK = 0;
localparam integer PFD_MODE_QAM16 = 1;

// status codes
localparam integer PFD_ST_OK = 0;
localparam integer PFD_ST_CRC = 1;
localparam integer PFD_ST_INVALID = 2;
localparam integer PFD_ST_ABORTED = 3;
localparam integer PFD_ST_MALFORMED = 4;
localparam integer PFD_ST_MISSING = 5;
localparam integer PFD_ST_TIMEOUT = 6;
localparam integer PFD_ST_WATCHDOG = 7;
localparam integer PFD_ST_PARITY = 8;

/* verilator lint_on UNUSEDPARAM */
