`ifndef AFD_TB_EPOCH_W
`define AFD_TB_EPOCH_W 12
`endif

module brc_afd_tb;
  import brc_afd_tb_pkg::*;

  localparam int EPOCH_W = `AFD_TB_EPOCH_W;

  logic         clk;
  logic         rst_n;
  logic         desc_valid;
  logic         desc_ready;
  logic [ 63:0] desc_sig;
  logic [  2:0] desc_class;
  logic [ 13:0] desc_len;
  logic         vrd_valid;
  logic         vrd_ready;
  logic         vrd_admit;
  logic         vrd_shared;
  logic [ 13:0] vrd_flow;
  logic [  2:0] vrd_class;
  logic [  7:0] vrd_gen;
  logic [191:0] q_depth;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;

  // the reset falls before the first rising edge, so that the block is in reset from the first cycle
  initial begin
    clk = 1'b1;
    rst_n = 1'b1;
    desc_valid = 1'b0;
    desc_sig = '0;
    desc_class = '0;
    desc_len = '0;
    vrd_ready = 1'b0;
    q_depth = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    #1 rst_n = 1'b0;
  end

  // random initial state can leave the reset synchronizer low already, with no edge to reset the
  // flops behind it, so they reset at the first clock edge; checking starts after that edge
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  always #1 clk = ~clk;

  brc_afd_top #(
      .EPOCH_W(EPOCH_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc_sig(desc_sig),
      .desc_class(desc_class),
      .desc_len(desc_len),
      .vrd_valid(vrd_valid),
      .vrd_ready(vrd_ready),
      .vrd_admit(vrd_admit),
      .vrd_shared(vrd_shared),
      .vrd_flow(vrd_flow),
      .vrd_class(vrd_class),
      .vrd_gen(vrd_gen),
      .q_depth(q_depth),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  brc_afd_env env;

  // the reset is driven from the clocked monitor on purpose, to place its release exactly
  /* verilator lint_off SYNCASYNCNET */
  // the monitor sees the values of the cycle that ends at this edge, and the drivers change
  // the inputs for the next cycle with nonblocking assignments
  always @(posedge clk) begin
    if (env != null) begin
      afd_ports_t p;
      p.rst_n = rst_n;
      p.desc_valid = desc_valid;
      p.desc_ready = desc_ready;
      p.desc_sig = desc_sig;
      p.desc_class = desc_class;
      p.desc_len = desc_len;
      p.vrd_valid = vrd_valid;
      p.vrd_ready = vrd_ready;
      p.vrd_admit = vrd_admit;
      p.vrd_shared = vrd_shared;
      p.vrd_flow = vrd_flow;
      p.vrd_class = vrd_class;
      p.vrd_gen = vrd_gen;
      p.q_depth = q_depth;
      p.apb_psel = apb_psel;
      p.apb_penable = apb_penable;
      p.apb_pwrite = apb_pwrite;
      p.apb_paddr = apb_paddr;
      p.apb_pwdata = apb_pwdata;
      p.apb_pstrb = apb_pstrb;
      p.apb_pprot = apb_pprot;
      p.apb_prdata = apb_prdata;
      p.apb_pready = apb_pready;
      p.apb_pslverr = apb_pslverr;
      env.tick(p);

      rst_n <= env.drv.rst_n;
      desc_valid <= env.drv.desc_valid;
      desc_sig <= env.drv.desc_sig;
      desc_class <= env.drv.desc_class;
      desc_len <= env.drv.desc_len;
      vrd_ready <= env.drv.vrd_ready;
      q_depth <= env.drv.q_depth;
      apb_psel <= env.drv.apb_psel;
      apb_penable <= env.drv.apb_penable;
      apb_pwrite <= env.drv.apb_pwrite;
      apb_paddr <= env.drv.apb_paddr;
      apb_pwdata <= env.drv.apb_pwdata;
      apb_pstrb <= env.drv.apb_pstrb;
      apb_pprot <= env.drv.apb_pprot;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    string           name;
    longint unsigned seed;
    brc_afd_test     test;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env  = new(EPOCH_W, seed);

    test = brc_afd_tests_pkg::create_test(name);
`ifdef AFD_TB_TRAFFIC
    if (test == null) test = brc_afd_traffic_pkg::create_test(name);
`endif
`ifdef AFD_TB_REVIEW
    if (test == null) test = brc_afd_review_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_COV
    if (test == null) test = brc_afd_cov_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_SWEEP
    if (test == null) test = brc_afd_sweep_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_COMMIT
    if (test == null) test = brc_afd_commit_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_LFSR
    if (test == null) test = brc_afd_lfsr_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_TABLE
    if (test == null) test = brc_afd_table_tests_pkg::create_test(name);
`endif
`ifdef AFD_TB_RECONFIG
    if (test == null) test = brc_afd_reconfig_tests_pkg::create_test(name);
`endif
    if (test == null) test = brc_afd_gate_case_pkg::create_test(name);
    if (test == null) begin
      $display("TEST %s FAILED: no such test", name);
      $fatal(1, "unknown test");
    end
    test.run(env, seed);
  end
endmodule
