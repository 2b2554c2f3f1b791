module brc_afd_lookup_store_bfm #(
    parameter int EW = 130,
    parameter int RW = 68
) (
    input  logic            clk,
    input  logic            lk_s3_valid,
    input  logic [    11:0] lk_s3_set,
    output logic [4*EW-1:0] st_s6_row,
    input  logic [     2:0] lk_s7_cls,
    output logic [  RW-1:0] st_s7_shared,
    input  logic            lk_s7_sh_we,
    input  logic [  RW-1:0] lk_s7_sh_rate,
    input  logic [     3:0] lk_s8_we,
    input  logic [    11:0] lk_s8_set,
    input  logic [4*EW-1:0] lk_s8_row
);

  logic [EW-1:0] mem[4096][4];
  logic [RW-1:0] shared[8];

  logic [11:0] set_s4, set_s5, set_s6;
  logic reads_s4, reads_s5, reads_s6;
  logic [4*EW-1:0] noise;

  function automatic logic [4*EW-1:0] draw();
    logic [4*EW-1:0] bits;
    for (int i = 0; i < 4 * EW; i++) bits[i] = 1'($urandom);
    return bits;
  endfunction

  // the testbench also loads the arrays directly
  always @(posedge clk) begin
    set_s4 <= lk_s3_set;
    set_s5 <= set_s4;
    set_s6 <= set_s5;
    reads_s4 <= lk_s3_valid;
    reads_s5 <= reads_s4;
    reads_s6 <= reads_s5;
    noise <= draw();
    for (int w = 0; w < 4; w++) if (lk_s8_we[w]) mem[lk_s8_set][w] <= lk_s8_row[w*EW+:EW];
    if (lk_s7_sh_we) shared[lk_s7_cls] <= lk_s7_sh_rate;
  end

  // ways as left by every op up to the one at S8, which is seen in the same
  // cycle. An op that reads no set gets noise, so a stray use shows up.
  always_comb begin
    for (int w = 0; w < 4; w++) begin
      if (lk_s8_we[w] && lk_s8_set == set_s6) st_s6_row[w*EW+:EW] = lk_s8_row[w*EW+:EW];
      else st_s6_row[w*EW+:EW] = mem[set_s6][w];
    end
    if (!reads_s6) st_s6_row = noise;
  end

  assign st_s7_shared = shared[lk_s7_cls];

endmodule
