`include "brc_afd_widths.vh"

// descriptor and flow
localparam AFD_SIG_W = `AFD_SIG_W;
localparam AFD_CLS_W = `AFD_CLS_W;
localparam AFD_NUM_CLS = `AFD_NUM_CLS;
localparam AFD_LEN_W = `AFD_LEN_W;
localparam AFD_SET_W = `AFD_SET_W;
localparam AFD_NUM_SETS = 4096;
localparam AFD_WAY_W = `AFD_WAY_W;
localparam AFD_NUM_WAYS = `AFD_NUM_WAYS;
localparam AFD_FLOW_W = `AFD_FLOW_W;
localparam AFD_TAG_W = `AFD_TAG_W;
localparam AFD_GEN_W = `AFD_GEN_W;
localparam AFD_PROF_W = `AFD_PROF_W;
localparam AFD_NUM_PROF = `AFD_NUM_PROF;

// rate and fair share
localparam AFD_CNT_W = `AFD_CNT_W;
localparam AFD_CNT_MAX = 28'hfff_ffff;
localparam AFD_KSH_W = `AFD_KSH_W;
localparam AFD_K_MIN = 14;
localparam AFD_K_MAX = 20;
localparam AFD_AR_W = `AFD_AR_W;
localparam AFD_AR_FRAC = 3;
localparam AFD_WEIGHT_W = `AFD_WEIGHT_W;
localparam AFD_WEIGHT_FRAC = 8;
localparam AFD_FLOOR_W = `AFD_FLOOR_W;
localparam AFD_QD_W = `AFD_QD_W;
localparam AFD_AVG_FRAC = 16;
localparam AFD_AVG_W = AFD_QD_W + AFD_AVG_FRAC;
localparam AFD_SHIFT_W = `AFD_SHIFT_W;
localparam AFD_TUPD_W = `AFD_TUPD_W;
localparam AFD_LFSR_W = `AFD_LFSR_W;
localparam AFD_SEED_W = `AFD_SEED_W;
localparam AFD_AGE_W = `AFD_AGE_W;

// statistics
localparam AFD_PKT_CNT_W = `AFD_PKT_CNT_W;
localparam AFD_BYTE_CNT_W = `AFD_BYTE_CNT_W;

// pipeline
localparam AFD_LATENCY = 13;
localparam AFD_CREDITS = 32;
localparam AFD_SLOT_WAIT = 32;
localparam AFD_INIT_DELAY = 16;
localparam AFD_SWEEP_VISITS = AFD_NUM_SETS + AFD_NUM_CLS;

// flow table entry, with EPOCH_W of the including module
localparam AFD_E_VALID = 0;
localparam AFD_E_PIN = 1;
localparam AFD_E_MARK = 2;
localparam AFD_E_CLS = 3;
localparam AFD_E_PROF = AFD_E_CLS + AFD_CLS_W;
localparam AFD_E_TAG = AFD_E_PROF + AFD_PROF_W;
localparam AFD_E_EPOCH = AFD_E_TAG + AFD_TAG_W;
localparam AFD_E_CT = AFD_E_EPOCH + EPOCH_W;
localparam AFD_E_CPREV = AFD_E_CT + AFD_CNT_W;
localparam AFD_ENTRY_W = AFD_E_CPREV + AFD_CNT_W;
localparam AFD_ROW_W = AFD_NUM_WAYS * AFD_ENTRY_W;

// rate record: epoch, count of the current window, count of the previous one
localparam AFD_R_EPOCH = 0;
localparam AFD_R_CT = EPOCH_W;
localparam AFD_R_CPREV = EPOCH_W + AFD_CNT_W;
localparam AFD_RATE_W = EPOCH_W + 2 * AFD_CNT_W;

// age limit range
localparam AFD_AGE_MIN = 2;
localparam AFD_AGE_MAX = (EPOCH_W >= 10) ? 255 : ((1 << (EPOCH_W - 2)) - 1);
localparam AFD_SCRUB_MIN = 4;
localparam AFD_SCRUB_MAX = (EPOCH_W > 12) ? 11 : (EPOCH_W - 1);
