module brc_afd_counters_chk #(
    parameter int EPOCH_W = 12
) (
    input logic        clk,
    input logic        rst_n,
    input logic        dec_cnt_valid,
    input logic        dec_cnt_admit,
    input logic [ 2:0] dec_cnt_cls,
    input logic [13:0] dec_cnt_len,
    input logic        cfg_snap_req,
    input logic [ 2:0] cfg_snap_cls,
    input logic [39:0] cnt_snap_adm_pkt,
    input logic [47:0] cnt_snap_adm_byte,
    input logic [39:0] cnt_snap_drp_pkt,
    input logic [47:0] cnt_snap_drp_byte,
    input logic [39:0] cnt_adm_pkt      [8],
    input logic [47:0] cnt_adm_byte     [8],
    input logic [39:0] cnt_drp_pkt      [8],
    input logic [47:0] cnt_drp_byte     [8]
);

  // copies of the previous cycle, kept in flops because Verilator 5.052 mixes up
  // $past values between generate iterations
  logic [39:0] adm_pkt_prev   [8];
  logic [47:0] adm_byte_prev  [8];
  logic [39:0] drp_pkt_prev   [8];
  logic [47:0] drp_byte_prev  [8];
  logic        upd_valid_prev;
  logic        upd_admit_prev;
  logic [ 2:0] upd_cls_prev;
  logic [13:0] upd_len_prev;
  logic        snap_prev;
  logic [ 2:0] snap_cls_prev;
  logic        started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      upd_valid_prev <= 1'b0;
      snap_prev <= 1'b0;
    end else begin
      started <= 1'b1;
      upd_valid_prev <= dec_cnt_valid;
      snap_prev <= cfg_snap_req;
    end
  end

  always_ff @(posedge clk) begin
    adm_pkt_prev   <= cnt_adm_pkt;
    adm_byte_prev  <= cnt_adm_byte;
    drp_pkt_prev   <= cnt_drp_pkt;
    drp_byte_prev  <= cnt_drp_byte;
    upd_admit_prev <= dec_cnt_admit;
    upd_cls_prev   <= dec_cnt_cls;
    upd_len_prev   <= dec_cnt_len;
    snap_cls_prev  <= cfg_snap_cls;
  end

  for (genvar cls = 0; cls < 8; cls++) begin : g_cls
    wire adm = upd_valid_prev && upd_admit_prev && upd_cls_prev == cls;
    wire drp = upd_valid_prev && !upd_admit_prev && upd_cls_prev == cls;

    a_adm_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> cnt_adm_pkt[cls] >= adm_pkt_prev[cls] && cnt_adm_byte[cls] >= adm_byte_prev[cls])
    else $error("class %0d admitted counters decreased", cls);

    a_drp_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> cnt_drp_pkt[cls] >= drp_pkt_prev[cls] && cnt_drp_byte[cls] >= drp_byte_prev[cls])
    else $error("class %0d dropped counters decreased", cls);

    a_adm_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> cnt_adm_pkt[cls] == adm_pkt_prev[cls] + 40'(adm) &&
        cnt_adm_byte[cls] == adm_byte_prev[cls] + (adm ? 48'(upd_len_prev) : 48'd0))
    else $error("class %0d admitted counters stepped wrongly", cls);

    a_drp_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> cnt_drp_pkt[cls] == drp_pkt_prev[cls] + 40'(drp) &&
        cnt_drp_byte[cls] == drp_byte_prev[cls] + (drp ? 48'(upd_len_prev) : 48'd0))
    else $error("class %0d dropped counters stepped wrongly", cls);
  end

  a_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && snap_prev |-> cnt_snap_adm_pkt == adm_pkt_prev[snap_cls_prev] &&
      cnt_snap_adm_byte == adm_byte_prev[snap_cls_prev] &&
      cnt_snap_drp_pkt == drp_pkt_prev[snap_cls_prev] &&
      cnt_snap_drp_byte == drp_byte_prev[snap_cls_prev])
  else $error("snapshot differs from the counters of its request cycle");

  c_snap_with_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_snap_req && dec_cnt_valid && dec_cnt_cls == cfg_snap_cls);

endmodule
