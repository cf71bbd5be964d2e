// Flow table check results

// Each module reads only some of the fields
// verilator lint_off UNUSEDPARAM

// Candidate entries and the plain checks
localparam K_IMAGES = 0;
localparam K_KEY_EQUAL = K_IMAGES + 4 * WAYS * `ARD_FE_W;
localparam K_LIVE = K_KEY_EQUAL + 4 * WAYS;
localparam K_CAND = K_LIVE + 4 * WAYS;
localparam K_CAND_ENTRY = K_CAND + 4 * WAYS;
localparam K_CAND_GEN_SCANNED = K_CAND_ENTRY + `ARD_FE_W;
localparam K_AHEAD_FMARK = K_CAND_GEN_SCANNED + `ARD_GEN_W;
localparam K_COUNT = K_AHEAD_FMARK + 1;
localparam K_COUNT_UP = K_COUNT + 4 * CNT_W;
localparam K_COUNT_DOWN = K_COUNT_UP + 4 * CNT_W;
localparam K_CHECK_1 = K_COUNT_DOWN + 4 * CNT_W;
localparam K_CHECK_2 = K_CHECK_1 + 2;
localparam K_CHECK_3 = K_CHECK_2 + 4;
localparam K_CHECK_4 = K_CHECK_3 + 2;
localparam K_WIN_GROWS = K_CHECK_4 + 4;
localparam K_END_GROWS = K_WIN_GROWS + 4;
localparam K_MAXEND_GROWS = K_END_GROWS + 2;
localparam K_FIN_ACKED = K_MAXEND_GROWS + 4;
localparam K_ACK_IS_S_END = K_FIN_ACKED + 2;
localparam K_ACK_IS_R_END = K_ACK_IS_S_END + 2;
localparam K_LIVE_REG = K_ACK_IS_R_END + 2;
localparam K_LIVE_TMO = K_LIVE_REG + 2 * `ARD_NUM_TIMEOUTS;
localparam K_TMO_GE1 = K_LIVE_TMO + 2;
localparam K_TMO_GE2 = K_TMO_GE1 + 1;
localparam K_WINS = K_TMO_GE2 + 1;
localparam K_WINS_MIN1 = K_WINS + 2 * 32;
localparam K_END_LIMIT = K_WINS_MIN1 + 2 * 32;
localparam K_ACK_LIMIT = K_END_LIMIT + 2 * 32;

// SYN proxy deltas, translated checks and resend compares
localparam K_NEW_DELTA = K_ACK_LIMIT + 2 * 32;
localparam K_NEW_DELTA_ONE = K_NEW_DELTA + 32;
localparam K_CHECK_3_XS = K_NEW_DELTA_ONE + 32;
localparam K_CHECK_4_XS = K_CHECK_3_XS + 2;
localparam K_FIN_ACKED_XS = K_CHECK_4_XS + 4;
localparam K_ACK_IS_R_END_XS = K_FIN_ACKED_XS + 2;
localparam K_MAXEND_GROWS_XS = K_ACK_IS_R_END_XS + 2;
localparam K_ACK_LIMIT_XS = K_MAXEND_GROWS_XS + 4;
localparam K_CHECK_3_X1 = K_ACK_LIMIT_XS + 2 * 32;
localparam K_CHECK_4_X1 = K_CHECK_3_X1 + 2;
localparam K_FIN_ACKED_X1 = K_CHECK_4_X1 + 4;
localparam K_ACK_IS_R_END_X1 = K_FIN_ACKED_X1 + 2;
localparam K_MAXEND_GROWS_X1 = K_ACK_IS_R_END_X1 + 2;
localparam K_ACK_LIMIT_X1 = K_MAXEND_GROWS_X1 + 4;
localparam K_SEQ_C_END = K_ACK_LIMIT_X1 + 2 * 32;
localparam K_COOKIE_DELTA = K_SEQ_C_END + 2;
localparam K_RESEND_DUE = K_COOKIE_DELTA + 2;
localparam K_RESEND_ZERO = K_RESEND_DUE + 1;
localparam K_RESEND_ONE = K_RESEND_ZERO + 1;
localparam K_LIVE_HOST = K_RESEND_ONE + 1;

// Checks against a P2 record or a host insert one ahead
localparam K_P2_ACK_IS_R_END = K_LIVE_HOST + 2;
localparam K_P2_MAXEND_GROWS = K_P2_ACK_IS_R_END + 1;
localparam K_LIVE_AHEAD_HOST = K_P2_MAXEND_GROWS + 1;

localparam CHECK_FIELDS_W = K_LIVE_AHEAD_HOST + 2;

// verilator lint_on UNUSEDPARAM
