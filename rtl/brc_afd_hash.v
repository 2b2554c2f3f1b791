`include "brc_afd_widths.vh"

module brc_afd_hash #(
    parameter EPOCH_W = 12
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [`AFD_SIG_W-1:0] lk_s1_sig,
    input  wire [`AFD_SIG_W-1:0] cfg_hash_key,
    output reg  [`AFD_SET_W-1:0] lk_s3_hset,
    output reg  [`AFD_TAG_W-1:0] lk_s3_htag
);

  // the shared tables define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LK_HALF_W = AFD_SIG_W / 2;
  localparam LK_ROTATE_A = 7;
  localparam LK_ROTATE_B = 19;
  localparam LK_ROTATE_C = 3;
  localparam LK_ROTATE_D = 13;

  reg  [LK_HALF_W-1:0] lk_round_one_s2;
  reg  [LK_HALF_W-1:0] lk_sig_low_s2;
  wire [LK_HALF_W-1:0] lk_round_one_s1;
  wire [LK_HALF_W-1:0] lk_round_two_s2;

  function [LK_HALF_W-1:0] lk_mix;
    input [LK_HALF_W-1:0] word;
    begin
      lk_mix = word ^ {word[LK_HALF_W-LK_ROTATE_A-1:0], word[LK_HALF_W-1:LK_HALF_W-LK_ROTATE_A]}
          ^ {word[LK_HALF_W-LK_ROTATE_B-1:0], word[LK_HALF_W-1:LK_HALF_W-LK_ROTATE_B]}
          ^ ({word[LK_HALF_W-LK_ROTATE_C-1:0], word[LK_HALF_W-1:LK_HALF_W-LK_ROTATE_C]}
          & {word[LK_HALF_W-LK_ROTATE_D-1:0], word[LK_HALF_W-1:LK_HALF_W-LK_ROTATE_D]});
    end
  endfunction

  // round one
  assign lk_round_one_s1 = lk_s1_sig[AFD_SIG_W-1:LK_HALF_W] ^ lk_mix(
      lk_s1_sig[LK_HALF_W-1:0] + cfg_hash_key[LK_HALF_W-1:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_round_one_s2 <= {LK_HALF_W{1'b0}};
      lk_sig_low_s2   <= {LK_HALF_W{1'b0}};
    end else begin
      lk_round_one_s2 <= lk_round_one_s1;
      lk_sig_low_s2   <= lk_s1_sig[LK_HALF_W-1:0];
    end
  end

  // round two
  assign lk_round_two_s2 = lk_sig_low_s2 ^ lk_mix(
      lk_round_one_s2 + cfg_hash_key[AFD_SIG_W-1:LK_HALF_W]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_s3_hset <= {AFD_SET_W{1'b0}};
      lk_s3_htag <= {AFD_TAG_W{1'b0}};
    end else begin
      lk_s3_hset <= lk_round_two_s2[AFD_SET_W-1:0] ^ lk_round_two_s2[2*AFD_SET_W-1:AFD_SET_W]
          ^ lk_round_one_s2[LK_HALF_W-1:LK_HALF_W-AFD_SET_W];
      lk_s3_htag <= {lk_round_one_s2, lk_round_two_s2[LK_HALF_W-1:AFD_SET_W]};
    end
  end

endmodule
