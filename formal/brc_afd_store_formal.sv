module brc_afd_store_formal #(
    parameter int EPOCH_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic lk_s3_valid,
    input logic [11:0] lk_s3_set,
    input logic [2:0] lk_s7_cls,
    input logic lk_s7_sh_we,
    input logic [EPOCH_W+55:0] lk_s7_sh_rate,
    input logic [3:0] lk_s8_we,
    input logic [11:0] lk_s8_set,
    input logic [4*(118+EPOCH_W)-1:0] lk_s8_row
);

  `include "brc_afd_params.vh"

  localparam int NUM_RAMS = 2 * AFD_NUM_WAYS;

  logic [AFD_ROW_W-1:0] st_s6_row;
  logic [AFD_RATE_W-1:0] st_s7_shared;

  brc_afd_store #(
      .EPOCH_W(EPOCH_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .lk_s3_valid  (lk_s3_valid),
      .lk_s3_set    (lk_s3_set),
      .st_s6_row    (st_s6_row),
      .lk_s7_cls    (lk_s7_cls),
      .st_s7_shared (st_s7_shared),
      .lk_s7_sh_we  (lk_s7_sh_we),
      .lk_s7_sh_rate(lk_s7_sh_rate),
      .lk_s8_we     (lk_s8_we),
      .lk_s8_set    (lk_s8_set),
      .lk_s8_row    (lk_s8_row)
  );

  wire st_s4_valid = u_store.st_s4_valid;
  wire [AFD_NUM_WAYS-1:0] st_s4_loc = u_store.st_s4_loc;
  wire [AFD_NUM_WAYS-1:0] st_s8_copy = u_store.st_s8_copy;
  wire [NUM_RAMS-1:0] st_ram_rd = u_store.st_ram_rd;
  wire [NUM_RAMS-1:0] st_ram_wr = u_store.st_ram_wr;
  wire [AFD_NUM_WAYS-1:0] st_s5_loc = u_store.st_s5_loc;

  // reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the S4 read of each way bank and the S8 write of each changed way, as
  // copy selects
  logic [NUM_RAMS-1:0] exp_ram_rd;
  logic [NUM_RAMS-1:0] exp_ram_wr;

  always_comb begin
    for (int way = 0; way < AFD_NUM_WAYS; way++) begin
      exp_ram_rd[2*way]   = st_s4_valid & ~st_s4_loc[way];
      exp_ram_rd[2*way+1] = st_s4_valid & st_s4_loc[way];
      exp_ram_wr[2*way]   = lk_s8_we[way] & ~st_s8_copy[way];
      exp_ram_wr[2*way+1] = lk_s8_we[way] & st_s8_copy[way];
    end
  end

  // copies read in the cycle before S5
  logic s5_valid;
  logic [NUM_RAMS-1:0] s5_ram_rd;
  logic [AFD_NUM_WAYS-1:0] s5_from_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid  <= 1'b0;
      s5_ram_rd <= '0;
    end else begin
      s5_valid  <= st_s4_valid;
      s5_ram_rd <= st_ram_rd;
    end
  end

  always_comb begin
    for (int way = 0; way < AFD_NUM_WAYS; way++) begin
      s5_from_read[way] = s5_ram_rd[2*way+int'(st_s5_loc[way])];
    end
  end

  // exclusive ownership of every way-bank copy
  a_one_access :
  assert property (@(posedge clk) !rst_n || (st_ram_rd & st_ram_wr) == '0);

  a_read_copy :
  assert property (@(posedge clk) !rst_n || st_ram_rd == exp_ram_rd);

  a_write_copy :
  assert property (@(posedge clk) !rst_n || st_ram_wr == exp_ram_wr);

  a_write_other_copy :
  assert property (@(posedge clk) !rst_n || !st_s4_valid ||
                   ((st_s8_copy ^ st_s4_loc) | ~lk_s8_we) == '1);

  a_idle_copy_zero :
  assert property (@(posedge clk) !rst_n || st_s4_valid || (st_s8_copy & lk_s8_we) == '0);

  // S5 takes each way from the copy that S4 read
  a_select_read_copy :
  assert property (@(posedge clk) !rst_n || !s5_valid || s5_from_read == '1);

endmodule
