`include "brc_afd_widths.vh"

module brc_afd_config #(
    parameter EPOCH_W = 12
) (
    input wire clk,
    input wire rst_n,

    // apb completer
    input  wire                       apb_psel,
    input  wire                       apb_penable,
    input  wire                       apb_pwrite,
    // byte lanes of the address and the protection type are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`AFD_APB_ADDR_W-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`AFD_APB_DATA_W-1:0] apb_pwdata,
    input  wire [`AFD_APB_STRB_W-1:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *)
    input  wire [`AFD_APB_PROT_W-1:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [`AFD_APB_DATA_W-1:0] apb_prdata,
    output reg                        apb_pready,
    output reg                        apb_pslverr,

    // status from other units
    input wire                              mtr_boundary_next,
    input wire [               EPOCH_W-1:0] mtr_epoch,
    input wire                              sch_init_start,
    input wire                              sch_init_busy,
    input wire                              sch_flush_busy,
    input wire                              sch_scrub_active,
    input wire                              lk_cres_valid,
    input wire                              lk_cres_fail,
    input wire                              lk_cres_hit,
    input wire                              lk_cres_live,
    input wire [           `AFD_FLOW_W-1:0] lk_cres_flow,
    input wire [          `AFD_ENTRY_W-1:0] lk_cres_entry,
    input wire [`AFD_NUM_CLS*`AFD_AR_W-1:0] fs_ar,
    input wire [        `AFD_PKT_CNT_W-1:0] cnt_snap_adm_pkt,
    input wire [       `AFD_BYTE_CNT_W-1:0] cnt_snap_adm_byte,
    input wire [        `AFD_PKT_CNT_W-1:0] cnt_snap_drp_pkt,
    input wire [       `AFD_BYTE_CNT_W-1:0] cnt_snap_drp_byte,

    // profile of the op at S8, registered for the drop decision
    input  wire                     lk_s8_prof_bank,
    input  wire [  `AFD_PROF_W-1:0] lk_s8_prof,
    output reg  [`AFD_WEIGHT_W-1:0] cfg_s9_weight,
    output reg  [ `AFD_FLOOR_W-1:0] cfg_s9_floor,

    // generational configuration
    output reg                                 cfg_bank,
    output reg [               `AFD_GEN_W-1:0] cfg_gen,
    output reg                                 cfg_commit,
    output reg [               `AFD_KSH_W-1:0] cfg_wshift_new,
    output reg [              `AFD_TUPD_W-1:0] cfg_tupd,
    output reg [   `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmin,
    output reg [   `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmax,
    output reg [   `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armin_next,
    output reg [   `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armax_next,
    output reg [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_inc_sh,
    output reg [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_dec_sh,
    output reg [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_avg_sh,
    output reg [ `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_dprof,
    output reg [ `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_sprof,

    // static registers
    output reg [ `AFD_SEED_W-1:0] cfg_seed,
    output reg                    cfg_seed_load,
    output reg                    cfg_init_req,
    output reg [  `AFD_SIG_W-1:0] cfg_hash_key,
    output reg [  `AFD_AGE_W-1:0] cfg_age_limit,
    output reg [`AFD_SHIFT_W-1:0] cfg_scrub_shift,

    // requests
    output reg                   cfg_cmd_req,
    output reg [ `AFD_OPK_W-1:0] cfg_cmd_kind,
    output reg [ `AFD_SIG_W-1:0] cfg_cmd_sig,
    output reg [ `AFD_CLS_W-1:0] cfg_cmd_cls,
    output reg [`AFD_PROF_W-1:0] cfg_cmd_prof,
    output reg                   cfg_cmd_pin,
    output reg [`AFD_FLOW_W-1:0] cfg_cmd_index,
    output reg                   cfg_flush_req,
    output reg [ `AFD_CLS_W-1:0] cfg_flush_cls,
    output reg                   cfg_snap_req,
    output reg [ `AFD_CLS_W-1:0] cfg_snap_cls
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  `include "brc_afd_regs.vh"

  localparam CFG_ADDR_W = 12;
  localparam CFG_DATA_W = 32;
  localparam CFG_STRB_W = 4;
  localparam CFG_WORD_LSB = 2;
  localparam CFG_K_W = 5;
  localparam CFG_CMD_OP_W = 3;
  localparam CFG_SEED_W = AFD_SEED_W;
  localparam CFG_BANK_DATA_W = 24;
  localparam CFG_CLS_QD_W = AFD_NUM_CLS * AFD_QD_W;
  localparam CFG_CLS_AR_W = AFD_NUM_CLS * AFD_AR_W;
  localparam CFG_CLS_SH_W = AFD_NUM_CLS * AFD_SHIFT_W;
  localparam CFG_CLS_PROF_W = AFD_NUM_CLS * AFD_PROF_W;
  localparam CFG_WEIGHT_W = AFD_NUM_PROF * AFD_WEIGHT_W;
  localparam CFG_FLOOR_W = AFD_NUM_PROF * AFD_FLOOR_W;
  localparam CFG_TAG_LO_W = CFG_DATA_W;
  localparam CFG_TAG_HI_W = AFD_TAG_W - CFG_TAG_LO_W;
  localparam CFG_PKT_HI_W = AFD_PKT_CNT_W - CFG_DATA_W;
  localparam CFG_BYTE_HI_W = AFD_BYTE_CNT_W - CFG_DATA_W;

  // register groups
  localparam CFG_CLS_IDX_LSB = 5;
  localparam CFG_PROF_IDX_LSB = 3;
  localparam CFG_AR_IDX_LSB = 2;
  localparam [CFG_ADDR_W-1:0] CFG_NUM_CLS = AFD_NUM_CLS;
  localparam [CFG_ADDR_W-1:0] CFG_NUM_PROF = AFD_NUM_PROF;
  localparam [CFG_ADDR_W-1:0] CFG_WORD_BYTES = 4;
  localparam [CFG_ADDR_W-1:0] CFG_AR_END = AFD_REG_AR_STATUS + CFG_WORD_BYTES * CFG_NUM_CLS;
  localparam [CFG_ADDR_W-1:0] CFG_CLS_END = AFD_REG_CLS_BASE + AFD_REG_CLS_STRIDE * CFG_NUM_CLS;
  localparam [CFG_ADDR_W-1:0] CFG_PROF_END = AFD_REG_PROF_BASE + AFD_REG_PROF_STRIDE * CFG_NUM_PROF;

  // value ranges
  localparam [CFG_K_W-1:0] CFG_K_MIN = AFD_K_MIN;
  localparam [CFG_K_W-1:0] CFG_RST_WSHIFT_K = AFD_RST_WIN_K - CFG_K_MIN;
  localparam [AFD_KSH_W-1:0] CFG_RST_WSHIFT = CFG_RST_WSHIFT_K[AFD_KSH_W-1:0];
  localparam [CFG_K_W-1:0] CFG_K_MAX = AFD_K_MAX;
  localparam [AFD_TUPD_W-1:0] CFG_TUPD_MIN = 8;
  localparam [AFD_AGE_W-1:0] CFG_AGE_MIN = AFD_AGE_MIN;
  localparam [AFD_AGE_W-1:0] CFG_AGE_MAX = AFD_AGE_MAX[AFD_AGE_W-1:0];
  localparam [AFD_SHIFT_W-1:0] CFG_SCRUB_MIN = AFD_SCRUB_MIN;
  localparam [AFD_SHIFT_W-1:0] CFG_SCRUB_MAX = AFD_SCRUB_MAX[AFD_SHIFT_W-1:0];
  localparam [CFG_CMD_OP_W-1:0] CFG_CMD_OP_MIN = AFD_CMD_INSTALL;
  localparam [CFG_CMD_OP_W-1:0] CFG_CMD_OP_MAX = AFD_CMD_READ;

  // commit drain
  localparam CFG_DRAIN_W = 4;
  localparam [CFG_DRAIN_W-1:0] CFG_DRAIN_LAST = AFD_LATENCY - 1;

  // access decode
  wire cfg_access;
  wire [CFG_ADDR_W-1:0] cfg_addr;
  wire [AFD_CLS_W-1:0] cfg_ar_idx;
  wire [AFD_CLS_W-1:0] cfg_cls_idx;
  wire [AFD_PROF_W-1:0] cfg_prof_idx;
  wire [CFG_ADDR_W-1:0] cfg_cls_reg;
  wire [CFG_ADDR_W-1:0] cfg_prof_reg;
  wire cfg_in_ar;
  wire cfg_in_cls;
  wire cfg_in_prof;
  wire cfg_mapped;
  wire cfg_refuse;
  reg [CFG_DATA_W-1:0] cfg_rdata;
  wire cfg_error;
  wire cfg_wr;

  // register selects
  wire cfg_sel_commit;
  wire cfg_sel_flush;
  wire cfg_sel_seed;
  wire cfg_sel_age;
  wire cfg_sel_scrub;
  wire cfg_sel_key_lo;
  wire cfg_sel_key_hi;
  wire cfg_sel_snap;
  wire cfg_sel_sig_lo;
  wire cfg_sel_sig_hi;
  wire cfg_sel_arg;
  wire cfg_sel_ctrl;
  wire cfg_sel_win;
  wire cfg_sel_tupd;
  wire cfg_sel_qmin;
  wire cfg_sel_qmax;
  wire cfg_sel_armin;
  wire cfg_sel_armax;
  wire cfg_sel_cls_ctrl;
  wire cfg_sel_weight;
  wire cfg_sel_floor;
  wire cfg_sel_shadow;
  wire cfg_sel_ro;
  wire cfg_sel_wo;
  wire cfg_sel_rw;

  // write values
  wire [CFG_K_W-1:0] cfg_wr_k;
  wire [AFD_TUPD_W-1:0] cfg_wr_tupd;
  wire [CFG_SEED_W-1:0] cfg_wr_seed;
  wire [AFD_AGE_W-1:0] cfg_wr_age;
  wire [AFD_SHIFT_W-1:0] cfg_wr_scrub;
  wire [CFG_CMD_OP_W-1:0] cfg_wr_op;
  wire cfg_bad_k;
  wire cfg_bad_tupd;
  wire cfg_bad_seed;
  wire cfg_bad_age;
  wire cfg_bad_scrub;
  wire cfg_bad_op;

  // programmed static values
  reg [AFD_AGE_W-1:0] cfg_age_prog;
  reg [AFD_SIG_W-1:0] cfg_key_prog;

  // commit
  reg cfg_commit_wait;
  wire cfg_next_bank;
  reg cfg_drain;
  reg [CFG_DRAIN_W-1:0] cfg_drain_count;
  wire cfg_commit_write;
  wire cfg_commit_next;
  wire cfg_refill;
  wire cfg_commit_pending;

  // table command
  reg [AFD_SIG_W-1:0] cfg_arg_sig;
  reg [AFD_CLS_W-1:0] cfg_arg_cls;
  reg [AFD_PROF_W-1:0] cfg_arg_prof;
  reg cfg_arg_pin;
  reg [AFD_FLOW_W-1:0] cfg_arg_index;
  reg cfg_cmd_busy;
  reg cfg_cmd_done;
  reg cfg_res_fail;
  reg cfg_res_hit;
  reg cfg_res_live;
  reg [AFD_FLOW_W-1:0] cfg_res_flow;
  reg [AFD_ENTRY_W-1:0] cfg_res_entry;

  // flush
  reg cfg_flush_own;
  reg cfg_flush_seen;
  wire cfg_flush_busy;

  // register words
  wire [CFG_DATA_W-1:0] cfg_status_word;
  wire [CFG_DATA_W-1:0] cfg_arg_word;
  wire [CFG_DATA_W-1:0] cfg_cmd_status_word;
  wire [CFG_DATA_W-1:0] cfg_res_flags_word;
  wire [CFG_DATA_W-1:0] cfg_ar_word[0:AFD_NUM_CLS-1];
  wire [CFG_DATA_W-1:0] cfg_cls_word[0:AFD_NUM_CLS-1];
  wire [CFG_DATA_W-1:0] cfg_prof_word[0:AFD_NUM_PROF-1];

  // banks
  wire cfg_bank0_we;
  wire cfg_bank1_we;
  wire cfg_bank0_load;
  wire cfg_bank1_load;
  wire [AFD_KSH_W-1:0] cfg_bank0_wshift;
  wire [AFD_TUPD_W-1:0] cfg_bank0_tupd;
  wire [CFG_CLS_QD_W-1:0] cfg_bank0_qmin;
  wire [CFG_CLS_QD_W-1:0] cfg_bank0_qmax;
  wire [CFG_CLS_AR_W-1:0] cfg_bank0_armin;
  wire [CFG_CLS_AR_W-1:0] cfg_bank0_armax;
  wire [CFG_CLS_SH_W-1:0] cfg_bank0_inc_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_bank0_dec_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_bank0_avg_sh;
  wire [CFG_CLS_PROF_W-1:0] cfg_bank0_dprof;
  wire [CFG_CLS_PROF_W-1:0] cfg_bank0_sprof;
  wire [CFG_WEIGHT_W-1:0] cfg_bank0_weight;
  wire [CFG_FLOOR_W-1:0] cfg_bank0_floor;
  wire [AFD_KSH_W-1:0] cfg_bank1_wshift;
  wire [AFD_TUPD_W-1:0] cfg_bank1_tupd;
  wire [CFG_CLS_QD_W-1:0] cfg_bank1_qmin;
  wire [CFG_CLS_QD_W-1:0] cfg_bank1_qmax;
  wire [CFG_CLS_AR_W-1:0] cfg_bank1_armin;
  wire [CFG_CLS_AR_W-1:0] cfg_bank1_armax;
  wire [CFG_CLS_SH_W-1:0] cfg_bank1_inc_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_bank1_dec_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_bank1_avg_sh;
  wire [CFG_CLS_PROF_W-1:0] cfg_bank1_dprof;
  wire [CFG_CLS_PROF_W-1:0] cfg_bank1_sprof;
  wire [CFG_WEIGHT_W-1:0] cfg_bank1_weight;
  wire [CFG_FLOOR_W-1:0] cfg_bank1_floor;

  // shadow bank for reads
  wire [AFD_KSH_W-1:0] cfg_shadow_wshift;
  wire [AFD_TUPD_W-1:0] cfg_shadow_tupd;
  wire [CFG_CLS_QD_W-1:0] cfg_shadow_qmin;
  wire [CFG_CLS_QD_W-1:0] cfg_shadow_qmax;
  wire [CFG_CLS_AR_W-1:0] cfg_shadow_armin;
  wire [CFG_CLS_AR_W-1:0] cfg_shadow_armax;
  wire [CFG_CLS_SH_W-1:0] cfg_shadow_inc_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_shadow_dec_sh;
  wire [CFG_CLS_SH_W-1:0] cfg_shadow_avg_sh;
  wire [CFG_CLS_PROF_W-1:0] cfg_shadow_dprof;
  wire [CFG_CLS_PROF_W-1:0] cfg_shadow_sprof;
  wire [CFG_WEIGHT_W-1:0] cfg_shadow_weight;
  wire [CFG_FLOOR_W-1:0] cfg_shadow_floor;
  wire [CFG_K_W-1:0] cfg_shadow_k;

  // profile read
  wire [CFG_WEIGHT_W-1:0] cfg_s8_weight;
  wire [CFG_FLOOR_W-1:0] cfg_s8_floor;
  wire [AFD_WEIGHT_W-1:0] cfg_s8_weight_prof[0:AFD_NUM_PROF-1];
  wire [AFD_FLOOR_W-1:0] cfg_s8_floor_prof[0:AFD_NUM_PROF-1];

  // first access cycle, the operation is carried out at its end
  assign cfg_access = apb_psel & apb_penable & ~apb_pready;
  assign cfg_addr = {apb_paddr[CFG_ADDR_W-1:CFG_WORD_LSB], {CFG_WORD_LSB{1'b0}}};

  // every group base is aligned to the size of its group, so indices are address bits
  assign cfg_ar_idx = cfg_addr[CFG_AR_IDX_LSB+:AFD_CLS_W];
  assign cfg_cls_idx = cfg_addr[CFG_CLS_IDX_LSB+:AFD_CLS_W];
  assign cfg_prof_idx = cfg_addr[CFG_PROF_IDX_LSB+:AFD_PROF_W];
  assign cfg_cls_reg = cfg_addr & (AFD_REG_CLS_STRIDE - 1'b1);
  assign cfg_prof_reg = cfg_addr & (AFD_REG_PROF_STRIDE - 1'b1);
  assign cfg_in_ar = (cfg_addr >= AFD_REG_AR_STATUS) && (cfg_addr < CFG_AR_END);
  assign cfg_in_cls = (cfg_addr >= AFD_REG_CLS_BASE) && (cfg_addr < CFG_CLS_END);
  assign cfg_in_prof = (cfg_addr >= AFD_REG_PROF_BASE) && (cfg_addr < CFG_PROF_END);

  // write values and ranges
  assign cfg_wr_k = apb_pwdata[CFG_K_W-1:0];
  assign cfg_wr_tupd = apb_pwdata[AFD_TUPD_W-1:0];
  assign cfg_wr_seed = apb_pwdata[CFG_SEED_W-1:0];
  assign cfg_wr_age = apb_pwdata[AFD_AGE_W-1:0];
  assign cfg_wr_scrub = apb_pwdata[AFD_SHIFT_W-1:0];
  assign cfg_wr_op = apb_pwdata[CFG_CMD_OP_W-1:0];
  assign cfg_bad_k = (cfg_wr_k < CFG_K_MIN) || (cfg_wr_k > CFG_K_MAX);
  assign cfg_bad_tupd = cfg_wr_tupd < CFG_TUPD_MIN;
  assign cfg_bad_seed = cfg_wr_seed == {CFG_SEED_W{1'b0}};
  // the upper age bound is the field maximum when EPOCH_W is 10 or more
  /* verilator lint_off CMPCONST */
  assign cfg_bad_age = (cfg_wr_age < CFG_AGE_MIN) || (cfg_wr_age > CFG_AGE_MAX);
  /* verilator lint_on CMPCONST */
  assign cfg_bad_scrub = (cfg_wr_scrub < CFG_SCRUB_MIN) || (cfg_wr_scrub > CFG_SCRUB_MAX);
  assign cfg_bad_op = (cfg_wr_op < CFG_CMD_OP_MIN) || (cfg_wr_op > CFG_CMD_OP_MAX);

  // register words
  assign cfg_status_word = {
    {(CFG_DATA_W - AFD_STATUS_EPOCH - EPOCH_W) {1'b0}},
    mtr_epoch,
    cfg_gen,
    {(AFD_STATUS_GEN - AFD_STATUS_SCRUB_ACTIVE - 1) {1'b0}},
    sch_scrub_active,
    cfg_flush_busy,
    cfg_cmd_busy,
    cfg_commit_pending,
    sch_init_busy
  };
  assign cfg_arg_word = {
    {(CFG_DATA_W - AFD_ARG_INDEX - AFD_FLOW_W) {1'b0}},
    cfg_arg_index,
    {(AFD_ARG_INDEX - AFD_ARG_PIN - 1) {1'b0}},
    cfg_arg_pin,
    cfg_arg_prof,
    {(AFD_ARG_PROF - AFD_ARG_CLS - AFD_CLS_W) {1'b0}},
    cfg_arg_cls
  };
  assign cfg_cmd_status_word = {
    {(CFG_DATA_W - AFD_CST_FLOW - AFD_FLOW_W) {1'b0}},
    cfg_res_flow,
    {(AFD_CST_FLOW - AFD_CST_HIT - 1) {1'b0}},
    cfg_res_hit,
    cfg_res_fail,
    cfg_cmd_done,
    cfg_cmd_busy
  };
  assign cfg_res_flags_word = {
    {(CFG_DATA_W - AFD_RES_EPOCH - EPOCH_W) {1'b0}},
    cfg_res_entry[AFD_E_EPOCH+:EPOCH_W],
    {(AFD_RES_EPOCH - AFD_RES_PROF - AFD_PROF_W) {1'b0}},
    cfg_res_entry[AFD_E_PROF+:AFD_PROF_W],
    {(AFD_RES_PROF - AFD_RES_CLS - AFD_CLS_W) {1'b0}},
    cfg_res_entry[AFD_E_CLS+:AFD_CLS_W],
    cfg_res_live,
    cfg_res_entry[AFD_E_MARK],
    cfg_res_entry[AFD_E_PIN],
    cfg_res_entry[AFD_E_VALID]
  };
  // register selects
  assign cfg_sel_commit = cfg_addr == AFD_REG_COMMIT;
  assign cfg_sel_flush = cfg_addr == AFD_REG_FLUSH;
  assign cfg_sel_seed = cfg_addr == AFD_REG_LFSR_SEED;
  assign cfg_sel_age = cfg_addr == AFD_REG_AGE_LIMIT;
  assign cfg_sel_scrub = cfg_addr == AFD_REG_SCRUB_CFG;
  assign cfg_sel_key_lo = cfg_addr == AFD_REG_HASH_KEY_LO;
  assign cfg_sel_key_hi = cfg_addr == AFD_REG_HASH_KEY_HI;
  assign cfg_sel_snap = cfg_addr == AFD_REG_SNAP_CTRL;
  assign cfg_sel_sig_lo = cfg_addr == AFD_REG_CMD_SIG_LO;
  assign cfg_sel_sig_hi = cfg_addr == AFD_REG_CMD_SIG_HI;
  assign cfg_sel_arg = cfg_addr == AFD_REG_CMD_ARG;
  assign cfg_sel_ctrl = cfg_addr == AFD_REG_CMD_CTRL;
  assign cfg_sel_win = cfg_addr == AFD_REG_WIN_CFG;
  assign cfg_sel_tupd = cfg_addr == AFD_REG_TUPD_CFG;
  assign cfg_sel_qmin = cfg_in_cls & (cfg_cls_reg == AFD_REG_CLS_QMIN);
  assign cfg_sel_qmax = cfg_in_cls & (cfg_cls_reg == AFD_REG_CLS_QMAX);
  assign cfg_sel_armin = cfg_in_cls & (cfg_cls_reg == AFD_REG_CLS_ARMIN);
  assign cfg_sel_armax = cfg_in_cls & (cfg_cls_reg == AFD_REG_CLS_ARMAX);
  assign cfg_sel_cls_ctrl = cfg_in_cls & (cfg_cls_reg == AFD_REG_CLS_CTRL);
  assign cfg_sel_weight = cfg_in_prof & (cfg_prof_reg == AFD_REG_PROF_WEIGHT);
  assign cfg_sel_floor = cfg_in_prof & (cfg_prof_reg == AFD_REG_PROF_FLOOR);
  assign cfg_sel_shadow = cfg_sel_win | cfg_sel_tupd | cfg_sel_qmin | cfg_sel_qmax | cfg_sel_armin |
      cfg_sel_armax | cfg_sel_cls_ctrl | cfg_sel_weight | cfg_sel_floor;

  // register types, everything else is unmapped
  assign cfg_sel_ro = (cfg_addr == AFD_REG_ID) | (cfg_addr == AFD_REG_STATUS) |
      ((cfg_addr >= AFD_REG_SNAP_ADM_PKT_LO) & (cfg_addr <= AFD_REG_SNAP_DRP_BYTE_HI)) |
      (cfg_addr == AFD_REG_CMD_STATUS) |
      ((cfg_addr >= AFD_REG_CMD_RES_TAG_LO) & (cfg_addr <= AFD_REG_CMD_RES_CPREV)) | cfg_in_ar;
  assign cfg_sel_wo = cfg_sel_commit | cfg_sel_flush | cfg_sel_snap | cfg_sel_ctrl;
  assign cfg_sel_rw = cfg_sel_seed | cfg_sel_age | cfg_sel_scrub | cfg_sel_key_lo | cfg_sel_key_hi |
      cfg_sel_sig_lo | cfg_sel_sig_hi | cfg_sel_arg | cfg_sel_shadow;
  assign cfg_mapped = cfg_sel_ro | cfg_sel_wo | cfg_sel_rw;

  // writes refused for their value or for the state of the block
  assign cfg_refuse = ((cfg_sel_commit | cfg_sel_shadow) & cfg_commit_pending) |
      (cfg_sel_flush & cfg_flush_busy) | (cfg_sel_ctrl & (cfg_cmd_busy | cfg_bad_op)) |
      (cfg_sel_seed & cfg_bad_seed) | (cfg_sel_age & cfg_bad_age) |
      (cfg_sel_scrub & cfg_bad_scrub) | (cfg_sel_win & cfg_bad_k) | (cfg_sel_tupd & cfg_bad_tupd);

  assign cfg_error = ~cfg_mapped |
      (apb_pwrite & (cfg_sel_ro | (apb_pstrb != {CFG_STRB_W{1'b1}}) | cfg_refuse));
  assign cfg_wr = cfg_access & apb_pwrite & ~cfg_error;

  genvar c;
  genvar p;

  // read words of each class and profile, shadow bank
  generate
    for (c = 0; c < AFD_NUM_CLS; c = c + 1) begin : g_cls_word
      wire [CFG_DATA_W-1:0] cfg_ctrl_word;

      assign cfg_ctrl_word = {
        {(CFG_DATA_W - AFD_CLS_SPROF - AFD_PROF_W) {1'b0}},
        cfg_shadow_sprof[c*AFD_PROF_W+:AFD_PROF_W],
        cfg_shadow_dprof[c*AFD_PROF_W+:AFD_PROF_W],
        {(AFD_CLS_DPROF - AFD_CLS_AVG_SH - AFD_SHIFT_W) {1'b0}},
        cfg_shadow_avg_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W],
        cfg_shadow_dec_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W],
        cfg_shadow_inc_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W]
      };
      assign cfg_ar_word[c] = {{(CFG_DATA_W - AFD_AR_W) {1'b0}}, fs_ar[c*AFD_AR_W+:AFD_AR_W]};
      assign cfg_cls_word[c] =
          cfg_sel_qmin ? {{(CFG_DATA_W - AFD_QD_W) {1'b0}}, cfg_shadow_qmin[c*AFD_QD_W+:AFD_QD_W]} :
          cfg_sel_qmax ? {{(CFG_DATA_W - AFD_QD_W) {1'b0}}, cfg_shadow_qmax[c*AFD_QD_W+:AFD_QD_W]} :
          cfg_sel_armin ? {{(CFG_DATA_W - AFD_AR_W) {1'b0}}, cfg_shadow_armin[c*AFD_AR_W+:AFD_AR_W]} :
          cfg_sel_armax ? {{(CFG_DATA_W - AFD_AR_W) {1'b0}}, cfg_shadow_armax[c*AFD_AR_W+:AFD_AR_W]} :
          cfg_sel_cls_ctrl ? cfg_ctrl_word : {CFG_DATA_W{1'b0}};
    end

    for (p = 0; p < AFD_NUM_PROF; p = p + 1) begin : g_prof_word
      assign cfg_prof_word[p] = cfg_sel_weight ?
          {{(CFG_DATA_W - AFD_WEIGHT_W) {1'b0}}, cfg_shadow_weight[p*AFD_WEIGHT_W+:AFD_WEIGHT_W]} :
          {{(CFG_DATA_W - AFD_FLOOR_W) {1'b0}}, cfg_shadow_floor[p*AFD_FLOOR_W+:AFD_FLOOR_W]};
    end
  endgenerate

  // read data, write-only words read zero
  always @(*) begin
    cfg_rdata = {CFG_DATA_W{1'b0}};
    case (cfg_addr)
      AFD_REG_ID: cfg_rdata = AFD_ID_VALUE;
      AFD_REG_STATUS: cfg_rdata = cfg_status_word;
      AFD_REG_LFSR_SEED: cfg_rdata[CFG_SEED_W-1:0] = cfg_seed;
      AFD_REG_AGE_LIMIT: cfg_rdata[AFD_AGE_W-1:0] = cfg_age_prog;
      AFD_REG_SCRUB_CFG: cfg_rdata[AFD_SHIFT_W-1:0] = cfg_scrub_shift;
      AFD_REG_HASH_KEY_LO: cfg_rdata = cfg_key_prog[0+:CFG_DATA_W];
      AFD_REG_HASH_KEY_HI: cfg_rdata = cfg_key_prog[CFG_DATA_W+:CFG_DATA_W];
      AFD_REG_SNAP_ADM_PKT_LO: cfg_rdata = cnt_snap_adm_pkt[0+:CFG_DATA_W];
      AFD_REG_SNAP_ADM_PKT_HI: begin
        cfg_rdata[CFG_PKT_HI_W-1:0] = cnt_snap_adm_pkt[CFG_DATA_W+:CFG_PKT_HI_W];
      end
      AFD_REG_SNAP_ADM_BYTE_LO: cfg_rdata = cnt_snap_adm_byte[0+:CFG_DATA_W];
      AFD_REG_SNAP_ADM_BYTE_HI: begin
        cfg_rdata[CFG_BYTE_HI_W-1:0] = cnt_snap_adm_byte[CFG_DATA_W+:CFG_BYTE_HI_W];
      end
      AFD_REG_SNAP_DRP_PKT_LO: cfg_rdata = cnt_snap_drp_pkt[0+:CFG_DATA_W];
      AFD_REG_SNAP_DRP_PKT_HI: begin
        cfg_rdata[CFG_PKT_HI_W-1:0] = cnt_snap_drp_pkt[CFG_DATA_W+:CFG_PKT_HI_W];
      end
      AFD_REG_SNAP_DRP_BYTE_LO: cfg_rdata = cnt_snap_drp_byte[0+:CFG_DATA_W];
      AFD_REG_SNAP_DRP_BYTE_HI: begin
        cfg_rdata[CFG_BYTE_HI_W-1:0] = cnt_snap_drp_byte[CFG_DATA_W+:CFG_BYTE_HI_W];
      end
      AFD_REG_CMD_SIG_LO: cfg_rdata = cfg_arg_sig[0+:CFG_DATA_W];
      AFD_REG_CMD_SIG_HI: cfg_rdata = cfg_arg_sig[CFG_DATA_W+:CFG_DATA_W];
      AFD_REG_CMD_ARG: cfg_rdata = cfg_arg_word;
      AFD_REG_CMD_STATUS: cfg_rdata = cfg_cmd_status_word;
      AFD_REG_CMD_RES_TAG_LO: cfg_rdata = cfg_res_entry[AFD_E_TAG+:CFG_TAG_LO_W];
      AFD_REG_CMD_RES_TAG_HI: begin
        cfg_rdata[CFG_TAG_HI_W-1:0] = cfg_res_entry[AFD_E_TAG+CFG_TAG_LO_W+:CFG_TAG_HI_W];
      end
      AFD_REG_CMD_RES_FLAGS: cfg_rdata = cfg_res_flags_word;
      AFD_REG_CMD_RES_CT: cfg_rdata[AFD_CNT_W-1:0] = cfg_res_entry[AFD_E_CT+:AFD_CNT_W];
      AFD_REG_CMD_RES_CPREV: cfg_rdata[AFD_CNT_W-1:0] = cfg_res_entry[AFD_E_CPREV+:AFD_CNT_W];
      AFD_REG_WIN_CFG: cfg_rdata[CFG_K_W-1:0] = cfg_shadow_k;
      AFD_REG_TUPD_CFG: cfg_rdata[AFD_TUPD_W-1:0] = cfg_shadow_tupd;
      default: begin
      end
    endcase

    if (cfg_in_ar) begin
      cfg_rdata = cfg_ar_word[cfg_ar_idx];
    end
    if (cfg_in_cls) begin
      cfg_rdata = cfg_cls_word[cfg_cls_idx];
    end
    if (cfg_in_prof) begin
      cfg_rdata = cfg_prof_word[cfg_prof_idx];
    end
  end

  // apb response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= {CFG_DATA_W{1'b0}};
    end else begin
      apb_pready  <= cfg_access;
      apb_pslverr <= cfg_access & cfg_error;
      apb_prdata  <= (cfg_access & ~apb_pwrite & ~cfg_error) ? cfg_rdata : {CFG_DATA_W{1'b0}};
    end
  end

  // commit, swap and refill
  assign cfg_commit_write = cfg_wr & cfg_sel_commit & apb_pwdata[0];
  assign cfg_commit_next = mtr_boundary_next & (cfg_commit_wait | cfg_commit_write);
  assign cfg_refill = cfg_drain & (cfg_drain_count == {CFG_DRAIN_W{1'b0}});
  assign cfg_commit_pending = cfg_commit_wait | cfg_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_commit_wait <= 1'b0;
      cfg_commit <= 1'b0;
      cfg_drain <= 1'b0;
      cfg_drain_count <= {CFG_DRAIN_W{1'b0}};
      cfg_bank <= 1'b0;
      cfg_gen <= {AFD_GEN_W{1'b0}};
    end else begin
      cfg_commit <= cfg_commit_next;

      if (cfg_commit_write) begin
        cfg_commit_wait <= 1'b1;
      end

      if (cfg_commit) begin
        cfg_commit_wait <= 1'b0;
        cfg_drain <= 1'b1;
        cfg_drain_count <= CFG_DRAIN_LAST;
        cfg_bank <= ~cfg_bank;
        cfg_gen <= cfg_gen + 1'b1;
      end else if (cfg_refill) begin
        cfg_drain <= 1'b0;
      end else if (cfg_drain) begin
        cfg_drain_count <= cfg_drain_count - 1'b1;
      end
    end
  end

  // banks
  assign cfg_bank0_we   = cfg_wr & cfg_sel_shadow & cfg_bank;
  assign cfg_bank1_we   = cfg_wr & cfg_sel_shadow & ~cfg_bank;
  assign cfg_bank0_load = cfg_refill & cfg_bank;
  assign cfg_bank1_load = cfg_refill & ~cfg_bank;

  brc_afd_config_bank #(
      .EPOCH_W(EPOCH_W)
  ) u_bank0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_we         (cfg_bank0_we),
      .cfg_wsel_win   (cfg_sel_win),
      .cfg_wsel_tupd  (cfg_sel_tupd),
      .cfg_wsel_qmin  (cfg_sel_qmin),
      .cfg_wsel_qmax  (cfg_sel_qmax),
      .cfg_wsel_armin (cfg_sel_armin),
      .cfg_wsel_armax (cfg_sel_armax),
      .cfg_wsel_ctrl  (cfg_sel_cls_ctrl),
      .cfg_wsel_weight(cfg_sel_weight),
      .cfg_wsel_floor (cfg_sel_floor),
      .cfg_wcls       (cfg_cls_idx),
      .cfg_wprof      (cfg_prof_idx),
      .cfg_wdata      (apb_pwdata[CFG_BANK_DATA_W-1:0]),
      .cfg_load       (cfg_bank0_load),
      .cfg_load_wshift(cfg_bank1_wshift),
      .cfg_load_tupd  (cfg_bank1_tupd),
      .cfg_load_qmin  (cfg_bank1_qmin),
      .cfg_load_qmax  (cfg_bank1_qmax),
      .cfg_load_armin (cfg_bank1_armin),
      .cfg_load_armax (cfg_bank1_armax),
      .cfg_load_inc_sh(cfg_bank1_inc_sh),
      .cfg_load_dec_sh(cfg_bank1_dec_sh),
      .cfg_load_avg_sh(cfg_bank1_avg_sh),
      .cfg_load_dprof (cfg_bank1_dprof),
      .cfg_load_sprof (cfg_bank1_sprof),
      .cfg_load_weight(cfg_bank1_weight),
      .cfg_load_floor (cfg_bank1_floor),
      .cfg_wshift     (cfg_bank0_wshift),
      .cfg_tupd       (cfg_bank0_tupd),
      .cfg_qmin       (cfg_bank0_qmin),
      .cfg_qmax       (cfg_bank0_qmax),
      .cfg_armin      (cfg_bank0_armin),
      .cfg_armax      (cfg_bank0_armax),
      .cfg_inc_sh     (cfg_bank0_inc_sh),
      .cfg_dec_sh     (cfg_bank0_dec_sh),
      .cfg_avg_sh     (cfg_bank0_avg_sh),
      .cfg_dprof      (cfg_bank0_dprof),
      .cfg_sprof      (cfg_bank0_sprof),
      .cfg_weight     (cfg_bank0_weight),
      .cfg_floor      (cfg_bank0_floor)
  );

  brc_afd_config_bank #(
      .EPOCH_W(EPOCH_W)
  ) u_bank1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_we         (cfg_bank1_we),
      .cfg_wsel_win   (cfg_sel_win),
      .cfg_wsel_tupd  (cfg_sel_tupd),
      .cfg_wsel_qmin  (cfg_sel_qmin),
      .cfg_wsel_qmax  (cfg_sel_qmax),
      .cfg_wsel_armin (cfg_sel_armin),
      .cfg_wsel_armax (cfg_sel_armax),
      .cfg_wsel_ctrl  (cfg_sel_cls_ctrl),
      .cfg_wsel_weight(cfg_sel_weight),
      .cfg_wsel_floor (cfg_sel_floor),
      .cfg_wcls       (cfg_cls_idx),
      .cfg_wprof      (cfg_prof_idx),
      .cfg_wdata      (apb_pwdata[CFG_BANK_DATA_W-1:0]),
      .cfg_load       (cfg_bank1_load),
      .cfg_load_wshift(cfg_bank0_wshift),
      .cfg_load_tupd  (cfg_bank0_tupd),
      .cfg_load_qmin  (cfg_bank0_qmin),
      .cfg_load_qmax  (cfg_bank0_qmax),
      .cfg_load_armin (cfg_bank0_armin),
      .cfg_load_armax (cfg_bank0_armax),
      .cfg_load_inc_sh(cfg_bank0_inc_sh),
      .cfg_load_dec_sh(cfg_bank0_dec_sh),
      .cfg_load_avg_sh(cfg_bank0_avg_sh),
      .cfg_load_dprof (cfg_bank0_dprof),
      .cfg_load_sprof (cfg_bank0_sprof),
      .cfg_load_weight(cfg_bank0_weight),
      .cfg_load_floor (cfg_bank0_floor),
      .cfg_wshift     (cfg_bank1_wshift),
      .cfg_tupd       (cfg_bank1_tupd),
      .cfg_qmin       (cfg_bank1_qmin),
      .cfg_qmax       (cfg_bank1_qmax),
      .cfg_armin      (cfg_bank1_armin),
      .cfg_armax      (cfg_bank1_armax),
      .cfg_inc_sh     (cfg_bank1_inc_sh),
      .cfg_dec_sh     (cfg_bank1_dec_sh),
      .cfg_avg_sh     (cfg_bank1_avg_sh),
      .cfg_dprof      (cfg_bank1_dprof),
      .cfg_sprof      (cfg_bank1_sprof),
      .cfg_weight     (cfg_bank1_weight),
      .cfg_floor      (cfg_bank1_floor)
  );

  // active profiles and fair-share settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_dprof  <= {CFG_CLS_PROF_W{1'b0}};
      cfg_sprof  <= {CFG_CLS_PROF_W{1'b0}};
      cfg_tupd   <= AFD_RST_TUPD[AFD_TUPD_W-1:0];
      cfg_qmin   <= {AFD_NUM_CLS{AFD_RST_QMIN[AFD_QD_W-1:0]}};
      cfg_qmax   <= {AFD_NUM_CLS{AFD_RST_QMAX[AFD_QD_W-1:0]}};
      cfg_inc_sh <= {AFD_NUM_CLS{AFD_RST_INC_SH[AFD_SHIFT_W-1:0]}};
      cfg_dec_sh <= {AFD_NUM_CLS{AFD_RST_DEC_SH[AFD_SHIFT_W-1:0]}};
      cfg_avg_sh <= {AFD_NUM_CLS{AFD_RST_AVG_SH[AFD_SHIFT_W-1:0]}};
    end else if (cfg_commit) begin
      cfg_dprof  <= cfg_shadow_dprof;
      cfg_sprof  <= cfg_shadow_sprof;
      cfg_tupd   <= cfg_shadow_tupd;
      cfg_qmin   <= cfg_shadow_qmin;
      cfg_qmax   <= cfg_shadow_qmax;
      cfg_inc_sh <= cfg_shadow_inc_sh;
      cfg_dec_sh <= cfg_shadow_dec_sh;
      cfg_avg_sh <= cfg_shadow_avg_sh;
    end
  end

  // shadow bank
  assign cfg_shadow_wshift = cfg_bank ? cfg_bank0_wshift : cfg_bank1_wshift;
  assign cfg_shadow_tupd = cfg_bank ? cfg_bank0_tupd : cfg_bank1_tupd;
  assign cfg_shadow_qmin = cfg_bank ? cfg_bank0_qmin : cfg_bank1_qmin;
  assign cfg_shadow_qmax = cfg_bank ? cfg_bank0_qmax : cfg_bank1_qmax;
  assign cfg_shadow_armin = cfg_bank ? cfg_bank0_armin : cfg_bank1_armin;
  assign cfg_shadow_armax = cfg_bank ? cfg_bank0_armax : cfg_bank1_armax;
  assign cfg_shadow_inc_sh = cfg_bank ? cfg_bank0_inc_sh : cfg_bank1_inc_sh;
  assign cfg_shadow_dec_sh = cfg_bank ? cfg_bank0_dec_sh : cfg_bank1_dec_sh;
  assign cfg_shadow_avg_sh = cfg_bank ? cfg_bank0_avg_sh : cfg_bank1_avg_sh;
  assign cfg_shadow_dprof = cfg_bank ? cfg_bank0_dprof : cfg_bank1_dprof;
  assign cfg_shadow_sprof = cfg_bank ? cfg_bank0_sprof : cfg_bank1_sprof;
  assign cfg_shadow_weight = cfg_bank ? cfg_bank0_weight : cfg_bank1_weight;
  assign cfg_shadow_floor = cfg_bank ? cfg_bank0_floor : cfg_bank1_floor;
  assign cfg_shadow_k = {{(CFG_K_W - AFD_KSH_W) {1'b0}}, cfg_shadow_wshift} + CFG_K_MIN;

  // The meter takes the new window only in a commit cycle, and the shadow cannot change in the
  // cycle before, so the registered copy is current when it is used.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wshift_new <= CFG_RST_WSHIFT;
    end else begin
      cfg_wshift_new <= cfg_shadow_wshift;
    end
  end

  // The limits of the bank active two cycles on are registered, so the fair-share clamp gets
  // them from flops. Neither bank can change its limits in between, because the shadow is
  // locked while a commit is pending.
  assign cfg_next_bank = cfg_bank ^ cfg_commit ^ cfg_commit_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_armin_next <= {AFD_NUM_CLS{AFD_RST_ARMIN}};
      cfg_armax_next <= {AFD_NUM_CLS{AFD_RST_ARMAX}};
    end else begin
      cfg_armin_next <= cfg_next_bank ? cfg_bank1_armin : cfg_bank0_armin;
      cfg_armax_next <= cfg_next_bank ? cfg_bank1_armax : cfg_bank0_armax;
    end
  end

  // profile of the op at S8 in its stamped bank, registered into S9
  assign cfg_s8_weight = lk_s8_prof_bank ? cfg_bank1_weight : cfg_bank0_weight;
  assign cfg_s8_floor  = lk_s8_prof_bank ? cfg_bank1_floor : cfg_bank0_floor;

  generate
    for (p = 0; p < AFD_NUM_PROF; p = p + 1) begin : g_s8_prof
      assign cfg_s8_weight_prof[p] = cfg_s8_weight[p*AFD_WEIGHT_W+:AFD_WEIGHT_W];
      assign cfg_s8_floor_prof[p]  = cfg_s8_floor[p*AFD_FLOOR_W+:AFD_FLOOR_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_s9_weight <= {AFD_WEIGHT_W{1'b0}};
      cfg_s9_floor  <= {AFD_FLOOR_W{1'b0}};
    end else begin
      cfg_s9_weight <= cfg_s8_weight_prof[lk_s8_prof];
      cfg_s9_floor  <= cfg_s8_floor_prof[lk_s8_prof];
    end
  end

  // static registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_seed <= AFD_RST_LFSR_SEED;
      cfg_seed_load <= 1'b0;
      cfg_age_prog <= AFD_RST_AGE_LIMIT;
      cfg_scrub_shift <= AFD_RST_SCRUB_SHIFT;
      cfg_key_prog <= {AFD_RST_HASH_KEY_HI, AFD_RST_HASH_KEY_LO};
      cfg_init_req <= 1'b0;
      cfg_age_limit <= AFD_RST_AGE_LIMIT;
      cfg_hash_key <= {AFD_RST_HASH_KEY_HI, AFD_RST_HASH_KEY_LO};
    end else begin
      cfg_seed_load <= cfg_wr & cfg_sel_seed;
      cfg_init_req  <= cfg_wr & (cfg_sel_age | cfg_sel_key_lo | cfg_sel_key_hi);

      if (cfg_wr & cfg_sel_seed) begin
        cfg_seed <= cfg_wr_seed;
      end
      if (cfg_wr & cfg_sel_age) begin
        cfg_age_prog <= cfg_wr_age;
      end
      if (cfg_wr & cfg_sel_scrub) begin
        cfg_scrub_shift <= cfg_wr_scrub;
      end
      if (cfg_wr & cfg_sel_key_lo) begin
        cfg_key_prog[0+:CFG_DATA_W] <= apb_pwdata;
      end
      if (cfg_wr & cfg_sel_key_hi) begin
        cfg_key_prog[CFG_DATA_W+:CFG_DATA_W] <= apb_pwdata;
      end

      // working copies, loaded one cycle after the first init visit is stamped
      if (sch_init_start) begin
        cfg_age_limit <= cfg_age_prog;
        cfg_hash_key  <= cfg_key_prog;
      end
    end
  end

  // table command arguments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_arg_sig   <= {AFD_SIG_W{1'b0}};
      cfg_arg_cls   <= {AFD_CLS_W{1'b0}};
      cfg_arg_prof  <= {AFD_PROF_W{1'b0}};
      cfg_arg_pin   <= 1'b0;
      cfg_arg_index <= {AFD_FLOW_W{1'b0}};
    end else begin
      if (cfg_wr & cfg_sel_sig_lo) begin
        cfg_arg_sig[0+:CFG_DATA_W] <= apb_pwdata;
      end
      if (cfg_wr & cfg_sel_sig_hi) begin
        cfg_arg_sig[CFG_DATA_W+:CFG_DATA_W] <= apb_pwdata;
      end
      if (cfg_wr & cfg_sel_arg) begin
        cfg_arg_cls   <= apb_pwdata[AFD_ARG_CLS+:AFD_CLS_W];
        cfg_arg_prof  <= apb_pwdata[AFD_ARG_PROF+:AFD_PROF_W];
        cfg_arg_pin   <= apb_pwdata[AFD_ARG_PIN];
        cfg_arg_index <= apb_pwdata[AFD_ARG_INDEX+:AFD_FLOW_W];
      end
    end
  end

  // table command request and result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_cmd_req   <= 1'b0;
      cfg_cmd_kind  <= AFD_OPK_NONE;
      cfg_cmd_sig   <= {AFD_SIG_W{1'b0}};
      cfg_cmd_cls   <= {AFD_CLS_W{1'b0}};
      cfg_cmd_prof  <= {AFD_PROF_W{1'b0}};
      cfg_cmd_pin   <= 1'b0;
      cfg_cmd_index <= {AFD_FLOW_W{1'b0}};
      cfg_cmd_busy  <= 1'b0;
      cfg_cmd_done  <= 1'b0;
      cfg_res_fail  <= 1'b0;
      cfg_res_hit   <= 1'b0;
      cfg_res_live  <= 1'b0;
      cfg_res_flow  <= {AFD_FLOW_W{1'b0}};
      cfg_res_entry <= {AFD_ENTRY_W{1'b0}};
    end else begin
      cfg_cmd_req <= cfg_wr & cfg_sel_ctrl;

      // op codes 1 to 6 map onto the table command kinds 2 to 7
      if (cfg_wr & cfg_sel_ctrl) begin
        cfg_cmd_kind  <= {{(AFD_OPK_W - CFG_CMD_OP_W) {1'b0}}, cfg_wr_op} + 1'b1;
        cfg_cmd_sig   <= cfg_arg_sig;
        cfg_cmd_cls   <= cfg_arg_cls;
        cfg_cmd_prof  <= cfg_arg_prof;
        cfg_cmd_pin   <= cfg_arg_pin;
        cfg_cmd_index <= cfg_arg_index;
        cfg_cmd_busy  <= 1'b1;
        cfg_cmd_done  <= 1'b0;
      end else if (lk_cres_valid) begin
        cfg_cmd_busy  <= 1'b0;
        cfg_cmd_done  <= 1'b1;
        cfg_res_fail  <= lk_cres_fail;
        cfg_res_hit   <= lk_cres_hit;
        cfg_res_live  <= lk_cres_live;
        cfg_res_flow  <= lk_cres_flow;
        cfg_res_entry <= lk_cres_entry;
      end
    end
  end

  // flush and snapshot requests
  assign cfg_flush_busy = sch_flush_busy | (cfg_flush_own & ~cfg_flush_seen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_flush_req  <= 1'b0;
      cfg_flush_cls  <= {AFD_CLS_W{1'b0}};
      cfg_flush_own  <= 1'b0;
      cfg_flush_seen <= 1'b0;
      cfg_snap_req   <= 1'b0;
      cfg_snap_cls   <= {AFD_CLS_W{1'b0}};
    end else begin
      cfg_flush_req <= cfg_wr & cfg_sel_flush;
      cfg_snap_req  <= cfg_wr & cfg_sel_snap;

      // own flag covers the cycles before the scheduler reports the flush busy
      if (cfg_wr & cfg_sel_flush) begin
        cfg_flush_cls  <= apb_pwdata[AFD_CLS_W-1:0];
        cfg_flush_own  <= 1'b1;
        cfg_flush_seen <= 1'b0;
      end else if (cfg_flush_own) begin
        if (sch_flush_busy) begin
          cfg_flush_seen <= 1'b1;
        end else if (cfg_flush_seen) begin
          cfg_flush_own  <= 1'b0;
          cfg_flush_seen <= 1'b0;
        end
      end

      if (cfg_wr & cfg_sel_snap) begin
        cfg_snap_cls <= apb_pwdata[AFD_CLS_W-1:0];
      end
    end
  end

endmodule
