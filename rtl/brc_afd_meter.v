`include "brc_afd_widths.vh"

module brc_afd_meter #(
    parameter EPOCH_W = 12
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cfg_commit,
    input  wire [`AFD_KSH_W-1:0] cfg_wshift_new,
    output reg  [   EPOCH_W-1:0] mtr_epoch,
    output reg  [`AFD_KSH_W-1:0] mtr_kc,
    output reg  [`AFD_KSH_W-1:0] mtr_kp,
    output reg                   mtr_boundary,
    output reg                   mtr_boundary_next
);

  `include "brc_afd_params.vh"
  `include "brc_afd_regs.vh"

  localparam MTR_CNT_W = AFD_K_MAX;
  localparam [4:0] MTR_K_MIN = AFD_K_MIN;
  localparam [4:0] MTR_RST_KSH_FULL = AFD_RST_WIN_K - MTR_K_MIN;
  localparam [AFD_KSH_W-1:0] MTR_RST_KSH = MTR_RST_KSH_FULL[AFD_KSH_W-1:0];
  localparam [EPOCH_W-1:0] MTR_EPOCH_ONE = 1;
  localparam [MTR_CNT_W-1:0] MTR_CNT_ONE = 1;

  reg [MTR_CNT_W-1:0] mtr_count;
  reg [MTR_CNT_W-1:0] mtr_count_early;

  // count value two before the last cycle of a window of 2^(14+kc) cycles
  always @(*) begin
    case (mtr_kc)
      3'd0: mtr_count_early = 20'h03ffd;
      3'd1: mtr_count_early = 20'h07ffd;
      3'd2: mtr_count_early = 20'h0fffd;
      3'd3: mtr_count_early = 20'h1fffd;
      3'd4: mtr_count_early = 20'h3fffd;
      3'd5: mtr_count_early = 20'h7fffd;
      default: mtr_count_early = 20'hffffd;
    endcase
  end

  // window counter and boundary flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_count         <= {MTR_CNT_W{1'b0}};
      mtr_boundary_next <= 1'b0;
      mtr_boundary      <= 1'b0;
    end else begin
      mtr_count         <= mtr_boundary ? {MTR_CNT_W{1'b0}} : mtr_count + MTR_CNT_ONE;
      mtr_boundary_next <= mtr_count == mtr_count_early;
      mtr_boundary      <= mtr_boundary_next;
    end
  end

  // epoch and window shifts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_epoch <= {EPOCH_W{1'b0}};
      mtr_kc    <= MTR_RST_KSH;
      mtr_kp    <= MTR_RST_KSH;
    end else if (mtr_boundary) begin
      mtr_epoch <= mtr_epoch + MTR_EPOCH_ONE;
      mtr_kp    <= mtr_kc;
      if (cfg_commit) begin
        mtr_kc <= cfg_wshift_new;
      end
    end
  end

endmodule
