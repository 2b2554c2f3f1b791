module brc_afd_fairshare_chk #(
    parameter int EPOCH_W = 12
) (
    input logic            clk,
    input logic            rst_n,
    input logic            cfg_commit,
    input logic [    23:0] cfg_tupd,
    input logic [8*24-1:0] cfg_armin_next,
    input logic [8*24-1:0] cfg_armax_next,
    input logic [8*24-1:0] fs_ar,
    input logic            fs_update,
    input logic [    23:0] fs_update_count,
    input logic [     2:0] fs_class,
    input logic [     7:0] fs_pending,
    input logic            fs_step,
    input logic [     7:0] dec_held,
    input logic [     7:0] fs_held,
    input logic            mtr_boundary,
    input logic [     7:0] fs_arrived,
    input logic [     7:0] fs_seen_current,
    input logic [     7:0] fs_seen_previous
);

  localparam logic [23:0] TUPD_MIN = 24'd8;

  // previous cycle, kept in registers because Verilator 5.052 mixes up the
  // sampled values of $past between generate loop iterations
  logic            started;
  logic [8*24-1:0] armin;
  logic [8*24-1:0] armax;
  logic [8*24-1:0] ar_past;
  logic            commit_past;
  logic            step_past;
  logic [     2:0] cls_past;
  logic [     7:0] dec_held_past;
  logic [     7:0] held_past;
  logic [     7:0] arrived_past;
  logic [     7:0] seen_past;
  logic [     7:0] current_past;
  logic            boundary_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    armin         <= cfg_armin_next;
    armax         <= cfg_armax_next;
    ar_past       <= fs_ar;
    commit_past   <= cfg_commit;
    step_past     <= fs_step;
    cls_past      <= fs_class;
    dec_held_past <= dec_held;
    held_past     <= fs_held;
    arrived_past  <= fs_arrived;
    seen_past     <= fs_seen_current | fs_seen_previous;
    current_past  <= fs_seen_current;
    boundary_past <= mtr_boundary;
  end

  // update counter
  a_tupd_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tupd >= TUPD_MIN)
  else $error("update period %0d below %0d", cfg_tupd, TUPD_MIN);

  a_update_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) fs_update == (fs_update_count == cfg_tupd - 1'b1))
  else $error("update flag %0b at count %0d of %0d", fs_update, fs_update_count, cfg_tupd);

  a_count_restart :
  assert property (@(posedge clk) disable iff (!rst_n) fs_update || cfg_commit |=> fs_update_count == 0)
  else $error("update counter did not restart");

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fs_update |=> !fs_update [* 7])
  else $error("update cycles less than %0d cycles apart", TUPD_MIN);

  // visit order and step flags
  a_first_visit :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> fs_class == 3'd0)
  else $error("class %0d visited in the first cycle after reset", fs_class);

  a_visit_order :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> fs_class == cls_past + 3'd1)
  else $error("class %0d visited after class %0d", fs_class, cls_past);

  a_flags_set :
  assert property (@(posedge clk) disable iff (!rst_n) fs_update |=> &fs_pending)
  else $error("step flags %b after an update cycle", fs_pending);

  a_round_done :
  assert property (@(posedge clk) disable iff (!rst_n) fs_update ##1 !fs_update [* 8] |=> fs_pending == 8'd0)
  else $error("step flags %b left eight cycles after an update cycle", fs_pending);

  for (genvar cls = 0; cls < 8; cls++) begin : g_cls
    wire [23:0] ar = fs_ar[cls*24+:24];
    wire [23:0] ar_low = armin[cls*24+:24];
    wire [23:0] ar_high = armax[cls*24+:24];
    localparam logic [2:0] CLS = 3'(cls);
    wire stepped = step_past && cls_past == CLS;

    // with crossed limits the clamp settles on ARMAX
    a_ar_in_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> ar <= ar_high && (ar >= ar_low || (ar_low > ar_high && ar == ar_high)))
    else $error("class %0d AR %h outside %h..%h", cls, ar, ar_low, ar_high);

    a_ar_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && !commit_past && !stepped |-> ar == ar_past[cls*24+:24])
    else $error("class %0d AR changed outside its step and commit cycles", cls);

    // held flags
    a_held_set :
    assert property (@(posedge clk) disable iff (!rst_n) started && dec_held_past[cls] |-> fs_held[cls])
    else $error("class %0d held flag clear after dec_held", cls);

    a_held_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && stepped && !dec_held_past[cls] |-> !fs_held[cls])
    else $error("class %0d held flag still set after its step", cls);

    a_held_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && !stepped && !dec_held_past[cls] |-> fs_held[cls] == held_past[cls])
    else $error("class %0d held flag changed without a step or dec_held", cls);

    a_seen_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && arrived_past[cls] |-> boundary_past ? fs_seen_previous[cls] : fs_seen_current[cls])
    else $error("class %0d seen flag clear after a descriptor", cls);

    a_seen_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && boundary_past |->
        !fs_seen_current[cls] && fs_seen_previous[cls] == (current_past[cls] | arrived_past[cls]))
    else $error("class %0d seen flags not moved on at the boundary", cls);

    a_held_seen :
    assert property (@(posedge clk) disable iff (!rst_n) started && dec_held[cls] |-> fs_arrived[cls])
    else $error("class %0d held without a descriptor", cls);

    // A commit can raise ARMIN, so a class that does not rise may still be
    // clamped up to the new lower limit, or to ARMAX when the limits cross.
    a_no_rise_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && stepped && !held_past[cls] && seen_past[cls] |->
        ar <= ar_past[cls*24+:24] || ar == (ar_low > ar_high ? ar_high : ar_low))
    else $error("class %0d AR rose to %h with its held flag clear", cls, ar);

    c_ar_at_min :
    cover property (@(posedge clk) disable iff (!rst_n) started && stepped && ar == ar_low);
    c_ar_at_max :
    cover property (@(posedge clk) disable iff (!rst_n) started && stepped && ar == ar_high);
  end

  c_commit_in_update :
  cover property (@(posedge clk) disable iff (!rst_n) fs_update && cfg_commit);
  c_commit_in_step :
  cover property (@(posedge clk) disable iff (!rst_n) fs_step && cfg_commit);
  c_commit_mid_round :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_commit && fs_pending != 8'd0 && fs_pending != 8'hff);
  c_step_in_update :
  cover property (@(posedge clk) disable iff (!rst_n) fs_step && fs_update);

endmodule
