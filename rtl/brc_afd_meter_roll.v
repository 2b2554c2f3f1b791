`include "brc_afd_widths.vh"

module brc_afd_meter_roll #(
    parameter EPOCH_W = 12
) (
    input  wire [`AFD_RATE_W-1:0] lk_s7_rate,
    input  wire [    EPOCH_W-1:0] lk_s7_epoch,
    input  wire [ `AFD_LEN_W-1:0] lk_s7_len,
    output wire [`AFD_RATE_W-1:0] mtr_s7_rate
);

  // the shared tables define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [EPOCH_W-1:0] LK_EPOCH_ONE = 1;

  wire [EPOCH_W-1:0] lk_record_epoch_s7 = lk_s7_rate[AFD_R_EPOCH+:EPOCH_W];
  wire [AFD_CNT_W-1:0] lk_record_ct_s7 = lk_s7_rate[AFD_R_CT+:AFD_CNT_W];
  wire [AFD_CNT_W-1:0] lk_record_cprev_s7 = lk_s7_rate[AFD_R_CPREV+:AFD_CNT_W];

  // epoch distance 0, 1 or more
  wire lk_distance_zero_s7 = lk_record_epoch_s7 == lk_s7_epoch;
  wire lk_distance_one_s7 = lk_record_epoch_s7 == lk_s7_epoch - LK_EPOCH_ONE;

  // saturating add
  wire [AFD_CNT_W:0] lk_extended_len_s7 = {{(AFD_CNT_W + 1 - AFD_LEN_W) {1'b0}}, lk_s7_len};
  wire [AFD_CNT_W:0] lk_sum_s7 = {1'b0, lk_record_ct_s7} + lk_extended_len_s7;
  wire [AFD_CNT_W-1:0] lk_ct_saturated_s7
      = lk_sum_s7[AFD_CNT_W] ? AFD_CNT_MAX : lk_sum_s7[AFD_CNT_W-1:0];

  assign mtr_s7_rate[AFD_R_EPOCH+:EPOCH_W] = lk_s7_epoch;
  assign mtr_s7_rate[AFD_R_CT+:AFD_CNT_W] = lk_distance_zero_s7 ? lk_ct_saturated_s7
      : lk_extended_len_s7[AFD_CNT_W-1:0];
  assign mtr_s7_rate[AFD_R_CPREV+:AFD_CNT_W] = lk_distance_zero_s7 ? lk_record_cprev_s7
      : (lk_distance_one_s7 ? lk_record_ct_s7 : {AFD_CNT_W{1'b0}});

endmodule
