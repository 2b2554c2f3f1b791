module brc_afd_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         desc_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         desc_valid,
    input logic [ 63:0] desc_sig,
    input logic [  2:0] desc_class,
    input logic [ 13:0] desc_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         vrd_valid,
    input logic         vrd_ready,
    input logic         vrd_admit,
    input logic         vrd_shared,
    input logic [ 13:0] vrd_flow,
    input logic [  2:0] vrd_class,
    input logic [  7:0] vrd_gen,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [191:0] q_depth,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [ 11:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [  3:0] apb_pstrb,
    input logic [  2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr
);

  // own copy of the two-flop reset release, so that the checks do not trust the block's
  logic chk_rst_meta;
  logic chk_rst_sync_n;
  logic chk_seen_reset;

  initial chk_seen_reset = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rst_meta   <= 1'b0;
      chk_rst_sync_n <= 1'b0;
    end else begin
      chk_rst_meta   <= 1'b1;
      chk_rst_sync_n <= chk_rst_meta;
    end
  end

  always @(posedge clk) if (!rst_n) chk_seen_reset <= 1'b1;

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !chk_rst_sync_n |-> !desc_ready && !vrd_valid && !apb_pready && !apb_pslverr)
  else $error("output active while the block is in reset");

  a_reset_zero :
  assert property (@(posedge clk) !chk_rst_sync_n |-> {
      vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen, apb_prdata
  } == '0)
  else $error("verdict fields or apb_prdata not zero while the block is in reset");

  a_outputs_known :
  assert property (@(posedge clk) chk_seen_reset |-> !$isunknown(
      {
        desc_ready,
        vrd_valid,
        vrd_admit,
        vrd_shared,
        vrd_flow,
        vrd_class,
        vrd_gen,
        apb_prdata,
        apb_pready,
        apb_pslverr
      }
  ))
  else $error("output unknown after reset");

  // verdict handshake
  a_vrd_hold :
  assert property (@(posedge clk) disable iff (!chk_rst_sync_n)
      vrd_valid && !vrd_ready |=> vrd_valid && $stable(
      {vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen}
  ))
  else $error("verdict withdrawn or changed before its transfer");

  // apb completer: one wait state, pready only in an access, error with zero data
  a_apb_no_ready_first :
  assert property (@(posedge clk) disable iff (!chk_rst_sync_n) apb_psel && !apb_penable |=> !apb_pready)
  else $error("apb_pready in the first access cycle");

  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!chk_rst_sync_n)
      apb_psel && apb_penable && !apb_pready |=> apb_pready)
  else $error("apb access not completed after one wait state");

  a_apb_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable)
  else $error("apb_pready outside an access phase");

  a_apb_err_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready)
  else $error("apb_pslverr without apb_pready");

  a_apb_err_zero_data :
  assert property (@(posedge clk) apb_pready && apb_pslverr |-> apb_prdata == 32'd0)
  else $error("apb_prdata not zero on an error response");

  // apb requester out of reset, with write data and strobes compared on writes only, because a
  // read leaves them undefined; the descriptor driver has no such rule and may withdraw or change
  // an offer until it is accepted
  a_apb_request_hold :
  assert property (@(posedge clk) disable iff (!chk_rst_sync_n)
      apb_psel && !apb_pready |=> apb_psel && apb_penable && $stable(
      {apb_pwrite, apb_paddr}
  ) && (!apb_pwrite || $stable(
      {apb_pwdata, apb_pstrb}
  )))
  else $error("apb requester changed a transfer before its completion");
endmodule
