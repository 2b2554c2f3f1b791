`include "brc_afd_widths.vh"

module brc_afd_lookup #(
    parameter EPOCH_W = 12
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [    `AFD_OP_W-1:0] sch_op_s1,
    input  wire [   `AFD_SIG_W-1:0] cfg_hash_key,
    input  wire [   `AFD_AGE_W-1:0] cfg_age_limit,
    output reg                      lk_s3_valid,
    output reg                      lk_s3_init,
    output wire [   `AFD_SET_W-1:0] lk_s3_set,
    input  wire [   `AFD_ROW_W-1:0] st_s6_row,
    output reg  [`AFD_NUM_WAYS-1:0] lk_s8_we,
    output reg  [   `AFD_SET_W-1:0] lk_s8_set,
    output reg  [   `AFD_ROW_W-1:0] lk_s8_row,
    output wire [    `AFD_RS_W-1:0] lk_res_s8,
    output wire                     lk_s8_prof_bank,
    output wire [  `AFD_PROF_W-1:0] lk_s8_prof,
    output reg                      lk_cres_valid,
    output reg                      lk_cres_fail,
    output reg                      lk_cres_hit,
    output reg                      lk_cres_live,
    output reg  [  `AFD_FLOW_W-1:0] lk_cres_flow,
    output reg  [ `AFD_ENTRY_W-1:0] lk_cres_entry
);

  // the shared tables define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LK_NUM_WAYS = AFD_NUM_WAYS;
  localparam LK_ENTRY_W = AFD_ENTRY_W;
  localparam LK_RATE_W = AFD_RATE_W;
  localparam LK_AGE_COMPARE_W = ((EPOCH_W > AFD_AGE_W) ? EPOCH_W : AFD_AGE_W) + 1;

  // op fields carried from S2 to S7
  localparam LK_OP_KIND = 0;
  localparam LK_OP_CLS = LK_OP_KIND + AFD_OPK_W;
  localparam LK_OP_LEN = LK_OP_CLS + AFD_CLS_W;
  localparam LK_OP_PROF = LK_OP_LEN + AFD_LEN_W;
  localparam LK_OP_PIN = LK_OP_PROF + AFD_PROF_W;
  localparam LK_OP_DPROF = LK_OP_PIN + 1;
  localparam LK_OP_SPROF = LK_OP_DPROF + AFD_PROF_W;
  localparam LK_OP_EPOCH = LK_OP_SPROF + AFD_PROF_W;
  localparam LK_OP_WAY = LK_OP_EPOCH + EPOCH_W;
  localparam LK_OP_W = LK_OP_WAY + AFD_WAY_W;

  // fields for the drop decision only, carried from S2 to S8
  localparam LK_TAIL_BANK = 0;
  localparam LK_TAIL_GEN = LK_TAIL_BANK + 1;
  localparam LK_TAIL_KC = LK_TAIL_GEN + AFD_GEN_W;
  localparam LK_TAIL_KP = LK_TAIL_KC + AFD_KSH_W;
  localparam LK_TAIL_LFSR = LK_TAIL_KP + AFD_KSH_W;
  localparam LK_TAIL_AR = LK_TAIL_LFSR + AFD_LFSR_W;
  localparam LK_TAIL_W = LK_TAIL_AR + AFD_AR_W;

  function lk_reads_ways;
    input [AFD_OPK_W-1:0] kind;
    begin
      lk_reads_ways = (kind >= AFD_OPK_DESC && kind <= AFD_OPK_READ)
          || kind == AFD_OPK_FLUSH_SET
          || kind == AFD_OPK_SCRUB_SET;
    end
  endfunction

  function lk_indexed;
    input [AFD_OPK_W-1:0] kind;
    begin
      lk_indexed = kind == AFD_OPK_READ || kind == AFD_OPK_INIT_SET
          || kind == AFD_OPK_FLUSH_SET || kind == AFD_OPK_SCRUB_SET;
    end
  endfunction

  // S1 fields
  wire [AFD_OPK_W-1:0] lk_kind_s1 = sch_op_s1[AFD_OP_KIND+:AFD_OPK_W];
  wire [  LK_OP_W-1:0] lk_op_s1;
  wire [LK_TAIL_W-1:0] lk_tail_s1;

  assign lk_op_s1[LK_OP_KIND+:AFD_OPK_W] = lk_kind_s1;
  assign lk_op_s1[LK_OP_CLS+:AFD_CLS_W] = sch_op_s1[AFD_OP_CLS+:AFD_CLS_W];
  assign lk_op_s1[LK_OP_LEN+:AFD_LEN_W] = lk_kind_s1 == AFD_OPK_DESC
      ? sch_op_s1[AFD_OP_LEN+:AFD_LEN_W] : {AFD_LEN_W{1'b0}};
  assign lk_op_s1[LK_OP_PROF+:AFD_PROF_W] = sch_op_s1[AFD_OP_PROF+:AFD_PROF_W];
  assign lk_op_s1[LK_OP_PIN] = sch_op_s1[AFD_OP_PIN];
  assign lk_op_s1[LK_OP_DPROF+:AFD_PROF_W] = sch_op_s1[AFD_OP_DPROF+:AFD_PROF_W];
  assign lk_op_s1[LK_OP_SPROF+:AFD_PROF_W] = sch_op_s1[AFD_OP_SPROF+:AFD_PROF_W];
  assign lk_op_s1[LK_OP_EPOCH+:EPOCH_W] = sch_op_s1[AFD_OP_EPOCH+:EPOCH_W];
  assign lk_op_s1[LK_OP_WAY+:AFD_WAY_W] = sch_op_s1[AFD_OP_SIG+AFD_SET_W+:AFD_WAY_W];

  assign lk_tail_s1[LK_TAIL_BANK] = sch_op_s1[AFD_OP_BANK];
  assign lk_tail_s1[LK_TAIL_GEN+:AFD_GEN_W] = sch_op_s1[AFD_OP_GEN+:AFD_GEN_W];
  assign lk_tail_s1[LK_TAIL_KC+:AFD_KSH_W] = sch_op_s1[AFD_OP_KC+:AFD_KSH_W];
  assign lk_tail_s1[LK_TAIL_KP+:AFD_KSH_W] = sch_op_s1[AFD_OP_KP+:AFD_KSH_W];
  assign lk_tail_s1[LK_TAIL_LFSR+:AFD_LFSR_W] = sch_op_s1[AFD_OP_LFSR+:AFD_LFSR_W];
  assign lk_tail_s1[LK_TAIL_AR+:AFD_AR_W] = sch_op_s1[AFD_OP_AR+:AFD_AR_W];

  // S1 and S2: hash
  wire [AFD_SET_W-1:0] lk_hash_set_s3;
  wire [AFD_TAG_W-1:0] lk_hash_tag_s3;

  brc_afd_hash #(
      .EPOCH_W(EPOCH_W)
  ) u_hash (
      .clk         (clk),
      .rst_n       (rst_n),
      .lk_s1_sig   (sch_op_s1[AFD_OP_SIG+:AFD_SIG_W]),
      .cfg_hash_key(cfg_hash_key),
      .lk_s3_hset  (lk_hash_set_s3),
      .lk_s3_htag  (lk_hash_tag_s3)
  );

  // S2 and S3 registers
  reg [AFD_OPK_W-1:0] lk_kind_s2;
  reg [AFD_OPK_W-1:0] lk_kind_s3;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s2;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s3;
  reg [LK_TAIL_W-1:0] lk_tail_s2;
  reg [LK_TAIL_W-1:0] lk_tail_s3;
  reg [AFD_NUM_CLS-1:0] lk_flush_mark_s2;
  reg [AFD_NUM_CLS-1:0] lk_flush_mark_s3;
  reg [AFD_SET_W-1:0] lk_index_s2;
  reg [AFD_SET_W-1:0] lk_index_s3;
  reg lk_indexed_s3;

  wire [LK_OP_W-1:0] lk_op_s2 = {lk_fields_s2, lk_kind_s2};
  wire [LK_OP_W-1:0] lk_op_s3 = {lk_fields_s3, lk_kind_s3};
  wire lk_reads_s2 = lk_reads_ways(lk_kind_s2);
  wire lk_indexed_s2 = lk_indexed(lk_kind_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_kind_s2    <= AFD_OPK_NONE;
      lk_kind_s3    <= AFD_OPK_NONE;
      lk_s3_valid   <= 1'b0;
      lk_s3_init    <= 1'b0;
      lk_indexed_s3 <= 1'b0;
    end else begin
      lk_kind_s2    <= lk_op_s1[LK_OP_KIND+:AFD_OPK_W];
      lk_kind_s3    <= lk_op_s2[LK_OP_KIND+:AFD_OPK_W];
      lk_s3_valid   <= lk_reads_s2;
      lk_s3_init    <= lk_kind_s2 == AFD_OPK_INIT_SET;
      lk_indexed_s3 <= lk_indexed_s2;
    end
  end

  always @(posedge clk) begin
    lk_fields_s2     <= lk_op_s1[LK_OP_W-1:LK_OP_CLS];
    lk_fields_s3     <= lk_op_s2[LK_OP_W-1:LK_OP_CLS];
    lk_tail_s2       <= lk_tail_s1;
    lk_tail_s3       <= lk_tail_s2;
    lk_flush_mark_s2 <= sch_op_s1[AFD_OP_FMARK+:AFD_NUM_CLS];
    lk_flush_mark_s3 <= lk_flush_mark_s2;
    lk_index_s2      <= sch_op_s1[AFD_OP_SIG+:AFD_SET_W];
    lk_index_s3      <= lk_index_s2;
  end

  // S3: set read
  assign lk_s3_set = lk_indexed_s3 ? lk_index_s3 : lk_hash_set_s3;

  // S4 to S6 registers
  reg [AFD_OPK_W-1:0] lk_kind_s4;
  reg [AFD_OPK_W-1:0] lk_kind_s5;
  reg [AFD_OPK_W-1:0] lk_kind_s6;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s4;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s5;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s6;
  reg [LK_TAIL_W-1:0] lk_tail_s4;
  reg [LK_TAIL_W-1:0] lk_tail_s5;
  reg [LK_TAIL_W-1:0] lk_tail_s6;
  reg [AFD_NUM_CLS-1:0] lk_flush_mark_s4;
  reg [AFD_NUM_CLS-1:0] lk_flush_mark_s5;
  reg [AFD_NUM_CLS-1:0] lk_flush_mark_s6;
  reg [AFD_SET_W-1:0] lk_set_s4;
  reg [AFD_SET_W-1:0] lk_set_s5;
  reg [AFD_SET_W-1:0] lk_set_s6;
  reg [AFD_TAG_W-1:0] lk_tag_s4;
  reg [AFD_TAG_W-1:0] lk_tag_s5;
  reg [AFD_TAG_W-1:0] lk_tag_s6;
  reg lk_reads_s4;
  reg lk_reads_s5;
  reg lk_reads_s6;

  wire [LK_OP_W-1:0] lk_op_s4 = {lk_fields_s4, lk_kind_s4};
  wire [LK_OP_W-1:0] lk_op_s5 = {lk_fields_s5, lk_kind_s5};
  wire [LK_OP_W-1:0] lk_op_s6 = {lk_fields_s6, lk_kind_s6};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_kind_s4  <= AFD_OPK_NONE;
      lk_kind_s5  <= AFD_OPK_NONE;
      lk_kind_s6  <= AFD_OPK_NONE;
      lk_reads_s4 <= 1'b0;
      lk_reads_s5 <= 1'b0;
      lk_reads_s6 <= 1'b0;
    end else begin
      lk_kind_s4  <= lk_op_s3[LK_OP_KIND+:AFD_OPK_W];
      lk_kind_s5  <= lk_op_s4[LK_OP_KIND+:AFD_OPK_W];
      lk_kind_s6  <= lk_op_s5[LK_OP_KIND+:AFD_OPK_W];
      lk_reads_s4 <= lk_s3_valid;
      lk_reads_s5 <= lk_reads_s4;
      lk_reads_s6 <= lk_reads_s5;
    end
  end

  always @(posedge clk) begin
    lk_fields_s4     <= lk_op_s3[LK_OP_W-1:LK_OP_CLS];
    lk_fields_s5     <= lk_op_s4[LK_OP_W-1:LK_OP_CLS];
    lk_fields_s6     <= lk_op_s5[LK_OP_W-1:LK_OP_CLS];
    lk_tail_s4       <= lk_tail_s3;
    lk_tail_s5       <= lk_tail_s4;
    lk_tail_s6       <= lk_tail_s5;
    lk_flush_mark_s4 <= lk_flush_mark_s3;
    lk_flush_mark_s5 <= lk_flush_mark_s4;
    lk_flush_mark_s6 <= lk_flush_mark_s5;
    lk_set_s4        <= lk_s3_set;
    lk_set_s5        <= lk_set_s4;
    lk_set_s6        <= lk_set_s5;
    lk_tag_s4        <= lk_hash_tag_s3;
    lk_tag_s5        <= lk_tag_s4;
    lk_tag_s6        <= lk_tag_s5;
  end

  // op at S7
  reg [AFD_OPK_W-1:0] lk_kind_s7;
  reg [LK_OP_W-1:LK_OP_CLS] lk_fields_s7;
  reg [AFD_SET_W-1:0] lk_set_s7;
  reg [AFD_TAG_W-1:0] lk_tag_s7;
  reg lk_reads_s7;

  // S6: set compare with the op at S8, made one cycle early
  reg lk_near_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_near_s6 <= 1'b0;
    end else begin
      lk_near_s6 <= lk_reads_s5 & lk_set_s5 == lk_set_s7;
    end
  end

  // S6: the store row covers the ops at S9 and beyond, so the ways written by
  // the op at S8 are merged here from the S8 register.
  wire [AFD_ROW_W-1:0] lk_row_s6;

  genvar w;
  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_merge
      assign lk_row_s6[w*LK_ENTRY_W+:LK_ENTRY_W] = (lk_near_s6 & lk_s8_we[w])
          ? lk_s8_row[w*LK_ENTRY_W+:LK_ENTRY_W] : st_s6_row[w*LK_ENTRY_W+:LK_ENTRY_W];
    end
  endgenerate

  // S6: precompare against the stored ways
  wire [AFD_CLS_W-1:0] lk_cls_s6 = lk_op_s6[LK_OP_CLS+:AFD_CLS_W];
  wire [EPOCH_W-1:0] lk_epoch_s6 = lk_op_s6[LK_OP_EPOCH+:EPOCH_W];
  wire [LK_AGE_COMPARE_W-1:0] lk_age_limit_s6 = {
    {(LK_AGE_COMPARE_W - AFD_AGE_W) {1'b0}}, cfg_age_limit
  };
  wire [LK_NUM_WAYS-1:0] lk_live_s6;
  wire [LK_NUM_WAYS-1:0] lk_key_equal_s6;
  wire [LK_NUM_WAYS-1:0] lk_stale_s6;

  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_pre
      wire [LK_ENTRY_W-1:0] lk_entry_s6 = lk_row_s6[w*LK_ENTRY_W+:LK_ENTRY_W];
      wire [AFD_CLS_W-1:0] lk_entry_cls_s6 = lk_entry_s6[AFD_E_CLS+:AFD_CLS_W];
      wire [EPOCH_W-1:0] lk_age_s6 = lk_epoch_s6 - lk_entry_s6[AFD_E_EPOCH+:EPOCH_W];
      wire lk_flushed_s6 = lk_entry_s6[AFD_E_MARK] != lk_flush_mark_s6[lk_entry_cls_s6];

      assign lk_stale_s6[w] = {{(LK_AGE_COMPARE_W - EPOCH_W) {1'b0}}, lk_age_s6} >= lk_age_limit_s6;
      assign lk_live_s6[w] = lk_entry_s6[AFD_E_VALID]
          & (lk_entry_s6[AFD_E_PIN] | ~(lk_stale_s6[w] | lk_flushed_s6));
      assign lk_key_equal_s6[w] = lk_entry_s6[AFD_E_TAG+:AFD_TAG_W] == lk_tag_s6
          && lk_entry_cls_s6 == lk_cls_s6;
    end
  endgenerate

  // S6: compare with the op one ahead
  wire [LK_OP_W-1:0] lk_op_s7 = {lk_fields_s7, lk_kind_s7};
  wire lk_writes_s7 = lk_reads_s7 | lk_kind_s7 == AFD_OPK_INIT_SET;
  wire lk_ahead_set_s6 = lk_reads_s6 & lk_writes_s7 & lk_set_s6 == lk_set_s7;
  wire lk_ahead_key_s6 = lk_tag_s6 == lk_tag_s7 && lk_cls_s6 == lk_op_s7[LK_OP_CLS+:AFD_CLS_W];

  // S7 registers
  reg [LK_TAIL_W-1:0] lk_tail_s7;
  reg lk_mark_s7;
  reg [AFD_ROW_W-1:0] lk_row_s7;
  reg [LK_NUM_WAYS-1:0] lk_live_s7;
  reg [LK_NUM_WAYS-1:0] lk_key_equal_s7;
  reg [LK_NUM_WAYS-1:0] lk_stale_s7;
  reg lk_ahead_set_s7;
  reg lk_ahead_key_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_kind_s7      <= AFD_OPK_NONE;
      lk_reads_s7     <= 1'b0;
      lk_ahead_set_s7 <= 1'b0;
    end else begin
      lk_kind_s7      <= lk_op_s6[LK_OP_KIND+:AFD_OPK_W];
      lk_reads_s7     <= lk_reads_s6;
      lk_ahead_set_s7 <= lk_ahead_set_s6;
    end
  end

  always @(posedge clk) begin
    lk_fields_s7    <= lk_op_s6[LK_OP_W-1:LK_OP_CLS];
    lk_tail_s7      <= lk_tail_s6;
    lk_mark_s7      <= lk_flush_mark_s6[lk_cls_s6];
    lk_set_s7       <= lk_set_s6;
    lk_tag_s7       <= lk_tag_s6;
    lk_row_s7       <= lk_row_s6;
    lk_live_s7      <= lk_live_s6;
    lk_key_equal_s7 <= lk_key_equal_s6;
    lk_stale_s7     <= lk_stale_s6;
    lk_ahead_key_s7 <= lk_ahead_key_s6;
  end

  wire [AFD_CLS_W-1:0] lk_cls_s7 = lk_op_s7[LK_OP_CLS+:AFD_CLS_W];
  wire [EPOCH_W-1:0] lk_epoch_s7 = lk_op_s7[LK_OP_EPOCH+:EPOCH_W];
  wire [AFD_LEN_W-1:0] lk_len_s7 = lk_op_s7[LK_OP_LEN+:AFD_LEN_W];

  // S7: ways changed by the op at S8 come from its register
  reg [LK_NUM_WAYS-1:0] lk_fresh_s8;
  reg [LK_NUM_WAYS-1:0] lk_new_key_s8;
  wire [AFD_ROW_W-1:0] lk_view_s7;
  wire [LK_NUM_WAYS-1:0] lk_view_live_s7;
  wire [LK_NUM_WAYS-1:0] lk_view_key_equal_s7;
  wire [LK_NUM_WAYS-1:0] lk_view_stale_s7;

  // a way that the op ahead wrote without a new epoch (set profile, install
  // on a hit) keeps the epoch seen in S6, so the S6 stale test still holds.
  // a restamped or new way is never stale.
  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_bypass
      wire lk_take_s7 = lk_ahead_set_s7 & lk_s8_we[w];
      wire [LK_ENTRY_W-1:0] lk_ahead_entry_s7 = lk_s8_row[w*LK_ENTRY_W+:LK_ENTRY_W];

      assign lk_view_s7[w*LK_ENTRY_W+:LK_ENTRY_W] = lk_take_s7
          ? lk_ahead_entry_s7 : lk_row_s7[w*LK_ENTRY_W+:LK_ENTRY_W];
      assign lk_view_stale_s7[w] = lk_stale_s7[w] & ~(lk_take_s7 & lk_fresh_s8[w]);
      assign lk_view_live_s7[w] = lk_take_s7
          ? lk_ahead_entry_s7[AFD_E_VALID] & (lk_ahead_entry_s7[AFD_E_PIN] | ~lk_view_stale_s7[w])
          : lk_live_s7[w];
      assign lk_view_key_equal_s7[w] = (lk_take_s7 & lk_new_key_s8[w])
          ? lk_ahead_key_s7 : lk_key_equal_s7[w];
    end
  endgenerate

  // S7: shared records. A record written at the end of S7 is read by the next
  // op directly, so it needs no bypass.
  reg [AFD_NUM_CLS*LK_RATE_W-1:0] lk_shared_s7;
  wire lk_shared_we_s7;
  wire [LK_RATE_W-1:0] lk_shared_rate_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_shared_s7 <= {(AFD_NUM_CLS * LK_RATE_W) {1'b0}};
    end else if (lk_shared_we_s7) begin
      lk_shared_s7[lk_cls_s7*LK_RATE_W+:LK_RATE_W] <= lk_shared_rate_s7;
    end
  end

  // S7: hit, insertion, fallback and commands
  wire [AFD_ROW_W-1:0] lk_new_row_s7;
  wire [LK_NUM_WAYS-1:0] lk_we_s7;
  wire [LK_NUM_WAYS-1:0] lk_fresh_s7;
  wire [LK_NUM_WAYS-1:0] lk_new_key_s7;
  wire lk_result_shared_s7;
  wire [AFD_FLOW_W-1:0] lk_result_flow_s7;
  wire [AFD_PROF_W-1:0] lk_result_prof_s7;
  wire [2*AFD_CNT_W-1:0] lk_result_count_s7;
  wire lk_cres_valid_s7;
  wire lk_cres_fail_s7;
  wire lk_cres_hit_s7;
  wire lk_cres_live_s7;
  wire [AFD_FLOW_W-1:0] lk_cres_flow_s7;
  wire [LK_ENTRY_W-1:0] lk_cres_entry_s7;

  brc_afd_update #(
      .EPOCH_W(EPOCH_W)
  ) u_update (
      .lk_s7_kind       (lk_op_s7[LK_OP_KIND+:AFD_OPK_W]),
      .lk_s7_cls        (lk_cls_s7),
      .lk_s7_len        (lk_len_s7),
      .lk_s7_prof       (lk_op_s7[LK_OP_PROF+:AFD_PROF_W]),
      .lk_s7_pin        (lk_op_s7[LK_OP_PIN]),
      .lk_s7_dprof      (lk_op_s7[LK_OP_DPROF+:AFD_PROF_W]),
      .lk_s7_sprof      (lk_op_s7[LK_OP_SPROF+:AFD_PROF_W]),
      .lk_s7_epoch      (lk_epoch_s7),
      .lk_s7_way        (lk_op_s7[LK_OP_WAY+:AFD_WAY_W]),
      .lk_s7_mark       (lk_mark_s7),
      .lk_s7_set        (lk_set_s7),
      .lk_s7_tag        (lk_tag_s7),
      .lk_s7_view       (lk_view_s7),
      .lk_s7_live       (lk_view_live_s7),
      .lk_s7_key_equal  (lk_view_key_equal_s7),
      .lk_s7_stale      (lk_view_stale_s7),
      .lk_s7_shared     (lk_shared_s7[lk_cls_s7*LK_RATE_W+:LK_RATE_W]),
      .lk_s7_new_row    (lk_new_row_s7),
      .lk_s7_we         (lk_we_s7),
      .lk_s7_fresh      (lk_fresh_s7),
      .lk_s7_new_key    (lk_new_key_s7),
      .lk_s7_shared_we  (lk_shared_we_s7),
      .lk_s7_shared_rate(lk_shared_rate_s7),
      .lk_s7_res_shared (lk_result_shared_s7),
      .lk_s7_res_flow   (lk_result_flow_s7),
      .lk_s7_res_prof   (lk_result_prof_s7),
      .lk_s7_res_count  (lk_result_count_s7),
      .lk_s7_cres_valid (lk_cres_valid_s7),
      .lk_s7_cres_fail  (lk_cres_fail_s7),
      .lk_s7_cres_hit   (lk_cres_hit_s7),
      .lk_s7_cres_live  (lk_cres_live_s7),
      .lk_s7_cres_flow  (lk_cres_flow_s7),
      .lk_s7_cres_entry (lk_cres_entry_s7)
  );

  // result word
  wire [AFD_RS_W-1:0] lk_result_s7;

  assign lk_result_s7[AFD_RS_DESC] = lk_op_s7[LK_OP_KIND+:AFD_OPK_W] == AFD_OPK_DESC;
  assign lk_result_s7[AFD_RS_SHARED] = lk_result_shared_s7;
  assign lk_result_s7[AFD_RS_FLOW+:AFD_FLOW_W] = lk_result_flow_s7;
  assign lk_result_s7[AFD_RS_CLS+:AFD_CLS_W] = lk_cls_s7;
  assign lk_result_s7[AFD_RS_GEN+:AFD_GEN_W] = lk_tail_s7[LK_TAIL_GEN+:AFD_GEN_W];
  assign lk_result_s7[AFD_RS_BANK] = lk_tail_s7[LK_TAIL_BANK];
  assign lk_result_s7[AFD_RS_PROF+:AFD_PROF_W] = lk_result_prof_s7;
  assign lk_result_s7[AFD_RS_KC+:AFD_KSH_W] = lk_tail_s7[LK_TAIL_KC+:AFD_KSH_W];
  assign lk_result_s7[AFD_RS_KP+:AFD_KSH_W] = lk_tail_s7[LK_TAIL_KP+:AFD_KSH_W];
  assign lk_result_s7[AFD_RS_LFSR+:AFD_LFSR_W] = lk_tail_s7[LK_TAIL_LFSR+:AFD_LFSR_W];
  assign lk_result_s7[AFD_RS_AR+:AFD_AR_W] = lk_tail_s7[LK_TAIL_AR+:AFD_AR_W];
  assign lk_result_s7[AFD_RS_LEN+:AFD_LEN_W] = lk_len_s7;
  assign lk_result_s7[AFD_RS_CT+:2*AFD_CNT_W] = lk_result_count_s7;

  // S8 registers
  reg lk_desc_s8;
  reg [AFD_RS_W-1:AFD_RS_DESC+1] lk_result_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_s8_we      <= {LK_NUM_WAYS{1'b0}};
      lk_desc_s8    <= 1'b0;
      lk_cres_valid <= 1'b0;
    end else begin
      lk_s8_we      <= lk_we_s7;
      lk_desc_s8    <= lk_result_s7[AFD_RS_DESC];
      lk_cres_valid <= lk_cres_valid_s7;
    end
  end

  always @(posedge clk) begin
    lk_s8_set     <= lk_set_s7;
    lk_s8_row     <= lk_new_row_s7;
    lk_fresh_s8   <= lk_fresh_s7;
    lk_new_key_s8 <= lk_new_key_s7;
    lk_result_s8  <= lk_result_s7[AFD_RS_W-1:AFD_RS_DESC+1];
    lk_cres_fail  <= lk_cres_fail_s7;
    lk_cres_hit   <= lk_cres_hit_s7;
    lk_cres_live  <= lk_cres_live_s7;
    lk_cres_flow  <= lk_cres_flow_s7;
    lk_cres_entry <= lk_cres_entry_s7;
  end

  assign lk_res_s8 = {lk_result_s8, lk_desc_s8};
  assign lk_s8_prof_bank = lk_result_s8[AFD_RS_BANK];
  assign lk_s8_prof = lk_result_s8[AFD_RS_PROF+:AFD_PROF_W];

endmodule
