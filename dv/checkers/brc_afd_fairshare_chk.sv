module brc_afd_fairshare_chk #(
    parameter int EPOCH_W = 12
) (
    input logic            clk,
    input logic            rst_n,
    input logic            cfg_commit,
    input logic [    23:0] cfg_tupd,
    input logic [8*24-1:0] cfg_armin,
    input logic [8*24-1:0] cfg_armax,
    input logic [8*24-1:0] fs_ar,
    input logic            fs_upd,
    input logic [    23:0] fs_upd_count
);

  localparam logic [23:0] TUPD_MIN = 24'd16;

  a_tupd_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tupd >= TUPD_MIN)
  else $error("update period %0d below %0d", cfg_tupd, TUPD_MIN);

  a_update_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) fs_upd == (fs_upd_count == cfg_tupd - 1'b1))
  else $error("update flag %0b at count %0d of %0d", fs_upd, fs_upd_count, cfg_tupd);

  // the step candidates are registered, which needs a quiet cycle before every update
  a_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fs_upd || cfg_commit |=> !fs_upd)
  else $error("update cycle right after an update or commit cycle");

  a_count_restart :
  assert property (@(posedge clk) disable iff (!rst_n) fs_upd || cfg_commit |=> fs_upd_count == 0)
  else $error("update counter did not restart");

  // $past is kept out of the generate loop because Verilator 5.052 mixes up its
  // sampled values between loop iterations
  a_ar_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !fs_upd && !cfg_commit |=> $stable(fs_ar))
  else $error("AR changed outside update and commit cycles");

  for (genvar cls = 0; cls < 8; cls++) begin : g_cls
    wire [23:0] ar = fs_ar[cls*24+:24];
    wire [23:0] armin = cfg_armin[cls*24+:24];
    wire [23:0] armax = cfg_armax[cls*24+:24];

    // with crossed limits the clamp settles on ARMAX
    a_ar_in_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        ar <= armax && (ar >= armin || armin > armax))
    else $error("class %0d AR %h outside %h..%h", cls, ar, armin, armax);

    c_ar_at_min :
    cover property (@(posedge clk) disable iff (!rst_n) ar == armin && fs_upd);
    c_ar_at_max :
    cover property (@(posedge clk) disable iff (!rst_n) ar == armax && fs_upd);
  end

  c_commit_in_update :
  cover property (@(posedge clk) disable iff (!rst_n) fs_upd && cfg_commit);

endmodule
