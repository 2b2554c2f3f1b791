`include "brc_afd_widths.vh"

module brc_afd_config_bank #(
    parameter EPOCH_W = 12
) (
    input wire clk,
    input wire rst_n,

    // shadow write, decoded by the parent
    input wire                   cfg_we,
    input wire                   cfg_wsel_win,
    input wire                   cfg_wsel_tupd,
    input wire                   cfg_wsel_qmin,
    input wire                   cfg_wsel_qmax,
    input wire                   cfg_wsel_armin,
    input wire                   cfg_wsel_armax,
    input wire                   cfg_wsel_ctrl,
    input wire                   cfg_wsel_weight,
    input wire                   cfg_wsel_floor,
    input wire [ `AFD_CLS_W-1:0] cfg_wcls,
    input wire [`AFD_PROF_W-1:0] cfg_wprof,
    input wire [           23:0] cfg_wdata,

    // refill from the other bank
    input wire                                   cfg_load,
    input wire [                 `AFD_KSH_W-1:0] cfg_load_wshift,
    input wire [                `AFD_TUPD_W-1:0] cfg_load_tupd,
    input wire [     `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_load_qmin,
    input wire [     `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_load_qmax,
    input wire [     `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_load_armin,
    input wire [     `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_load_armax,
    input wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_load_inc_sh,
    input wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_load_dec_sh,
    input wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_load_avg_sh,
    input wire [   `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_load_dprof,
    input wire [   `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_load_sprof,
    input wire [`AFD_NUM_PROF*`AFD_WEIGHT_W-1:0] cfg_load_weight,
    input wire [ `AFD_NUM_PROF*`AFD_FLOOR_W-1:0] cfg_load_floor,

    // bank contents
    output reg  [                 `AFD_KSH_W-1:0] cfg_wshift,
    output reg  [                `AFD_TUPD_W-1:0] cfg_tupd,
    output wire [     `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmin,
    output wire [     `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmax,
    output wire [     `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armin,
    output wire [     `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armax,
    output wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_inc_sh,
    output wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_dec_sh,
    output wire [  `AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_avg_sh,
    output wire [   `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_dprof,
    output wire [   `AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_sprof,
    output wire [`AFD_NUM_PROF*`AFD_WEIGHT_W-1:0] cfg_weight,
    output wire [ `AFD_NUM_PROF*`AFD_FLOOR_W-1:0] cfg_floor
);

  `include "brc_afd_params.vh"
  `include "brc_afd_regs.vh"

  localparam integer BANK_K_MIN_INT = AFD_K_MIN;
  localparam [AFD_KSH_W-1:0] BANK_K_MIN = BANK_K_MIN_INT[AFD_KSH_W-1:0];
  localparam [AFD_KSH_W-1:0] BANK_RST_WSHIFT = AFD_RST_WIN_K[AFD_KSH_W-1:0] - BANK_K_MIN;

  wire [AFD_KSH_W-1:0] cfg_wk_diff;

  // k is range-checked by the parent, so k - 14 modulo 8 is the shift
  assign cfg_wk_diff = cfg_wdata[AFD_KSH_W-1:0] - BANK_K_MIN;

  // window and update period
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wshift <= BANK_RST_WSHIFT;
      cfg_tupd   <= AFD_RST_TUPD;
    end else if (cfg_load) begin
      cfg_wshift <= cfg_load_wshift;
      cfg_tupd   <= cfg_load_tupd;
    end else if (cfg_we) begin
      if (cfg_wsel_win) begin
        cfg_wshift <= cfg_wk_diff;
      end
      if (cfg_wsel_tupd) begin
        cfg_tupd <= cfg_wdata[AFD_TUPD_W-1:0];
      end
    end
  end

  genvar c;
  genvar p;

  // per-class limits and control fields
  generate
    for (c = 0; c < AFD_NUM_CLS; c = c + 1) begin : g_cls
      localparam [AFD_CLS_W-1:0] CLS = c;
      wire cfg_cls_we;
      reg [AFD_QD_W-1:0] cfg_cls_qmin;
      reg [AFD_QD_W-1:0] cfg_cls_qmax;
      reg [AFD_AR_W-1:0] cfg_cls_armin;
      reg [AFD_AR_W-1:0] cfg_cls_armax;
      reg [AFD_SHIFT_W-1:0] cfg_cls_inc_sh;
      reg [AFD_SHIFT_W-1:0] cfg_cls_dec_sh;
      reg [AFD_SHIFT_W-1:0] cfg_cls_avg_sh;
      reg [AFD_PROF_W-1:0] cfg_cls_dprof;
      reg [AFD_PROF_W-1:0] cfg_cls_sprof;

      assign cfg_cls_we = cfg_we & (cfg_wcls == CLS);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_cls_qmin   <= AFD_RST_QMIN;
          cfg_cls_qmax   <= AFD_RST_QMAX;
          cfg_cls_armin  <= AFD_RST_ARMIN;
          cfg_cls_armax  <= AFD_RST_ARMAX;
          cfg_cls_inc_sh <= AFD_RST_INC_SH;
          cfg_cls_dec_sh <= AFD_RST_DEC_SH;
          cfg_cls_avg_sh <= AFD_RST_AVG_SH;
          cfg_cls_dprof  <= {AFD_PROF_W{1'b0}};
          cfg_cls_sprof  <= {AFD_PROF_W{1'b0}};
        end else if (cfg_load) begin
          cfg_cls_qmin   <= cfg_load_qmin[c*AFD_QD_W+:AFD_QD_W];
          cfg_cls_qmax   <= cfg_load_qmax[c*AFD_QD_W+:AFD_QD_W];
          cfg_cls_armin  <= cfg_load_armin[c*AFD_AR_W+:AFD_AR_W];
          cfg_cls_armax  <= cfg_load_armax[c*AFD_AR_W+:AFD_AR_W];
          cfg_cls_inc_sh <= cfg_load_inc_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W];
          cfg_cls_dec_sh <= cfg_load_dec_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W];
          cfg_cls_avg_sh <= cfg_load_avg_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W];
          cfg_cls_dprof  <= cfg_load_dprof[c*AFD_PROF_W+:AFD_PROF_W];
          cfg_cls_sprof  <= cfg_load_sprof[c*AFD_PROF_W+:AFD_PROF_W];
        end else if (cfg_cls_we) begin
          if (cfg_wsel_qmin) begin
            cfg_cls_qmin <= cfg_wdata[AFD_QD_W-1:0];
          end
          if (cfg_wsel_qmax) begin
            cfg_cls_qmax <= cfg_wdata[AFD_QD_W-1:0];
          end
          if (cfg_wsel_armin) begin
            cfg_cls_armin <= cfg_wdata[AFD_AR_W-1:0];
          end
          if (cfg_wsel_armax) begin
            cfg_cls_armax <= cfg_wdata[AFD_AR_W-1:0];
          end
          if (cfg_wsel_ctrl) begin
            cfg_cls_inc_sh <= cfg_wdata[AFD_CLS_INC_SH+:AFD_SHIFT_W];
            cfg_cls_dec_sh <= cfg_wdata[AFD_CLS_DEC_SH+:AFD_SHIFT_W];
            cfg_cls_avg_sh <= cfg_wdata[AFD_CLS_AVG_SH+:AFD_SHIFT_W];
            cfg_cls_dprof  <= cfg_wdata[AFD_CLS_DPROF+:AFD_PROF_W];
            cfg_cls_sprof  <= cfg_wdata[AFD_CLS_SPROF+:AFD_PROF_W];
          end
        end
      end

      assign cfg_qmin[c*AFD_QD_W+:AFD_QD_W] = cfg_cls_qmin;
      assign cfg_qmax[c*AFD_QD_W+:AFD_QD_W] = cfg_cls_qmax;
      assign cfg_armin[c*AFD_AR_W+:AFD_AR_W] = cfg_cls_armin;
      assign cfg_armax[c*AFD_AR_W+:AFD_AR_W] = cfg_cls_armax;
      assign cfg_inc_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W] = cfg_cls_inc_sh;
      assign cfg_dec_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W] = cfg_cls_dec_sh;
      assign cfg_avg_sh[c*AFD_SHIFT_W+:AFD_SHIFT_W] = cfg_cls_avg_sh;
      assign cfg_dprof[c*AFD_PROF_W+:AFD_PROF_W] = cfg_cls_dprof;
      assign cfg_sprof[c*AFD_PROF_W+:AFD_PROF_W] = cfg_cls_sprof;
    end
  endgenerate

  // weight profiles
  generate
    for (p = 0; p < AFD_NUM_PROF; p = p + 1) begin : g_prof
      localparam [AFD_PROF_W-1:0] PROF = p;
      wire cfg_prof_we;
      reg [AFD_WEIGHT_W-1:0] cfg_prof_weight;
      reg [AFD_FLOOR_W-1:0] cfg_prof_floor;

      assign cfg_prof_we = cfg_we & (cfg_wprof == PROF);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_prof_weight <= AFD_RST_WEIGHT;
          cfg_prof_floor  <= AFD_RST_FLOOR;
        end else if (cfg_load) begin
          cfg_prof_weight <= cfg_load_weight[p*AFD_WEIGHT_W+:AFD_WEIGHT_W];
          cfg_prof_floor  <= cfg_load_floor[p*AFD_FLOOR_W+:AFD_FLOOR_W];
        end else if (cfg_prof_we) begin
          if (cfg_wsel_weight) begin
            cfg_prof_weight <= cfg_wdata[AFD_WEIGHT_W-1:0];
          end
          if (cfg_wsel_floor) begin
            cfg_prof_floor <= cfg_wdata[AFD_FLOOR_W-1:0];
          end
        end
      end

      assign cfg_weight[p*AFD_WEIGHT_W+:AFD_WEIGHT_W] = cfg_prof_weight;
      assign cfg_floor[p*AFD_FLOOR_W+:AFD_FLOOR_W] = cfg_prof_floor;
    end
  endgenerate

endmodule
