`include "brc_afd_widths.vh"

module brc_afd_fairshare #(
    parameter EPOCH_W = 12
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [   `AFD_NUM_CLS*`AFD_QD_W-1:0] q_depth,
    input  wire                                 cfg_commit,
    input  wire [              `AFD_TUPD_W-1:0] cfg_tupd,
    input  wire [   `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmin,
    input  wire [   `AFD_NUM_CLS*`AFD_QD_W-1:0] cfg_qmax,
    input  wire [   `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armin_next,
    input  wire [   `AFD_NUM_CLS*`AFD_AR_W-1:0] cfg_armax_next,
    input  wire [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_inc_sh,
    input  wire [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_dec_sh,
    input  wire [`AFD_NUM_CLS*`AFD_SHIFT_W-1:0] cfg_avg_sh,
    input  wire                                 mtr_boundary,
    input  wire                                 dec_cnt_valid,
    input  wire [               `AFD_CLS_W-1:0] dec_cnt_cls,
    input  wire [             `AFD_NUM_CLS-1:0] dec_held,
    output wire [   `AFD_NUM_CLS*`AFD_AR_W-1:0] fs_ar
);

  `include "brc_afd_params.vh"
  `include "brc_afd_regs.vh"

  localparam FS_STEP_W = AFD_AR_W + 1;
  localparam [AFD_TUPD_W-1:0] FS_TUPD_TWO = 2;
  localparam [AFD_TUPD_W-1:0] FS_TUPD_ONE = 1;
  localparam [AFD_CLS_W-1:0] FS_CLASS_ONE = 1;
  localparam [AFD_AR_W-1:0] FS_AR_ONE = 1;
  localparam [AFD_NUM_CLS-1:0] FS_ONE_CLASS = 1;
  localparam [AFD_AVG_FRAC-1:0] FS_FRACTION_ONES = {AFD_AVG_FRAC{1'b1}};

  // crossed limits settle on ARMAX, as min(max(x, ARMIN), ARMAX) does
  function [AFD_AR_W-1:0] fs_clamp;
    input [FS_STEP_W-1:0] value;
    input [AFD_AR_W-1:0] low;
    input [AFD_AR_W-1:0] high;
    begin
      if ((low > high) || (value > {1'b0, high})) fs_clamp = high;
      else if (value < {1'b0, low}) fs_clamp = low;
      else fs_clamp = value[AFD_AR_W-1:0];
    end
  endfunction

  // update counter, the update cycle flag is registered one cycle ahead
  reg  [AFD_TUPD_W-1:0] fs_update_count;
  reg                   fs_update;
  wire                  fs_restart = fs_update | cfg_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_update_count <= {AFD_TUPD_W{1'b0}};
      fs_update       <= 1'b0;
    end else if (fs_restart) begin
      fs_update_count <= {AFD_TUPD_W{1'b0}};
      fs_update       <= 1'b0;
    end else begin
      fs_update_count <= fs_update_count + FS_TUPD_ONE;
      fs_update       <= (fs_update_count == cfg_tupd - FS_TUPD_TWO);
    end
  end

  // visited class and step flags
  reg  [  AFD_CLS_W-1:0] fs_class;
  reg  [AFD_NUM_CLS-1:0] fs_pending;
  wire [  AFD_CLS_W-1:0] fs_class_next = fs_class + FS_CLASS_ONE;
  wire [AFD_NUM_CLS-1:0] fs_visit = {{(AFD_NUM_CLS - 1) {1'b0}}, 1'b1} << fs_class;
  wire                   fs_step = fs_pending[fs_class];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_class   <= {AFD_CLS_W{1'b0}};
      fs_pending <= {AFD_NUM_CLS{1'b0}};
    end else begin
      fs_class   <= fs_class_next;
      fs_pending <= fs_update ? {AFD_NUM_CLS{1'b1}} : (fs_pending & ~fs_visit);
    end
  end

  // The class of an empty slot comes from an unreset stage, so the class decode is selected by
  // the valid rather than shifted with it, which keeps an unknown class out of simulation.
  wire [AFD_NUM_CLS-1:0] fs_arrived = dec_cnt_valid ? (FS_ONE_CLASS << dec_cnt_cls) :
      {AFD_NUM_CLS{1'b0}};

  // held flags, cleared by the step, and traffic seen in this or the last window
  reg [AFD_NUM_CLS-1:0] fs_held;
  reg [AFD_NUM_CLS-1:0] fs_seen_current;
  reg [AFD_NUM_CLS-1:0] fs_seen_previous;
  wire [AFD_NUM_CLS-1:0] fs_stepped = fs_visit & {AFD_NUM_CLS{fs_step}};
  wire [AFD_NUM_CLS-1:0] fs_seen_window = fs_seen_current | fs_arrived;
  wire fs_held_visited = fs_held[fs_class];
  wire fs_seen_visited = fs_seen_current[fs_class] | fs_seen_previous[fs_class];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_held          <= {AFD_NUM_CLS{1'b0}};
      fs_seen_current  <= {AFD_NUM_CLS{1'b0}};
      fs_seen_previous <= {AFD_NUM_CLS{1'b0}};
    end else begin
      fs_held <= dec_held | (fs_held & ~fs_stepped);
      if (mtr_boundary) begin
        fs_seen_current  <= {AFD_NUM_CLS{1'b0}};
        fs_seen_previous <= fs_seen_window;
      end else begin
        fs_seen_current <= fs_seen_window;
      end
    end
  end

  // per-class state
  wire [AFD_NUM_CLS*AFD_AVG_W-1:0] fs_avg_all;
  wire [ AFD_NUM_CLS*AFD_AR_W-1:0] fs_ar_clamped;
  wire [            AFD_AVG_W-1:0] fs_avg_new;
  wire [             AFD_AR_W-1:0] fs_ar_new;
  wire                             fs_ar_moves;

  genvar c;
  generate
    for (c = 0; c < AFD_NUM_CLS; c = c + 1) begin : g_class
      wire [AFD_AR_W-1:0] fs_class_armin = cfg_armin_next[c*AFD_AR_W+:AFD_AR_W];
      wire [AFD_AR_W-1:0] fs_class_armax = cfg_armax_next[c*AFD_AR_W+:AFD_AR_W];

      reg [AFD_AVG_W-1:0] fs_class_avg;
      reg [AFD_AR_W-1:0] fs_class_ar;
      wire [AFD_AR_W-1:0] fs_class_ar_clamped = fs_clamp(
          {1'b0, fs_class_ar}, fs_class_armin, fs_class_armax
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fs_class_avg <= {AFD_AVG_W{1'b0}};
        end else if (fs_visit[c]) begin
          fs_class_avg <= fs_avg_new;
        end
      end

      // every class takes the next cycle's limits, so a commit clamps all eight
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fs_class_ar <= AFD_RST_ARMAX;
        end else begin
          fs_class_ar <= (fs_visit[c] && fs_ar_moves) ? fs_ar_new : fs_class_ar_clamped;
        end
      end

      assign fs_avg_all[c*AFD_AVG_W+:AFD_AVG_W] = fs_class_avg;
      assign fs_ar_clamped[c*AFD_AR_W+:AFD_AR_W] = fs_class_ar_clamped;
      assign fs_ar[c*AFD_AR_W+:AFD_AR_W] = fs_class_ar;
    end
  endgenerate

  // state of the class visited next cycle
  // The class visited next is never the one written at this edge, so its
  // average needs no bypass, and its AR is taken after this edge's clamp.
  reg [ AFD_QD_W-1:0] fs_q;
  reg [AFD_AVG_W-1:0] fs_avg_visited;
  reg [ AFD_AR_W-1:0] fs_ar_visited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_q           <= {AFD_QD_W{1'b0}};
      fs_avg_visited <= {AFD_AVG_W{1'b0}};
      fs_ar_visited  <= AFD_RST_ARMAX;
    end else begin
      fs_q           <= q_depth[fs_class_next*AFD_QD_W+:AFD_QD_W];
      fs_avg_visited <= fs_avg_all[fs_class_next*AFD_AVG_W+:AFD_AVG_W];
      fs_ar_visited  <= fs_ar_clamped[fs_class_next*AFD_AR_W+:AFD_AR_W];
    end
  end

  // settings of the visited class
  wire [AFD_QD_W-1:0] fs_qmin = cfg_qmin[fs_class*AFD_QD_W+:AFD_QD_W];
  wire [AFD_QD_W-1:0] fs_qmax = cfg_qmax[fs_class*AFD_QD_W+:AFD_QD_W];
  wire [AFD_AR_W-1:0] fs_armin = cfg_armin_next[fs_class*AFD_AR_W+:AFD_AR_W];
  wire [AFD_AR_W-1:0] fs_armax = cfg_armax_next[fs_class*AFD_AR_W+:AFD_AR_W];
  wire [AFD_SHIFT_W-1:0] fs_inc_shift = cfg_inc_sh[fs_class*AFD_SHIFT_W+:AFD_SHIFT_W];
  wire [AFD_SHIFT_W-1:0] fs_dec_shift = cfg_dec_sh[fs_class*AFD_SHIFT_W+:AFD_SHIFT_W];
  wire [AFD_SHIFT_W-1:0] fs_avg_shift = cfg_avg_sh[fs_class*AFD_SHIFT_W+:AFD_SHIFT_W];

  // average: avg + ((q << 16) - avg) >>> s is rewritten as
  // avg + (q << 16 >> s) - (avg >> s) - (avg mod 2^s != 0), which is exact for s < 16
  // and keeps the shifts off the carry chain
  wire [AFD_AVG_W-1:0] fs_q_scaled = {fs_q, {AFD_AVG_FRAC{1'b0}}} >> fs_avg_shift;
  wire [AFD_AVG_W-1:0] fs_avg_scaled = fs_avg_visited >> fs_avg_shift;
  wire [AFD_AVG_FRAC-1:0] fs_fraction_mask = ~(FS_FRACTION_ONES << fs_avg_shift);
  wire fs_avg_remainder = |(fs_avg_visited[AFD_AVG_FRAC-1:0] & fs_fraction_mask);

  // carry-save form leaves one 40-bit carry chain
  wire [AFD_AVG_W-1:0] fs_avg_inverted = ~fs_avg_scaled;
  wire [AFD_AVG_W-1:0] fs_csa_sum = fs_avg_visited ^ fs_q_scaled ^ fs_avg_inverted;
  wire [   AFD_AVG_W-2:0] fs_csa_carry = (fs_avg_visited[AFD_AVG_W-2:0] & fs_q_scaled[AFD_AVG_W-2:0]) |
                                         (fs_avg_visited[AFD_AVG_W-2:0] & fs_avg_inverted[AFD_AVG_W-2:0]) |
                                         (fs_q_scaled[AFD_AVG_W-2:0] & fs_avg_inverted[AFD_AVG_W-2:0]);
  assign fs_avg_new = fs_csa_sum + {fs_csa_carry, ~fs_avg_remainder};

  // step
  wire fs_avg_high = (fs_avg_visited[AFD_AVG_W-1:AFD_AVG_FRAC] >= fs_qmax);
  wire fs_avg_low = (fs_avg_visited[AFD_AVG_W-1:AFD_AVG_FRAC] < fs_qmin);

  wire [AFD_AR_W-1:0] fs_ar_down = fs_ar_visited >> fs_dec_shift;
  wire [AFD_AR_W-1:0] fs_ar_up_raw = fs_ar_visited >> fs_inc_shift;
  wire [AFD_AR_W-1:0] fs_ar_up = (fs_ar_up_raw == {AFD_AR_W{1'b0}}) ? FS_AR_ONE : fs_ar_up_raw;
  wire [AFD_AR_W-1:0] fs_ar_decreased = fs_ar_visited - fs_ar_down;
  wire [FS_STEP_W-1:0] fs_ar_increased = {1'b0, fs_ar_visited} + {1'b0, fs_ar_up};

  // Both candidates are clamped and then chosen by and-or, not by a mux,
  // because synthesis shares the two carry chains behind a mux and puts the
  // queue comparisons ahead of them.
  wire [AFD_AR_W-1:0] fs_ar_decreased_clamped = fs_clamp(
      {1'b0, fs_ar_decreased}, fs_armin, fs_armax
  );
  wire [AFD_AR_W-1:0] fs_ar_increased_clamped = fs_clamp(fs_ar_increased, fs_armin, fs_armax);

  // rise only while a flow is held, or with no traffic at all
  assign fs_ar_moves = fs_step &&
      (fs_avg_high || (fs_avg_low && (fs_held_visited || !fs_seen_visited)));
  assign fs_ar_new   = ({AFD_AR_W{fs_avg_high}} & fs_ar_decreased_clamped) | ({AFD_AR_W{!fs_avg_high}} & fs_ar_increased_clamped);

endmodule
