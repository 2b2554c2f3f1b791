// operation kinds
localparam AFD_OPK_W = 4;
localparam [3:0] AFD_OPK_NONE = 4'd0;
localparam [3:0] AFD_OPK_DESC = 4'd1;
localparam [3:0] AFD_OPK_INSTALL = 4'd2;
localparam [3:0] AFD_OPK_UNPIN = 4'd3;
localparam [3:0] AFD_OPK_SETPROF = 4'd4;
localparam [3:0] AFD_OPK_DELETE = 4'd5;
localparam [3:0] AFD_OPK_LOOKUP = 4'd6;
localparam [3:0] AFD_OPK_READ = 4'd7;
localparam [3:0] AFD_OPK_FLUSH_MARK = 4'd8;
localparam [3:0] AFD_OPK_INIT_SET = 4'd9;
localparam [3:0] AFD_OPK_INIT_SHARED = 4'd10;
localparam [3:0] AFD_OPK_FLUSH_SET = 4'd11;
localparam [3:0] AFD_OPK_SCRUB_SET = 4'd12;
localparam [3:0] AFD_OPK_SCRUB_SHARED = 4'd13;

// operation word, stamped in S0 and registered into S1
localparam AFD_OP_KIND = 0;
localparam AFD_OP_CLS = 4;
localparam AFD_OP_LEN = 7;
localparam AFD_OP_SIG = 21;
localparam AFD_OP_PROF = 85;
localparam AFD_OP_PIN = 89;
localparam AFD_OP_BANK = 90;
localparam AFD_OP_GEN = 91;
localparam AFD_OP_KC = 99;
localparam AFD_OP_KP = 102;
localparam AFD_OP_FMARK = 105;
localparam AFD_OP_DPROF = 113;
localparam AFD_OP_SPROF = 117;
localparam AFD_OP_LFSR = 121;
localparam AFD_OP_AR = 137;
localparam AFD_OP_EPOCH = 161;
localparam AFD_OP_W = AFD_OP_EPOCH + EPOCH_W;

// result word, registered into S8 for the drop decision
localparam AFD_RS_DESC = 0;
localparam AFD_RS_SHARED = 1;
localparam AFD_RS_FLOW = 2;
localparam AFD_RS_CLS = 16;
localparam AFD_RS_GEN = 19;
localparam AFD_RS_BANK = 27;
localparam AFD_RS_PROF = 28;
localparam AFD_RS_KC = 32;
localparam AFD_RS_KP = 35;
localparam AFD_RS_LFSR = 38;
localparam AFD_RS_AR = 54;
localparam AFD_RS_LEN = 78;
localparam AFD_RS_CT = 92;
localparam AFD_RS_CPREV = 120;
localparam AFD_RS_W = 148;
