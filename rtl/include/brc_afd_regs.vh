localparam [11:0] AFD_REG_ID = 12'h000;
localparam [11:0] AFD_REG_STATUS = 12'h004;
localparam [11:0] AFD_REG_COMMIT = 12'h008;
localparam [11:0] AFD_REG_FLUSH = 12'h00c;
localparam [11:0] AFD_REG_LFSR_SEED = 12'h010;
localparam [11:0] AFD_REG_AGE_LIMIT = 12'h014;
localparam [11:0] AFD_REG_SCRUB_CFG = 12'h018;
localparam [11:0] AFD_REG_HASH_KEY_LO = 12'h020;
localparam [11:0] AFD_REG_HASH_KEY_HI = 12'h024;

localparam [11:0] AFD_REG_SNAP_CTRL = 12'h040;
localparam [11:0] AFD_REG_SNAP_ADM_PKT_LO = 12'h044;
localparam [11:0] AFD_REG_SNAP_ADM_PKT_HI = 12'h048;
localparam [11:0] AFD_REG_SNAP_ADM_BYTE_LO = 12'h04c;
localparam [11:0] AFD_REG_SNAP_ADM_BYTE_HI = 12'h050;
localparam [11:0] AFD_REG_SNAP_DRP_PKT_LO = 12'h054;
localparam [11:0] AFD_REG_SNAP_DRP_PKT_HI = 12'h058;
localparam [11:0] AFD_REG_SNAP_DRP_BYTE_LO = 12'h05c;
localparam [11:0] AFD_REG_SNAP_DRP_BYTE_HI = 12'h060;

localparam [11:0] AFD_REG_CMD_SIG_LO = 12'h080;
localparam [11:0] AFD_REG_CMD_SIG_HI = 12'h084;
localparam [11:0] AFD_REG_CMD_ARG = 12'h088;
localparam [11:0] AFD_REG_CMD_CTRL = 12'h08c;
localparam [11:0] AFD_REG_CMD_STATUS = 12'h090;
localparam [11:0] AFD_REG_CMD_RES_TAG_LO = 12'h094;
localparam [11:0] AFD_REG_CMD_RES_TAG_HI = 12'h098;
localparam [11:0] AFD_REG_CMD_RES_FLAGS = 12'h09c;
localparam [11:0] AFD_REG_CMD_RES_CT = 12'h0a0;
localparam [11:0] AFD_REG_CMD_RES_CPREV = 12'h0a4;

// current fair share of class c at AFD_REG_AR_STATUS + 4 * c
localparam [11:0] AFD_REG_AR_STATUS = 12'h0c0;

// shadow bank
localparam [11:0] AFD_REG_WIN_CFG = 12'h100;
localparam [11:0] AFD_REG_TUPD_CFG = 12'h104;

// class c at AFD_REG_CLS_BASE + AFD_REG_CLS_STRIDE * c
localparam [11:0] AFD_REG_CLS_BASE = 12'h200;
localparam [11:0] AFD_REG_CLS_STRIDE = 12'h020;
localparam [11:0] AFD_REG_CLS_QMIN = 12'h000;
localparam [11:0] AFD_REG_CLS_QMAX = 12'h004;
localparam [11:0] AFD_REG_CLS_ARMIN = 12'h008;
localparam [11:0] AFD_REG_CLS_ARMAX = 12'h00c;
localparam [11:0] AFD_REG_CLS_CTRL = 12'h010;

// weight profile p at AFD_REG_PROF_BASE + AFD_REG_PROF_STRIDE * p
localparam [11:0] AFD_REG_PROF_BASE = 12'h300;
localparam [11:0] AFD_REG_PROF_STRIDE = 12'h008;
localparam [11:0] AFD_REG_PROF_WEIGHT = 12'h000;
localparam [11:0] AFD_REG_PROF_FLOOR = 12'h004;

// fields
localparam [31:0] AFD_ID_VALUE = 32'hafd0_0100;
localparam AFD_STATUS_INIT_BUSY = 0;
localparam AFD_STATUS_COMMIT_PENDING = 1;
localparam AFD_STATUS_CMD_BUSY = 2;
localparam AFD_STATUS_FLUSH_BUSY = 3;
localparam AFD_STATUS_SCRUB_ACTIVE = 4;
localparam AFD_STATUS_GEN = 8;
localparam AFD_STATUS_EPOCH = 16;

localparam AFD_ARG_CLS = 0;
localparam AFD_ARG_PROF = 4;
localparam AFD_ARG_PIN = 8;
localparam AFD_ARG_INDEX = 16;

localparam [2:0] AFD_CMD_INSTALL = 3'd1;
localparam [2:0] AFD_CMD_UNPIN = 3'd2;
localparam [2:0] AFD_CMD_SETPROF = 3'd3;
localparam [2:0] AFD_CMD_DELETE = 3'd4;
localparam [2:0] AFD_CMD_LOOKUP = 3'd5;
localparam [2:0] AFD_CMD_READ = 3'd6;

localparam AFD_CST_BUSY = 0;
localparam AFD_CST_DONE = 1;
localparam AFD_CST_FAIL = 2;
localparam AFD_CST_HIT = 3;
localparam AFD_CST_FLOW = 16;

localparam AFD_RES_VALID = 0;
localparam AFD_RES_PIN = 1;
localparam AFD_RES_MARK = 2;
localparam AFD_RES_LIVE = 3;
localparam AFD_RES_CLS = 4;
localparam AFD_RES_PROF = 8;
localparam AFD_RES_EPOCH = 16;

localparam AFD_CLS_INC_SH = 0;
localparam AFD_CLS_DEC_SH = 4;
localparam AFD_CLS_AVG_SH = 8;
localparam AFD_CLS_DPROF = 16;
localparam AFD_CLS_SPROF = 20;

// reset values, with the age and scrub limits of brc_afd_params.vh
localparam [30:0] AFD_RST_LFSR_SEED = 31'h0000_ace1;
localparam [7:0] AFD_RST_AGE_LIMIT = (AFD_AGE_MAX < 16) ? AFD_AGE_MAX[7:0] : 8'd16;
localparam [3:0] AFD_RST_SCRUB_SHIFT = AFD_SCRUB_MAX[3:0];
localparam [31:0] AFD_RST_HASH_KEY_LO = 32'h9e37_79b9;
localparam [31:0] AFD_RST_HASH_KEY_HI = 32'h7f4a_7c15;
localparam [4:0] AFD_RST_WIN_K = 5'd16;
localparam [23:0] AFD_RST_TUPD = 24'd1024;
localparam [23:0] AFD_RST_QMIN = 24'h00_4000;
localparam [23:0] AFD_RST_QMAX = 24'h01_0000;
localparam [23:0] AFD_RST_ARMIN = 24'h00_0040;
localparam [23:0] AFD_RST_ARMAX = 24'h82_3555;
localparam [3:0] AFD_RST_INC_SH = 4'd4;
localparam [3:0] AFD_RST_DEC_SH = 4'd4;
localparam [3:0] AFD_RST_AVG_SH = 4'd6;
localparam [15:0] AFD_RST_WEIGHT = 16'h0100;
localparam [20:0] AFD_RST_FLOOR = 21'd0;
