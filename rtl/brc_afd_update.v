`include "brc_afd_widths.vh"

module brc_afd_update #(
    parameter EPOCH_W = 12
) (
    input  wire [   `AFD_OPK_W-1:0] lk_s7_kind,
    input  wire [   `AFD_CLS_W-1:0] lk_s7_cls,
    input  wire [   `AFD_LEN_W-1:0] lk_s7_len,
    input  wire [  `AFD_PROF_W-1:0] lk_s7_prof,
    input  wire                     lk_s7_pin,
    input  wire [  `AFD_PROF_W-1:0] lk_s7_dprof,
    input  wire [  `AFD_PROF_W-1:0] lk_s7_sprof,
    input  wire [      EPOCH_W-1:0] lk_s7_epoch,
    input  wire [   `AFD_WAY_W-1:0] lk_s7_way,
    input  wire                     lk_s7_mark,
    input  wire [   `AFD_SET_W-1:0] lk_s7_set,
    input  wire [   `AFD_TAG_W-1:0] lk_s7_tag,
    input  wire [   `AFD_ROW_W-1:0] lk_s7_view,
    input  wire [`AFD_NUM_WAYS-1:0] lk_s7_live,
    input  wire [`AFD_NUM_WAYS-1:0] lk_s7_key_equal,
    input  wire [`AFD_NUM_WAYS-1:0] lk_s7_stale,
    input  wire [  `AFD_RATE_W-1:0] lk_s7_shared,
    output wire [   `AFD_ROW_W-1:0] lk_s7_new_row,
    output wire [`AFD_NUM_WAYS-1:0] lk_s7_we,
    output wire [`AFD_NUM_WAYS-1:0] lk_s7_fresh,
    output wire [`AFD_NUM_WAYS-1:0] lk_s7_new_key,
    output wire                     lk_s7_shared_we,
    output wire [  `AFD_RATE_W-1:0] lk_s7_shared_rate,
    output wire                     lk_s7_res_shared,
    output wire [  `AFD_FLOW_W-1:0] lk_s7_res_flow,
    output wire [  `AFD_PROF_W-1:0] lk_s7_res_prof,
    output wire [ 2*`AFD_CNT_W-1:0] lk_s7_res_count,
    output wire                     lk_s7_cres_valid,
    output wire                     lk_s7_cres_fail,
    output wire                     lk_s7_cres_hit,
    output wire                     lk_s7_cres_live,
    output wire [  `AFD_FLOW_W-1:0] lk_s7_cres_flow,
    output wire [ `AFD_ENTRY_W-1:0] lk_s7_cres_entry
);

  // the shared tables define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LK_NUM_WAYS = AFD_NUM_WAYS;
  localparam LK_ENTRY_W = AFD_ENTRY_W;
  localparam LK_RATE_W = AFD_RATE_W;
  localparam LK_COUNT_W = 2 * AFD_CNT_W;

  function [LK_NUM_WAYS-1:0] lk_lowest;
    input [LK_NUM_WAYS-1:0] x;
    integer j;
    reg seen;
    begin
      lk_lowest = {LK_NUM_WAYS{1'b0}};
      seen = 1'b0;
      for (j = 0; j < LK_NUM_WAYS; j = j + 1) begin
        lk_lowest[j] = x[j] & ~seen;
        seen = seen | x[j];
      end
    end
  endfunction

  function [AFD_WAY_W-1:0] lk_encode;
    input [LK_NUM_WAYS-1:0] x;
    integer j;
    begin
      lk_encode = {AFD_WAY_W{1'b0}};
      for (j = 0; j < LK_NUM_WAYS; j = j + 1) begin
        lk_encode = lk_encode | ({AFD_WAY_W{x[j]}} & j[AFD_WAY_W-1:0]);
      end
    end
  endfunction

  // kind decode
  wire lk_is_desc_s7 = lk_s7_kind == AFD_OPK_DESC;
  wire lk_is_install_s7 = lk_s7_kind == AFD_OPK_INSTALL;
  wire lk_is_unpin_s7 = lk_s7_kind == AFD_OPK_UNPIN;
  wire lk_is_setprof_s7 = lk_s7_kind == AFD_OPK_SETPROF;
  wire lk_is_delete_s7 = lk_s7_kind == AFD_OPK_DELETE;
  wire lk_is_lookup_s7 = lk_s7_kind == AFD_OPK_LOOKUP;
  wire lk_is_read_s7 = lk_s7_kind == AFD_OPK_READ;
  wire lk_is_marker_s7 = lk_s7_kind == AFD_OPK_FLUSH_MARK;
  wire lk_is_init_set_s7 = lk_s7_kind == AFD_OPK_INIT_SET;
  wire lk_is_init_shared_s7 = lk_s7_kind == AFD_OPK_INIT_SHARED;
  wire lk_is_flush_set_s7 = lk_s7_kind == AFD_OPK_FLUSH_SET;
  wire lk_is_scrub_set_s7 = lk_s7_kind == AFD_OPK_SCRUB_SET;
  wire lk_is_scrub_shared_s7 = lk_s7_kind == AFD_OPK_SCRUB_SHARED;
  wire lk_is_command_s7 = lk_is_install_s7 | lk_is_unpin_s7 | lk_is_setprof_s7 | lk_is_delete_s7
      | lk_is_lookup_s7 | lk_is_read_s7;

  // way fields
  wire [LK_NUM_WAYS-1:0] lk_valid_s7;
  wire [LK_NUM_WAYS-1:0] lk_pinned_s7;
  wire [LK_NUM_WAYS-1:0] lk_own_class_s7;
  wire [LK_NUM_WAYS-1:0] lk_old_mark_s7;

  genvar w;
  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_field
      assign lk_valid_s7[w] = lk_s7_view[w*LK_ENTRY_W+AFD_E_VALID];
      assign lk_pinned_s7[w] = lk_s7_view[w*LK_ENTRY_W+AFD_E_PIN];
      assign lk_own_class_s7[w] = lk_s7_view[w*LK_ENTRY_W+AFD_E_CLS+:AFD_CLS_W] == lk_s7_cls;
      assign lk_old_mark_s7[w] = lk_s7_view[w*LK_ENTRY_W+AFD_E_MARK] != lk_s7_mark;
    end
  endgenerate

  // hit, free and victim
  wire [LK_NUM_WAYS-1:0] lk_hit_first_s7 = lk_lowest(lk_s7_live & lk_s7_key_equal);
  wire lk_any_hit_s7 = |lk_hit_first_s7;
  wire [LK_NUM_WAYS-1:0] lk_free_first_s7 = lk_lowest(~lk_s7_live);
  wire lk_any_free_s7 = |lk_free_first_s7;
  wire [LK_NUM_WAYS-1:0] lk_unpinned_first_s7 = lk_lowest(~lk_pinned_s7);

  wire [LK_NUM_WAYS-1:0] lk_insert_s7
      = {LK_NUM_WAYS{~lk_any_hit_s7 & (lk_is_desc_s7 | lk_is_install_s7)}}
      & (lk_any_free_s7 ? lk_free_first_s7
      : (lk_is_install_s7 ? lk_unpinned_first_s7 : {LK_NUM_WAYS{1'b0}}));
  wire lk_fallback_s7 = lk_is_desc_s7 & ~lk_any_hit_s7 & ~lk_any_free_s7;

  // rollover of the four ways and the shared record
  wire [(LK_NUM_WAYS+1)*LK_RATE_W-1:0] lk_rolled_s7;

  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_roll
      brc_afd_meter_roll #(
          .EPOCH_W(EPOCH_W)
      ) u_roll (
          .lk_s7_rate (lk_s7_view[w*LK_ENTRY_W+AFD_E_EPOCH+:LK_RATE_W]),
          .lk_s7_epoch(lk_s7_epoch),
          .lk_s7_len  (lk_s7_len),
          .mtr_s7_rate(lk_rolled_s7[w*LK_RATE_W+:LK_RATE_W])
      );
    end
  endgenerate

  brc_afd_meter_roll #(
      .EPOCH_W(EPOCH_W)
  ) u_roll_shared (
      .lk_s7_rate (lk_s7_shared),
      .lk_s7_epoch(lk_s7_epoch),
      .lk_s7_len  (lk_s7_len),
      .mtr_s7_rate(lk_rolled_s7[LK_NUM_WAYS*LK_RATE_W+:LK_RATE_W])
  );

  // new entry
  wire [ AFD_CNT_W-1:0] lk_new_count_s7 = {{(AFD_CNT_W - AFD_LEN_W) {1'b0}}, lk_s7_len};
  wire [LK_ENTRY_W-1:0] lk_new_entry_s7;

  assign lk_new_entry_s7[AFD_E_VALID] = 1'b1;
  assign lk_new_entry_s7[AFD_E_PIN] = lk_is_install_s7 & lk_s7_pin;
  assign lk_new_entry_s7[AFD_E_MARK] = lk_s7_mark;
  assign lk_new_entry_s7[AFD_E_CLS+:AFD_CLS_W] = lk_s7_cls;
  assign lk_new_entry_s7[AFD_E_PROF+:AFD_PROF_W] = lk_is_desc_s7 ? lk_s7_dprof : lk_s7_prof;
  assign lk_new_entry_s7[AFD_E_TAG+:AFD_TAG_W] = lk_s7_tag;
  assign lk_new_entry_s7[AFD_E_EPOCH+:EPOCH_W] = lk_s7_epoch;
  assign lk_new_entry_s7[AFD_E_CT+:AFD_CNT_W] = lk_new_count_s7;
  assign lk_new_entry_s7[AFD_E_CPREV+:AFD_CNT_W] = {AFD_CNT_W{1'b0}};

  // per-way update
  wire [LK_NUM_WAYS-1:0] lk_roll_s7;
  wire [LK_NUM_WAYS-1:0] lk_set_prof_s7;
  wire [LK_NUM_WAYS-1:0] lk_set_mark_s7;
  wire [LK_NUM_WAYS-1:0] lk_pin_on_s7;
  wire [LK_NUM_WAYS-1:0] lk_pin_off_s7;
  wire [LK_NUM_WAYS-1:0] lk_kill_s7;
  wire [LK_NUM_WAYS-1:0] lk_flush_hit_s7;

  generate
    for (w = 0; w < LK_NUM_WAYS; w = w + 1) begin : g_way
      wire [LK_ENTRY_W-1:0] lk_old_entry_s7 = lk_s7_view[w*LK_ENTRY_W+:LK_ENTRY_W];
      wire [LK_ENTRY_W-1:0] lk_updated_entry_s7;

      assign lk_flush_hit_s7[w] = lk_is_flush_set_s7 & lk_valid_s7[w] & lk_own_class_s7[w]
          & lk_old_mark_s7[w];
      assign lk_roll_s7[w] = (lk_is_desc_s7 & lk_hit_first_s7[w])
          | (lk_is_unpin_s7 & lk_hit_first_s7[w] & lk_pinned_s7[w])
          | (lk_is_scrub_set_s7 & lk_valid_s7[w] & lk_pinned_s7[w]);
      assign lk_set_prof_s7[w] = (lk_is_install_s7 | lk_is_setprof_s7) & lk_hit_first_s7[w];
      assign lk_pin_on_s7[w] = lk_is_install_s7 & lk_hit_first_s7[w] & lk_s7_pin;
      assign lk_pin_off_s7[w] = lk_is_unpin_s7 & lk_hit_first_s7[w] & lk_pinned_s7[w];
      assign lk_set_mark_s7[w] = lk_pin_on_s7[w] | lk_pin_off_s7[w]
          | (lk_flush_hit_s7[w] & lk_pinned_s7[w]);
      assign lk_kill_s7[w] = lk_is_init_set_s7
          | (lk_is_delete_s7 & lk_hit_first_s7[w])
          | (lk_flush_hit_s7[w] & ~lk_pinned_s7[w])
          | (lk_is_scrub_set_s7 & lk_valid_s7[w] & ~lk_pinned_s7[w] & lk_s7_stale[w]);

      assign lk_updated_entry_s7[AFD_E_VALID] = lk_old_entry_s7[AFD_E_VALID] & ~lk_kill_s7[w];
      assign lk_updated_entry_s7[AFD_E_PIN] = (lk_old_entry_s7[AFD_E_PIN] | lk_pin_on_s7[w])
          & ~lk_pin_off_s7[w];
      assign lk_updated_entry_s7[AFD_E_MARK] = lk_set_mark_s7[w]
          ? lk_s7_mark : lk_old_entry_s7[AFD_E_MARK];
      assign lk_updated_entry_s7[AFD_E_CLS+:AFD_CLS_W] = lk_old_entry_s7[AFD_E_CLS+:AFD_CLS_W];
      assign lk_updated_entry_s7[AFD_E_PROF+:AFD_PROF_W] = lk_set_prof_s7[w]
          ? lk_s7_prof : lk_old_entry_s7[AFD_E_PROF+:AFD_PROF_W];
      assign lk_updated_entry_s7[AFD_E_TAG+:AFD_TAG_W] = lk_old_entry_s7[AFD_E_TAG+:AFD_TAG_W];
      assign lk_updated_entry_s7[AFD_E_EPOCH+:LK_RATE_W] = lk_roll_s7[w]
          ? lk_rolled_s7[w*LK_RATE_W+:LK_RATE_W] : lk_old_entry_s7[AFD_E_EPOCH+:LK_RATE_W];

      assign lk_s7_new_row[w*LK_ENTRY_W+:LK_ENTRY_W] = lk_is_init_set_s7 ? {LK_ENTRY_W{1'b0}}
          : lk_insert_s7[w] ? lk_new_entry_s7 : lk_updated_entry_s7;
      assign lk_s7_we[w] = lk_insert_s7[w] | lk_roll_s7[w] | lk_set_prof_s7[w] | lk_set_mark_s7[w]
          | lk_pin_off_s7[w] | lk_kill_s7[w];
      assign lk_s7_fresh[w] = lk_insert_s7[w] | lk_roll_s7[w];
    end
  endgenerate

  assign lk_s7_new_key = lk_insert_s7;

  // shared entry
  wire lk_restart_s7 = lk_is_marker_s7 | lk_is_init_shared_s7;
  wire [LK_RATE_W-1:0] lk_zero_rate_s7;

  assign lk_zero_rate_s7[AFD_R_EPOCH+:EPOCH_W] = lk_s7_epoch;
  assign lk_zero_rate_s7[AFD_R_CT+:AFD_CNT_W] = {AFD_CNT_W{1'b0}};
  assign lk_zero_rate_s7[AFD_R_CPREV+:AFD_CNT_W] = {AFD_CNT_W{1'b0}};

  assign lk_s7_shared_we = lk_fallback_s7 | lk_restart_s7 | lk_is_scrub_shared_s7;
  assign lk_s7_shared_rate = lk_restart_s7
      ? lk_zero_rate_s7 : lk_rolled_s7[LK_NUM_WAYS*LK_RATE_W+:LK_RATE_W];

  // descriptor result
  reg [AFD_PROF_W-1:0] lk_hit_prof_s7;
  reg [LK_COUNT_W-1:0] lk_hit_count_s7;
  integer i;

  always @(*) begin
    lk_hit_prof_s7  = {AFD_PROF_W{1'b0}};
    lk_hit_count_s7 = {LK_COUNT_W{1'b0}};
    for (i = 0; i < LK_NUM_WAYS; i = i + 1) begin
      lk_hit_prof_s7 = lk_hit_prof_s7
          | ({AFD_PROF_W{lk_hit_first_s7[i]}} & lk_s7_view[i*LK_ENTRY_W+AFD_E_PROF+:AFD_PROF_W]);
      lk_hit_count_s7 = lk_hit_count_s7
          | ({LK_COUNT_W{lk_hit_first_s7[i]}} & lk_rolled_s7[i*LK_RATE_W+AFD_R_CT+:LK_COUNT_W]);
    end
  end

  wire [ AFD_WAY_W-1:0] lk_result_way_s7 = lk_encode(lk_hit_first_s7 | lk_insert_s7);
  wire [AFD_FLOW_W-1:0] lk_shared_flow_s7 = {{(AFD_FLOW_W - AFD_CLS_W) {1'b0}}, lk_s7_cls};

  assign lk_s7_res_shared = lk_fallback_s7;
  assign lk_s7_res_flow = lk_fallback_s7 ? lk_shared_flow_s7 : {lk_result_way_s7, lk_s7_set};
  assign lk_s7_res_prof = lk_any_hit_s7 ? lk_hit_prof_s7
      : (lk_fallback_s7 ? lk_s7_sprof : lk_s7_dprof);
  assign lk_s7_res_count = lk_any_hit_s7 ? lk_hit_count_s7
      : (lk_fallback_s7 ? lk_rolled_s7[LK_NUM_WAYS*LK_RATE_W+AFD_R_CT+:LK_COUNT_W]
      : lk_new_entry_s7[AFD_E_CT+:LK_COUNT_W]);

  // command result
  wire [LK_NUM_WAYS-1:0] lk_read_way_s7 = {{(LK_NUM_WAYS - 1) {1'b0}}, 1'b1} << lk_s7_way;
  wire [LK_NUM_WAYS-1:0] lk_target_s7 = lk_is_read_s7
      ? lk_read_way_s7 : (lk_hit_first_s7 | lk_insert_s7);
  wire lk_done_s7 = |lk_target_s7;
  wire lk_live_before_s7 = |(lk_target_s7 & lk_s7_live);
  wire lk_live_after_s7 = lk_done_s7 & (lk_is_read_s7 ? lk_live_before_s7 : ~lk_is_delete_s7);
  wire [AFD_WAY_W-1:0] lk_target_way_s7 = lk_encode(lk_target_s7);
  reg [AFD_E_EPOCH-1:0] lk_target_flags_s7;
  reg [LK_RATE_W-1:0] lk_target_stored_s7;
  reg [LK_RATE_W-1:0] lk_target_view_s7;
  integer way;

  // the reported record skips the update mux. A live entry shows its
  // rollover and any other entry its stored record, which no command changes.
  always @(*) begin
    lk_target_flags_s7  = {AFD_E_EPOCH{1'b0}};
    lk_target_stored_s7 = {LK_RATE_W{1'b0}};
    lk_target_view_s7   = {LK_RATE_W{1'b0}};
    for (way = 0; way < LK_NUM_WAYS; way = way + 1) begin
      lk_target_flags_s7 = lk_target_flags_s7
          | ({AFD_E_EPOCH{lk_target_s7[way]}} & lk_s7_new_row[way*LK_ENTRY_W+:AFD_E_EPOCH]);
      lk_target_stored_s7 = lk_target_stored_s7
          | ({LK_RATE_W{lk_target_s7[way]}} & lk_s7_view[way*LK_ENTRY_W+AFD_E_EPOCH+:LK_RATE_W]);
      lk_target_view_s7 = lk_target_view_s7
          | ({LK_RATE_W{lk_target_s7[way] & ~lk_insert_s7[way]}} & lk_rolled_s7[way*LK_RATE_W+:LK_RATE_W])
          | ({LK_RATE_W{lk_insert_s7[way]}} & lk_new_entry_s7[AFD_E_EPOCH+:LK_RATE_W]);
    end
  end

  assign lk_s7_cres_valid = lk_is_command_s7;
  assign lk_s7_cres_fail = ~lk_done_s7;
  assign lk_s7_cres_hit = lk_is_read_s7 ? lk_live_before_s7 : lk_any_hit_s7;
  assign lk_s7_cres_live = lk_live_after_s7;
  assign lk_s7_cres_flow = lk_done_s7 ? {lk_target_way_s7, lk_s7_set} : {AFD_FLOW_W{1'b0}};
  assign lk_s7_cres_entry = {
    lk_live_after_s7 ? lk_target_view_s7 : lk_target_stored_s7, lk_target_flags_s7
  };

endmodule
