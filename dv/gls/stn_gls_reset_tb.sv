// Netlist of stn_top started from unknown state, checked for known control outputs after reset.
`timescale 1ns / 1ps
module stn_gls_reset_tb;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROLS = 11;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  logic o_axil_awready;
  logic o_axil_wready;
  logic o_axil_bvalid;
  logic o_axil_arready;
  logic o_axil_rvalid;
  logic o_axi_awvalid;
  logic o_axi_wvalid;
  logic o_axi_bready;
  logic o_axi_arvalid;
  logic o_axi_rready;
  logic o_irq;

  // Every input but the reset is held idle, so nothing leaves reset with a request pending
  stn_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_mode   (1'b0),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_awprot ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (1'b0),
      .o_axil_bresp  (),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr ('0),
      .i_axil_arprot ('0),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (1'b0),
      .o_axil_rdata  (),
      .o_axil_rresp  (),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awid    (),
      .o_axi_awaddr  (),
      .o_axi_awlen   (),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (),
      .o_axi_wstrb   (),
      .o_axi_wlast   (),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (),
      .o_axi_araddr  (),
      .o_axi_arlen   (),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .o_irq         (o_irq)
  );

  // CONTROL OUTPUTS
  wire [CONTROLS-1:0] controls = {
    o_axil_awready,
    o_axil_wready,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rvalid,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_axi_arvalid,
    o_axi_rready,
    o_irq
  };

  // Generated from the netlist, every sg13g2_lgcp_1 enable
  `include "gls_gate_enables.vh"

  task automatic check(string when);
    if (^controls === 1'bx) begin
      $display("FAIL %s, cycle %0d: AXI valid/ready and o_irq %b", when, cycle, controls);
      errors++;
    end
    if (^gate_enables === 1'bx) begin
      for (int i = 0; i < GATES; i++) begin
        if (gate_enables[i] !== 1'b0 && gate_enables[i] !== 1'b1) begin
          $display("FAIL %s, cycle %0d: clock-gate enable %0d is %b", when, cycle, i,
                   gate_enables[i]);
        end
      end
      errors++;
    end
  endtask

  always #7.8125 clk = ~clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;

    // During reset no AXI4-Lite ready and no AXI4 valid or ready may be high
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    if (controls !== '0) begin
      $display("FAIL at the end of reset: AXI valid/ready and o_irq %b, expected all 0", controls);
      errors++;
    end
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES && errors < 10; cycle++) begin
      @(negedge clk);
      check("after reset");
    end
    $display(
        "%0d controls and %0d clock-gate enables checked for %0d cycles after %0d cycles of reset",
        CONTROLS, GATES, CHECK_CYCLES, RESET_CYCLES);
    $display("GLS RESET: %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
