module brc_afd_decide_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        res_desc_s8,
    input logic [ 2:0] res_kc_s8,
    input logic [ 2:0] res_kp_s8,
    input logic [15:0] res_sample_s8,
    input logic [23:0] res_ar_s8,
    input logic [27:0] res_c_s8,
    input logic [27:0] res_r_s8,
    input logic [15:0] cfg_s9_weight,
    input logic [20:0] cfg_s9_floor,
    input logic        vrd_valid,
    input logic        vrd_ready,
    input logic        vrd_admit,
    input logic        vrd_shared,
    input logic [13:0] vrd_flow,
    input logic [ 2:0] vrd_class,
    input logic [ 7:0] vrd_gen,
    input logic        dec_vrd_pop,
    input logic        dec_verdict_space,
    input logic        dec_cnt_valid,
    input logic        dec_cnt_admit,
    input logic [ 2:0] dec_cnt_cls,
    input logic [ 7:0] dec_held,
    input logic        dec_valid_s12
);

  typedef longint unsigned count_t;

  localparam count_t COUNT_MAX = (64'd1 << 28) - 1;

  // drop rule of the interface specification, in 64-bit integers
  typedef struct packed {
    logic drop;
    logic hold;
    logic allotted;
    logic over;
    logic weighted;
  } rule_t;

  function automatic count_t larger(count_t a, count_t b);
    return a > b ? a : b;
  endfunction

  function automatic count_t smaller(count_t a, count_t b);
    return a < b ? a : b;
  endfunction

  function automatic rule_t rule(count_t w, count_t ar, count_t floor, count_t kc, count_t kp,
                                 count_t u, count_t r, count_t c);
    count_t a14, aprev, acur, factor;
    logic drop_r, drop_c;
    a14 = larger((w * ar) >> 11, floor);
    aprev = smaller(a14 << kp, COUNT_MAX);
    acur = smaller(a14 << kc, COUNT_MAX);
    factor = 65536 - u;
    drop_r = (aprev << 16) < r * factor;
    drop_c = (acur << 16) < c * factor;
    return '{
        drop: drop_r || drop_c,
        hold: c > acur && w != 0,
        allotted: r <= aprev && c <= acur,
        over: c > acur,
        weighted: w != 0
    };
  endfunction

  // fields of the op at s9
  logic valid_s9, valid_s10, valid_s11, valid_s12;
  logic [2:0] kc_s9, kp_s9;
  logic [15:0] sample_s9;
  logic [23:0] ar_s9;
  logic [27:0] c_s9, r_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
    end else begin
      valid_s9  <= res_desc_s8;
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
      valid_s12 <= valid_s11;
    end
  end

  always_ff @(posedge clk) begin
    kc_s9     <= res_kc_s8;
    kp_s9     <= res_kp_s8;
    sample_s9 <= res_sample_s8;
    ar_s9     <= res_ar_s8;
    c_s9      <= res_c_s8;
    r_s9      <= res_r_s8;
  end

  // expected outcome, carried to s12
  rule_t expect_s9, expect_s10, expect_s11, expect_s12;

  assign expect_s9 = rule(
      count_t'(cfg_s9_weight),
      count_t'(ar_s9),
      count_t'(cfg_s9_floor),
      count_t'(kc_s9),
      count_t'(kp_s9),
      count_t'(sample_s9),
      count_t'(r_s9),
      count_t'(c_s9)
  );

  always_ff @(posedge clk) begin
    expect_s10 <= expect_s9;
    expect_s11 <= expect_s10;
    expect_s12 <= expect_s11;
  end

  wire [7:0] held_expect = (valid_s12 && expect_s12.hold) ? 8'd1 << dec_cnt_cls : 8'd0;
  wire [26:0] vrd_word = {vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen};

  // verdict transfer of the cycle before
  logic transfer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) transfer_q <= 1'b0;
    else transfer_q <= vrd_valid && vrd_ready;
  end

  // verdict stream
  a_vrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrd_valid && !vrd_ready |=> vrd_valid && $stable(vrd_word))
  else $error("verdict withdrawn or changed before it was taken");

  a_vrd_pop :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vrd_pop == transfer_q)
  else $error("credit return is not the verdict transfer of the cycle before");

  a_vrd_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid_s12 |-> dec_verdict_space)
  else $error("verdict written into a full fifo");

  a_cnt_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cnt_valid == dec_valid_s12)
  else $error("counter update without a verdict");

  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cnt_valid == valid_s12)
  else $error("verdict not four cycles after the result word");

  // drop rule
  a_admit_within_allotment :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s12 && expect_s12.allotted |-> dec_cnt_admit)
  else $error("flow within Aprev and Acur was dropped");

  a_drop_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s12 && !dec_cnt_admit |-> expect_s12.drop)
  else $error("descriptor dropped with neither drop_r nor drop_c");

  a_admit_without_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s12 && dec_cnt_admit |-> !expect_s12.drop)
  else $error("descriptor admitted with drop_r or drop_c");

  // held flags
  a_held_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_held))
  else $error("held flags %b set for more than one class", dec_held);

  a_held_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) dec_held != 8'd0 |-> dec_cnt_valid)
  else $error("held flag without a verdict in s12");

  a_held_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_held != 8'd0 |-> valid_s12 && expect_s12.weighted)
  else $error("held flag set for a weight of zero");

  a_held_rule :
  assert property (@(posedge clk) disable iff (!rst_n) dec_held == held_expect)
  else $error("held flags %b for class %0d, expected %b", dec_held, dec_cnt_cls, held_expect);

  c_vrd_stall : cover property (@(posedge clk) disable iff (!rst_n) vrd_valid && !vrd_ready);
  c_drop : cover property (@(posedge clk) disable iff (!rst_n) valid_s12 && !dec_cnt_admit);
  c_drop_not_over :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s12 && !dec_cnt_admit && !expect_s12.over);
  c_admit_over :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s12 && dec_cnt_admit && expect_s12.over);
  c_over_weightless :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_s12 && expect_s12.over && !expect_s12.weighted);

endmodule
