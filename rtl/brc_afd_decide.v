`include "brc_afd_widths.vh"

module brc_afd_decide #(
    parameter EPOCH_W = 12
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [    `AFD_RS_W-1:0] lk_res_s8,
    input  wire [`AFD_WEIGHT_W-1:0] cfg_s9_weight,
    input  wire [ `AFD_FLOOR_W-1:0] cfg_s9_floor,
    output wire                     vrd_valid,
    input  wire                     vrd_ready,
    output wire                     vrd_admit,
    output wire                     vrd_shared,
    output wire [  `AFD_FLOW_W-1:0] vrd_flow,
    output wire [   `AFD_CLS_W-1:0] vrd_class,
    output wire [   `AFD_GEN_W-1:0] vrd_gen,
    output reg                      dec_vrd_pop,
    output wire                     dec_cnt_valid,
    output wire                     dec_cnt_admit,
    output wire [   `AFD_CLS_W-1:0] dec_cnt_cls,
    output wire [   `AFD_LEN_W-1:0] dec_cnt_len,
    output reg  [ `AFD_NUM_CLS-1:0] dec_held
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"

  localparam DEC_SAMPLE_W = AFD_LFSR_W + 1;
  localparam DEC_AR_HALF = AFD_AR_W / 2;
  localparam DEC_COUNT_HALF = AFD_CNT_W / 2;
  localparam DEC_SCALE_W = AFD_WEIGHT_FRAC + AFD_AR_FRAC;
  localparam DEC_SHARE_PART_W = AFD_WEIGHT_W + DEC_AR_HALF;
  localparam DEC_SHARE_W = AFD_WEIGHT_W + AFD_AR_W - DEC_SCALE_W;
  localparam DEC_SHIFTED_W = DEC_SHARE_W + (1 << AFD_KSH_W) - 1;
  localparam DEC_PRODUCT_PART_W = DEC_COUNT_HALF + DEC_SAMPLE_W;
  localparam DEC_PRODUCT_W = AFD_CNT_W + AFD_LFSR_W;
  localparam DEC_VERDICT_W = 1 + 1 + AFD_FLOW_W + AFD_CLS_W + AFD_GEN_W;
  localparam DEC_VERDICT_DEPTH = AFD_CREDITS;
  localparam [DEC_SAMPLE_W-1:0] DEC_SAMPLE_ONE = {1'b1, {AFD_LFSR_W{1'b0}}};
  localparam [AFD_NUM_CLS-1:0] DEC_CLASS_ONE = 1;

  // share scaled by 2^k and saturated at 2^28 - 1
  function [AFD_CNT_W-1:0] dec_scale;
    input [DEC_SHARE_W-1:0] share;
    input [AFD_KSH_W-1:0] shift;
    reg [DEC_SHIFTED_W-1:0] shifted;
    begin
      shifted   = {{(DEC_SHIFTED_W - DEC_SHARE_W) {1'b0}}, share} << shift;
      dec_scale = (|shifted[DEC_SHIFTED_W-1:AFD_CNT_W]) ? AFD_CNT_MAX : shifted[AFD_CNT_W-1:0];
    end
  endfunction

  // s8: complement of the sample
  wire dec_descriptor_s8 = lk_res_s8[AFD_RS_DESC];
  wire [AFD_LFSR_W-1:0] dec_lfsr_s8 = lk_res_s8[AFD_RS_LFSR+:AFD_LFSR_W];

  // u * R < (R - Aprev) * 2^16 is tested as Aprev * 2^16 < R * (2^16 - u), which
  // implies R > Aprev and needs no subtraction after the products
  wire [DEC_SAMPLE_W-1:0] dec_sample_s8 = DEC_SAMPLE_ONE - {1'b0, dec_lfsr_s8};

  reg dec_valid_s9;
  reg dec_shared_s9;
  reg [AFD_FLOW_W-1:0] dec_flow_s9;
  reg [AFD_CLS_W-1:0] dec_class_s9;
  reg [AFD_GEN_W-1:0] dec_generation_s9;
  reg [AFD_LEN_W-1:0] dec_length_s9;
  reg [AFD_KSH_W-1:0] dec_kc_s9;
  reg [AFD_KSH_W-1:0] dec_kp_s9;
  reg [AFD_AR_W-1:0] dec_ar_s9;
  reg [AFD_CNT_W-1:0] dec_count_prev_s9;
  reg [AFD_CNT_W-1:0] dec_count_s9;
  reg [DEC_SAMPLE_W-1:0] dec_sample_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s9 <= 1'b0;
    end else begin
      dec_valid_s9 <= dec_descriptor_s8;
    end
  end

  always @(posedge clk) begin
    dec_shared_s9     <= lk_res_s8[AFD_RS_SHARED];
    dec_flow_s9       <= lk_res_s8[AFD_RS_FLOW+:AFD_FLOW_W];
    dec_class_s9      <= lk_res_s8[AFD_RS_CLS+:AFD_CLS_W];
    dec_generation_s9 <= lk_res_s8[AFD_RS_GEN+:AFD_GEN_W];
    dec_length_s9     <= lk_res_s8[AFD_RS_LEN+:AFD_LEN_W];
    dec_kc_s9         <= lk_res_s8[AFD_RS_KC+:AFD_KSH_W];
    dec_kp_s9         <= lk_res_s8[AFD_RS_KP+:AFD_KSH_W];
    dec_ar_s9         <= lk_res_s8[AFD_RS_AR+:AFD_AR_W];
    dec_count_prev_s9 <= lk_res_s8[AFD_RS_CPREV+:AFD_CNT_W];
    dec_count_s9      <= lk_res_s8[AFD_RS_CT+:AFD_CNT_W];
    dec_sample_s9     <= dec_sample_s8;
  end

  // s9: partial products, floor scaled to both windows
  wire [AFD_CNT_W-1:0] dec_floor_wide_s9 = {{(AFD_CNT_W - AFD_FLOOR_W) {1'b0}}, cfg_s9_floor};
  wire [DEC_SHARE_PART_W-1:0] dec_weight_wide_s9 = {{DEC_AR_HALF{1'b0}}, cfg_s9_weight};
  wire [DEC_SHARE_PART_W-1:0] dec_ar_low_s9 = {{AFD_WEIGHT_W{1'b0}}, dec_ar_s9[DEC_AR_HALF-1:0]};
  wire [DEC_SHARE_PART_W-1:0] dec_ar_high_s9 = {
    {AFD_WEIGHT_W{1'b0}}, dec_ar_s9[AFD_AR_W-1:DEC_AR_HALF]
  };

  // the low bits of the lower half fall below the 2^-11 scaling and are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEC_SHARE_PART_W-1:0] dec_share_low_full_s9 = dec_weight_wide_s9 * dec_ar_low_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DEC_PRODUCT_PART_W-1:0] dec_sample_wide_s9 = {{DEC_COUNT_HALF{1'b0}}, dec_sample_s9};
  wire [DEC_PRODUCT_PART_W-1:0] dec_count_prev_low_s9 = {
    {DEC_SAMPLE_W{1'b0}}, dec_count_prev_s9[DEC_COUNT_HALF-1:0]
  };
  wire [DEC_PRODUCT_PART_W-1:0] dec_count_prev_high_s9 = {
    {DEC_SAMPLE_W{1'b0}}, dec_count_prev_s9[AFD_CNT_W-1:DEC_COUNT_HALF]
  };
  wire [DEC_PRODUCT_PART_W-1:0] dec_count_low_s9 = {
    {DEC_SAMPLE_W{1'b0}}, dec_count_s9[DEC_COUNT_HALF-1:0]
  };
  wire [DEC_PRODUCT_PART_W-1:0] dec_count_high_s9 = {
    {DEC_SAMPLE_W{1'b0}}, dec_count_s9[AFD_CNT_W-1:DEC_COUNT_HALF]
  };

  reg dec_valid_s10;
  reg dec_shared_s10;
  reg [AFD_FLOW_W-1:0] dec_flow_s10;
  reg [AFD_CLS_W-1:0] dec_class_s10;
  reg [AFD_GEN_W-1:0] dec_generation_s10;
  reg [AFD_LEN_W-1:0] dec_length_s10;
  reg [AFD_KSH_W-1:0] dec_kc_s10;
  reg [AFD_KSH_W-1:0] dec_kp_s10;
  reg dec_weighted_s10;
  reg [DEC_SHARE_PART_W-DEC_SCALE_W-1:0] dec_share_low_s10;
  reg [DEC_SHARE_PART_W-1:0] dec_share_high_s10;
  reg [DEC_PRODUCT_PART_W-1:0] dec_product_prev_low_s10;
  reg [DEC_PRODUCT_PART_W-1:0] dec_product_prev_high_s10;
  reg [DEC_PRODUCT_PART_W-1:0] dec_product_low_s10;
  reg [DEC_PRODUCT_PART_W-1:0] dec_product_high_s10;
  reg [AFD_CNT_W-1:0] dec_floor_prev_s10;
  reg [AFD_CNT_W-1:0] dec_floor_current_s10;
  reg [AFD_CNT_W-1:0] dec_count_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s10 <= 1'b0;
    end else begin
      dec_valid_s10 <= dec_valid_s9;
    end
  end

  always @(posedge clk) begin
    dec_shared_s10            <= dec_shared_s9;
    dec_flow_s10              <= dec_flow_s9;
    dec_class_s10             <= dec_class_s9;
    dec_generation_s10        <= dec_generation_s9;
    dec_length_s10            <= dec_length_s9;
    dec_kc_s10                <= dec_kc_s9;
    dec_kp_s10                <= dec_kp_s9;
    dec_weighted_s10          <= |cfg_s9_weight;
    dec_share_low_s10         <= dec_share_low_full_s9[DEC_SHARE_PART_W-1:DEC_SCALE_W];
    dec_share_high_s10        <= dec_weight_wide_s9 * dec_ar_high_s9;
    dec_product_prev_low_s10  <= dec_count_prev_low_s9 * dec_sample_wide_s9;
    dec_product_prev_high_s10 <= dec_count_prev_high_s9 * dec_sample_wide_s9;
    dec_product_low_s10       <= dec_count_low_s9 * dec_sample_wide_s9;
    dec_product_high_s10      <= dec_count_high_s9 * dec_sample_wide_s9;
    // the floor is 21 bits, so shifting by at most 7 never saturates
    dec_floor_prev_s10        <= dec_floor_wide_s9 << dec_kp_s9;
    dec_floor_current_s10     <= dec_floor_wide_s9 << dec_kc_s9;
    dec_count_s10             <= dec_count_s9;
  end

  // s10: product sums, the share is (W * AR) >> 11 taken straight from the two halves
  wire [DEC_SHARE_W-1:0] dec_share_s10 = {
    {(DEC_SHARE_W + DEC_SCALE_W - DEC_SHARE_PART_W) {1'b0}}, dec_share_low_s10
  } + {dec_share_high_s10, {(DEC_AR_HALF - DEC_SCALE_W) {1'b0}}};

  // R * (2^16 - u) < 2^44, so the top sum bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEC_PRODUCT_W:0] dec_product_prev_s10 = {
    {(DEC_PRODUCT_W + 1 - DEC_PRODUCT_PART_W) {1'b0}}, dec_product_prev_low_s10
  } + {dec_product_prev_high_s10, {DEC_COUNT_HALF{1'b0}}};
  wire [DEC_PRODUCT_W:0] dec_product_s10 = {
    {(DEC_PRODUCT_W + 1 - DEC_PRODUCT_PART_W) {1'b0}}, dec_product_low_s10
  } + {dec_product_high_s10, {DEC_COUNT_HALF{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  reg dec_valid_s11;
  reg dec_shared_s11;
  reg [AFD_FLOW_W-1:0] dec_flow_s11;
  reg [AFD_CLS_W-1:0] dec_class_s11;
  reg [AFD_GEN_W-1:0] dec_generation_s11;
  reg [AFD_LEN_W-1:0] dec_length_s11;
  reg [AFD_KSH_W-1:0] dec_kc_s11;
  reg [AFD_KSH_W-1:0] dec_kp_s11;
  reg dec_weighted_s11;
  reg [DEC_SHARE_W-1:0] dec_share_s11;
  reg [DEC_PRODUCT_W-1:0] dec_product_prev_s11;
  reg [DEC_PRODUCT_W-1:0] dec_product_s11;
  reg [AFD_CNT_W-1:0] dec_floor_prev_s11;
  reg [AFD_CNT_W-1:0] dec_floor_current_s11;
  reg [AFD_CNT_W-1:0] dec_count_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s11 <= 1'b0;
    end else begin
      dec_valid_s11 <= dec_valid_s10;
    end
  end

  always @(posedge clk) begin
    dec_shared_s11        <= dec_shared_s10;
    dec_flow_s11          <= dec_flow_s10;
    dec_class_s11         <= dec_class_s10;
    dec_generation_s11    <= dec_generation_s10;
    dec_length_s11        <= dec_length_s10;
    dec_kc_s11            <= dec_kc_s10;
    dec_kp_s11            <= dec_kp_s10;
    dec_weighted_s11      <= dec_weighted_s10;
    dec_share_s11         <= dec_share_s10;
    dec_product_prev_s11  <= dec_product_prev_s10[DEC_PRODUCT_W-1:0];
    dec_product_s11       <= dec_product_s10[DEC_PRODUCT_W-1:0];
    dec_floor_prev_s11    <= dec_floor_prev_s10;
    dec_floor_current_s11 <= dec_floor_current_s10;
    dec_count_s11         <= dec_count_s10;
  end

  // s11: shares scaled and saturated, comparisons
  wire [AFD_CNT_W-1:0] dec_share_prev_s11 = dec_scale(dec_share_s11, dec_kp_s11);
  wire [AFD_CNT_W-1:0] dec_share_current_s11 = dec_scale(dec_share_s11, dec_kc_s11);

  // max(T, F) * 2^16 < P splits into two comparisons against P, and C > max(T, F) likewise
  wire dec_drop_r_s11 = ({dec_share_prev_s11, {AFD_LFSR_W{1'b0}}} < dec_product_prev_s11) &
      ({dec_floor_prev_s11, {AFD_LFSR_W{1'b0}}} < dec_product_prev_s11);
  wire dec_drop_c_s11 = ({dec_share_current_s11, {AFD_LFSR_W{1'b0}}} < dec_product_s11) &
      ({dec_floor_current_s11, {AFD_LFSR_W{1'b0}}} < dec_product_s11);
  wire dec_hold_s11 = (dec_count_s11 > dec_share_current_s11) &
      (dec_count_s11 > dec_floor_current_s11) & dec_weighted_s11;

  reg dec_valid_s12;
  reg dec_admit_s12;
  reg dec_shared_s12;
  reg [AFD_FLOW_W-1:0] dec_flow_s12;
  reg [AFD_CLS_W-1:0] dec_class_s12;
  reg [AFD_GEN_W-1:0] dec_generation_s12;
  reg [AFD_LEN_W-1:0] dec_length_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s12 <= 1'b0;
      dec_held      <= {AFD_NUM_CLS{1'b0}};
    end else begin
      dec_valid_s12 <= dec_valid_s11;
      dec_held      <= (dec_valid_s11 & dec_hold_s11) ? DEC_CLASS_ONE << dec_class_s11 :
                       {AFD_NUM_CLS{1'b0}};
    end
  end

  always @(posedge clk) begin
    dec_admit_s12      <= ~(dec_drop_r_s11 | dec_drop_c_s11);
    dec_shared_s12     <= dec_shared_s11;
    dec_flow_s12       <= dec_flow_s11;
    dec_class_s12      <= dec_class_s11;
    dec_generation_s12 <= dec_generation_s11;
    dec_length_s12     <= dec_length_s11;
  end

  // s12: counters and verdict fifo
  assign dec_cnt_valid = dec_valid_s12;
  assign dec_cnt_admit = dec_admit_s12;
  assign dec_cnt_cls   = dec_class_s12;
  assign dec_cnt_len   = dec_length_s12;

  wire [DEC_VERDICT_W-1:0] dec_verdict_s12 = {
    dec_admit_s12, dec_shared_s12, dec_flow_s12, dec_class_s12, dec_generation_s12
  };
  wire [DEC_VERDICT_W-1:0] dec_verdict_out;

  // credits in the scheduler keep the fifo from filling, the checker watches its ready
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) wire dec_verdict_space;
  /* verilator lint_on UNUSEDSIGNAL */

  brc_fifo #(
      .WIDTH(DEC_VERDICT_W),
      .DEPTH(DEC_VERDICT_DEPTH)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_valid_s12),
      .in_ready (dec_verdict_space),
      .in_data  (dec_verdict_s12),
      .out_valid(vrd_valid),
      .out_ready(vrd_ready),
      .out_data (dec_verdict_out)
  );

  assign vrd_admit = dec_verdict_out[DEC_VERDICT_W-1];
  assign vrd_shared = dec_verdict_out[DEC_VERDICT_W-2];
  assign vrd_flow = dec_verdict_out[AFD_GEN_W+AFD_CLS_W+:AFD_FLOW_W];
  assign vrd_class = dec_verdict_out[AFD_GEN_W+:AFD_CLS_W];
  assign vrd_gen = dec_verdict_out[AFD_GEN_W-1:0];

  // credit return, one cycle after the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_vrd_pop <= 1'b0;
    end else begin
      dec_vrd_pop <= vrd_valid & vrd_ready;
    end
  end

endmodule
