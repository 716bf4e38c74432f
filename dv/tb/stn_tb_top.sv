// Top level of the Satun-TDEC testbench.
module stn_tb_top;
  import stn_pkg::*;
  import stn_tb_pkg::*;

  localparam realtime CLK_HALF = 7.8125ns;  // 64 MHz

  logic       clk;
  longint     max_cycles;
  stn_tb_env  env;
  stn_tb_perf_tests tests;

  stn_tb_axil_if axil (.i_clk(clk));
  stn_tb_axi_if axi (.i_clk(clk));

  assign axi.rst_n = axil.rst_n;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    axil.cycle <= axil.cycle + 1;
    if (axil.cycle == max_cycles) begin
      stn_tb_report::fail(-1, "watchdog", $sformatf("test done within %0d cycles", max_cycles),
                          "still running");
      stn_tb_report::finish();
    end
  end

  // BLOCK
  stn_top u_dut (
    .i_clk         (clk),
    .i_rst_n       (axil.rst_n),
    .i_test_mode   (1'b0),
    .i_axil_awvalid(axil.awvalid),
    .o_axil_awready(axil.awready),
    .i_axil_awaddr (axil.awaddr),
    .i_axil_awprot (axil.awprot),
    .i_axil_wvalid (axil.wvalid),
    .o_axil_wready (axil.wready),
    .i_axil_wdata  (axil.wdata),
    .i_axil_wstrb  (axil.wstrb),
    .o_axil_bvalid (axil.bvalid),
    .i_axil_bready (axil.bready),
    .o_axil_bresp  (axil.bresp),
    .i_axil_arvalid(axil.arvalid),
    .o_axil_arready(axil.arready),
    .i_axil_araddr (axil.araddr),
    .i_axil_arprot (axil.arprot),
    .o_axil_rvalid (axil.rvalid),
    .i_axil_rready (axil.rready),
    .o_axil_rdata  (axil.rdata),
    .o_axil_rresp  (axil.rresp),
    .o_axi_awvalid (axi.awvalid),
    .i_axi_awready (axi.awready),
    .o_axi_awid    (axi.awid),
    .o_axi_awaddr  (axi.awaddr),
    .o_axi_awlen   (axi.awlen),
    .o_axi_awsize  (axi.awsize),
    .o_axi_awburst (axi.awburst),
    .o_axi_awcache (axi.awcache),
    .o_axi_awprot  (axi.awprot),
    .o_axi_wvalid  (axi.wvalid),
    .i_axi_wready  (axi.wready),
    .o_axi_wdata   (axi.wdata),
    .o_axi_wstrb   (axi.wstrb),
    .o_axi_wlast   (axi.wlast),
    .i_axi_bvalid  (axi.bvalid),
    .o_axi_bready  (axi.bready),
    .i_axi_bid     (axi.bid),
    .i_axi_bresp   (axi.bresp),
    .o_axi_arvalid (axi.arvalid),
    .i_axi_arready (axi.arready),
    .o_axi_arid    (axi.arid),
    .o_axi_araddr  (axi.araddr),
    .o_axi_arlen   (axi.arlen),
    .o_axi_arsize  (axi.arsize),
    .o_axi_arburst (axi.arburst),
    .o_axi_arcache (axi.arcache),
    .o_axi_arprot  (axi.arprot),
    .i_axi_rvalid  (axi.rvalid),
    .o_axi_rready  (axi.rready),
    .i_axi_rid     (axi.rid),
    .i_axi_rdata   (axi.rdata),
    .i_axi_rresp   (axi.rresp),
    .i_axi_rlast   (axi.rlast),
    .o_irq         (axil.irq)
  );

  stn_tb_axi_checker u_checker (
    .axi (axi),
    .axil(axil)
  );

  // TEST
  initial begin
    string       test_name;
    string       latency_file;
    int unsigned seed;
    int          jobs;

    axil.rst_n = 1'b0;
    axil.cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 20;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("LATENCY_FILE=%s", latency_file)) latency_file = "";
    void'($value$plusargs("CASE_LIMIT=%d", stn_tb_report::print_limit));
    stn_tb_report::test_name = test_name;
    stn_tb_report::seed = seed;

    env = new(axil, axi, seed);
    tests = new(env, jobs, latency_file);
    env.start();
    repeat (10) @(posedge clk);
    axil.rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    tests.run(test_name);
    stn_tb_report::finish();
  end

endmodule
