`include "brc_afd_widths.vh"

// tracked sets A and B share location row 0x5a, and C has the slot of A in row 0xa5
`define BRC_FWD_SET_A 12'h5a3
`define BRC_FWD_SET_B 12'h5ac
`define BRC_FWD_SET_C 12'ha53

module brc_afd_fwd_peek #(
    parameter int WIDTH = 4
) (
    input logic [WIDTH-1:0] word_a,
    input logic [WIDTH-1:0] word_b,
    input logic [WIDTH-1:0] word_c
);
endmodule

// Yosys cannot read a memory through a hierarchical name, so the tracked
// words are brought out by a module bound into each behavioural array.
bind brc_ram_1rw brc_afd_fwd_peek #(
    .WIDTH(WIDTH)
) u_fwd_peek (
    .word_a(mem[`BRC_FWD_SET_A]),
    .word_b(mem[`BRC_FWD_SET_B]),
    .word_c(mem[`BRC_FWD_SET_C])
);

bind brc_regfile_1r1w brc_afd_fwd_peek #(
    .WIDTH(WIDTH)
) u_fwd_peek (
    .word_a(mem[`BRC_FWD_SET_A>>4]),
    .word_b(mem[`BRC_FWD_SET_B>>4]),
    .word_c(mem[`BRC_FWD_SET_C>>4])
);

module brc_afd_fwd_formal #(
    parameter int EPOCH_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [`AFD_OP_W-1:0] sch_op_s1,
    input logic [`AFD_SIG_W-1:0] cfg_hash_key,
    input logic [`AFD_AGE_W-1:0] cfg_age_limit
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"

  localparam int NUM_TRACKED = 3;
  localparam int NUM_COPIES = 2;
  localparam int SLOT_W = 4;
  localparam int LOC_W = AFD_NUM_WAYS << SLOT_W;
  localparam int EW = AFD_ENTRY_W;
  localparam logic [AFD_SET_W-1:0] TRACKED[NUM_TRACKED] = '{
      `BRC_FWD_SET_A,
      `BRC_FWD_SET_B,
      `BRC_FWD_SET_C
  };

  function automatic logic reads_set(input logic [AFD_OPK_W-1:0] kind);
    reads_set = kind inside {[AFD_OPK_DESC : AFD_OPK_READ], AFD_OPK_FLUSH_SET, AFD_OPK_SCRUB_SET};
  endfunction

  function automatic logic names_set(input logic [AFD_OPK_W-1:0] kind);
    names_set = reads_set(kind) || kind == AFD_OPK_INIT_SET;
  endfunction

  logic lk_s3_valid;
  logic lk_s3_init;
  logic [AFD_SET_W-1:0] lk_s3_set;
  logic [AFD_ROW_W-1:0] st_s6_row;
  logic [AFD_NUM_WAYS-1:0] lk_s8_we;
  logic [AFD_SET_W-1:0] lk_s8_set;
  logic [AFD_ROW_W-1:0] lk_s8_row;
  logic [AFD_RS_W-1:0] lk_res_s8;
  logic lk_s8_prof_bank;
  logic [AFD_PROF_W-1:0] lk_s8_prof;
  logic lk_cres_valid;
  logic lk_cres_fail;
  logic lk_cres_hit;
  logic lk_cres_live;
  logic [AFD_FLOW_W-1:0] lk_cres_flow;
  logic [AFD_ENTRY_W-1:0] lk_cres_entry;

  brc_afd_lookup #(
      .EPOCH_W(EPOCH_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .sch_op_s1      (sch_op_s1),
      .cfg_hash_key   (cfg_hash_key),
      .cfg_age_limit  (cfg_age_limit),
      .lk_s3_valid    (lk_s3_valid),
      .lk_s3_init     (lk_s3_init),
      .lk_s3_set      (lk_s3_set),
      .st_s6_row      (st_s6_row),
      .lk_s8_we       (lk_s8_we),
      .lk_s8_set      (lk_s8_set),
      .lk_s8_row      (lk_s8_row),
      .lk_res_s8      (lk_res_s8),
      .lk_s8_prof_bank(lk_s8_prof_bank),
      .lk_s8_prof     (lk_s8_prof),
      .lk_cres_valid  (lk_cres_valid),
      .lk_cres_fail   (lk_cres_fail),
      .lk_cres_hit    (lk_cres_hit),
      .lk_cres_live   (lk_cres_live),
      .lk_cres_flow   (lk_cres_flow),
      .lk_cres_entry  (lk_cres_entry)
  );

  brc_afd_store #(
      .EPOCH_W(EPOCH_W)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_s3_valid(lk_s3_valid),
      .lk_s3_init (lk_s3_init),
      .lk_s3_set  (lk_s3_set),
      .st_s6_row  (st_s6_row),
      .lk_s8_we   (lk_s8_we),
      .lk_s8_set  (lk_s8_set),
      .lk_s8_row  (lk_s8_row)
  );

  // stage registers of both units, S3 to S8
  logic [7:3][AFD_OPK_W-1:0] kind;
  logic [7:4] reads;
  logic [8:4][AFD_SET_W-1:0] set;
  logic [7:4][AFD_SET_W-1:0] store_set;
  logic [8:4][LOC_W-1:0] carried_row;

  assign kind[3] = u_lookup.lk_kind_s3;
  assign kind[4] = u_lookup.lk_kind_s4;
  assign kind[5] = u_lookup.lk_kind_s5;
  assign kind[6] = u_lookup.lk_kind_s6;
  assign kind[7] = u_lookup.lk_kind_s7;
  assign reads[4] = u_lookup.lk_reads_s4;
  assign reads[5] = u_lookup.lk_reads_s5;
  assign reads[6] = u_lookup.lk_reads_s6;
  assign reads[7] = u_lookup.lk_reads_s7;
  assign set[4] = u_lookup.lk_set_s4;
  assign set[5] = u_lookup.lk_set_s5;
  assign set[6] = u_lookup.lk_set_s6;
  assign set[7] = u_lookup.lk_set_s7;
  assign set[8] = lk_s8_set;
  assign store_set[4] = u_store.st_s4_set;
  assign store_set[5] = u_store.st_s5_set;
  assign store_set[6] = u_store.st_s6_set;
  assign store_set[7] = u_store.st_s7_set;
  assign carried_row[4] = u_store.st_s4_loc_row;
  assign carried_row[5] = u_store.st_s5_loc_row;
  assign carried_row[6] = u_store.st_s6_loc_row;
  assign carried_row[7] = u_store.st_s7_loc_row;
  assign carried_row[8] = u_store.st_s8_loc_row;

  wire [AFD_ROW_W-1:0] s7_view = u_lookup.lk_view_s7;

  // reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // legal kinds, and only tracked sets reach the table
  always_comb begin
    assume (sch_op_s1[AFD_OP_KIND+:AFD_OPK_W] <= AFD_OPK_SCRUB_SHARED);
  end

  logic [NUM_TRACKED-1:0] s3_tracked;
  logic [8:4][NUM_TRACKED-1:0] tracked;

  always_comb begin
    for (int index = 0; index < NUM_TRACKED; index++) begin
      s3_tracked[index] = lk_s3_set == TRACKED[index];
      for (int stage = 4; stage <= 8; stage++) begin
        tracked[stage][index] = set[stage] == TRACKED[index];
      end
    end
  end

  always_comb begin
    if (lk_s3_valid || lk_s3_init) assume (s3_tracked != '0);
  end

  // shadow table, written by every S8 write and cleared by reset because the
  // table is unknown then
  logic [NUM_TRACKED-1:0][AFD_NUM_WAYS-1:0][EW-1:0] shadow;
  logic [NUM_TRACKED-1:0][AFD_NUM_WAYS-1:0] known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else begin
      for (int index = 0; index < NUM_TRACKED; index++) begin
        known[index] <= known[index] | (lk_s8_we & {AFD_NUM_WAYS{tracked[8][index]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_TRACKED; index++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        if (lk_s8_we[way] && tracked[8][index]) shadow[index][way] <= lk_s8_row[way*EW+:EW];
      end
    end
  end

  // S7 uses the last write of each way, the S8 write of this cycle included
  logic [AFD_NUM_WAYS-1:0] s7_bad;

  always_comb begin
    s7_bad = '0;
    for (int index = 0; index < NUM_TRACKED; index++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        if (reads[7] && tracked[7][index]) begin
          if (lk_s8_we[way] && tracked[8][index]) begin
            s7_bad[way] |= s7_view[way*EW+:EW] != lk_s8_row[way*EW+:EW];
          end else if (known[index][way]) begin
            s7_bad[way] |= s7_view[way*EW+:EW] != shadow[index][way];
          end
        end
      end
    end
  end

  a_s7_row :
  assert property (@(posedge clk) !rst_n || s7_bad == '0);

  // the store row at S6 holds every write but the one at S8
  logic [AFD_NUM_WAYS-1:0] s6_bad;

  always_comb begin
    s6_bad = '0;
    for (int index = 0; index < NUM_TRACKED; index++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        if (reads[6] && tracked[6][index] && known[index][way]) begin
          s6_bad[way] |= st_s6_row[way*EW+:EW] != shadow[index][way];
        end
      end
    end
  end

  a_s6_row :
  assert property (@(posedge clk) !rst_n || s6_bad == '0);

  // the location bit of each written way names the copy that holds it
  logic [NUM_TRACKED-1:0][LOC_W-1:0] loc_row;
  logic [NUM_TRACKED-1:0][AFD_NUM_WAYS-1:0][NUM_COPIES-1:0][EW-1:0] bank_word;

  assign loc_row[0] = u_store.u_loc.u_fwd_peek.word_a;
  assign loc_row[1] = u_store.u_loc.u_fwd_peek.word_b;
  assign loc_row[2] = u_store.u_loc.u_fwd_peek.word_c;

  for (genvar way = 0; way < AFD_NUM_WAYS; way++) begin : g_way
    for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
      assign bank_word[0][way][copy] = u_store.g_bank[way].u_bank.g_copy[copy].u_ram.u_fwd_peek.word_a;
      assign bank_word[1][way][copy] = u_store.g_bank[way].u_bank.g_copy[copy].u_ram.u_fwd_peek.word_b;
      assign bank_word[2][way][copy] = u_store.g_bank[way].u_bank.g_copy[copy].u_ram.u_fwd_peek.word_c;
    end
  end

  logic [NUM_TRACKED-1:0][AFD_NUM_WAYS-1:0] loc_bad;

  always_comb begin
    for (int index = 0; index < NUM_TRACKED; index++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        loc_bad[index][way] = known[index][way] && bank_word[index][way][loc_row[index][
            TRACKED[index][SLOT_W-1:0]*AFD_NUM_WAYS+way]] != shadow[index][way];
      end
    end
  end

  a_location :
  assert property (@(posedge clk) !rst_n || loc_bad == '0);

  // every op that read a location row carries the row as the table holds it
  logic [8:4] carrying;
  logic [8:4] carry_bad;

  always_comb begin
    for (int stage = 4; stage <= 7; stage++) begin
      carrying[stage] = names_set(kind[stage]);
    end
    carrying[8] = lk_s8_we != '0;
    for (int stage = 4; stage <= 8; stage++) begin
      carry_bad[stage] = carrying[stage] && tracked[stage] == '0;
      for (int index = 0; index < NUM_TRACKED; index++) begin
        if (carrying[stage] && tracked[stage][index] && carried_row[stage] != loc_row[index]) begin
          carry_bad[stage] = 1'b1;
        end
      end
    end
  end

  a_carried_row :
  assert property (@(posedge clk) !rst_n || carry_bad == '0);

  // the store carries the set of every op that the lookup carries
  logic [7:4] set_bad;

  always_comb begin
    for (int stage = 4; stage <= 7; stage++) begin
      set_bad[stage] = carrying[stage] && store_set[stage] != set[stage];
    end
  end

  a_set_agree :
  assert property (@(posedge clk) !rst_n || set_bad == '0);

  // stage flags agree with the kinds they are decoded from
  logic [7:3] flag_bad;

  always_comb begin
    flag_bad[3] = lk_s3_valid != reads_set(kind[3]) || lk_s3_init != (kind[3] == AFD_OPK_INIT_SET);
    for (int stage = 4; stage <= 7; stage++) begin
      flag_bad[stage] = reads[stage] != reads_set(kind[stage]);
    end
    flag_bad[4] |= u_store.st_s4_read != reads[4];
  end

  a_stage_flags :
  assert property (@(posedge clk) !rst_n || flag_bad == '0);

  // every forwarding path and both kinds of collision are reached
  c_s7_loop :
  cover property (@(posedge clk) rst_n && reads[7] && u_lookup.lk_ahead_set_s7 && lk_s8_we != '0);

  c_s8_merge :
  cover property (@(posedge clk) rst_n && reads[6] && u_lookup.lk_near_s6 && lk_s8_we != '0);

  c_history_s9 :
  cover property (@(posedge clk) rst_n && reads[6] && u_store.st_s6_sel_s9 != '0);

  c_history_s10 :
  cover property (@(posedge clk) rst_n && reads[6] && u_store.st_s6_sel_s10 != '0);

  c_memory :
  cover property (@(posedge clk) rst_n && reads[6] && tracked[6][0] && known[0] != '0
      && u_store.st_s6_sel_s9 == '0 && u_store.st_s6_sel_s10 == '0);

  c_row_collision :
  cover property (@(posedge clk) rst_n && carrying[4] && u_store.st_s4_collide
      && set[4] != u_store.st_s9_set);

  c_row_carried :
  cover property (@(posedge clk) rst_n && carrying[6] && carrying[8] && set[6] != set[8]
      && set[6][AFD_SET_W-1:SLOT_W] == set[8][AFD_SET_W-1:SLOT_W]);

endmodule
