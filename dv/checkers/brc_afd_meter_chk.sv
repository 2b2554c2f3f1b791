module brc_afd_meter_chk #(
    parameter int EPOCH_W = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cfg_commit,
    input logic [        2:0] cfg_wshift_new,
    input logic [EPOCH_W-1:0] mtr_epoch,
    input logic [        2:0] mtr_kc,
    input logic [        2:0] mtr_kp,
    input logic               mtr_boundary,
    input logic               mtr_boundary_next,
    input logic [       19:0] mtr_count
);

  localparam logic [2:0] KSH_MAX = 3'd6;

  wire [31:0] window_last = (32'd1 << (32'd14 + 32'(mtr_kc))) - 32'd1;

  a_kc_range :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_kc <= KSH_MAX && mtr_kp <= KSH_MAX)
  else $error("window shift out of range kc %0d kp %0d", mtr_kc, mtr_kp);

  a_new_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit |-> cfg_wshift_new <= KSH_MAX)
  else $error("new window shift %0d out of range", cfg_wshift_new);

  a_commit_in_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit |-> mtr_boundary)
  else $error("commit outside a boundary cycle");

  a_epoch_steps_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && mtr_epoch != $past(
      mtr_epoch
  ) |-> $past(
      mtr_boundary
  ))
  else $error("epoch changed without a boundary");

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_boundary |=> mtr_epoch == $past(
      mtr_epoch
  ) + 1'b1 && mtr_count == 0)
  else $error("epoch or window counter wrong after a boundary");

  a_shifts_move_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_boundary |=> mtr_kp == $past(
      mtr_kc
  ) && mtr_kc == ($past(
      cfg_commit
  ) ? $past(
      cfg_wshift_new
  ) : $past(
      mtr_kc
  )))
  else $error("window shifts did not move at the boundary");

  a_shifts_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      mtr_boundary
  ) |-> $stable(
      mtr_kc
  ) && $stable(
      mtr_kp
  ))
  else $error("window shift changed inside a window");

  a_boundary_at_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_boundary == (32'(mtr_count) == window_last))
  else $error("boundary flag %0b at count %0d kc %0d", mtr_boundary, mtr_count, mtr_kc);

  a_next_before_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_boundary_next == (32'(mtr_count) + 32'd1 == window_last))
  else $error("boundary_next flag %0b at count %0d kc %0d", mtr_boundary_next, mtr_count, mtr_kc);

  a_next_then_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_boundary_next |=> mtr_boundary)
  else $error("no boundary after boundary_next");

  a_boundary_after_next :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && mtr_boundary |-> $past(
      mtr_boundary_next
  ))
  else $error("boundary without boundary_next in the cycle before");

  c_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_boundary);
  c_shift_change :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_commit && cfg_wshift_new != mtr_kc);
  c_epoch_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_boundary && &mtr_epoch);

endmodule
