// Latch-based clock gate with test enable.
module stn_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

  logic gate;

  assign gate = i_en | i_test_en;

`ifdef SYNTHESIS
  // The SG13G2 gate cell has no test pin, so the test enable is merged ahead of its latch
  sg13g2_lgcp_1 u_cell (
      .GATE(gate),
      .CLK (i_clk),
      .GCLK(o_clk)
  );
`else
  logic gate_latched;

  // Transparent while the clock is low
  always_latch begin
    if (!i_clk) begin
      gate_latched = gate;
    end
  end

  assign o_clk = i_clk & gate_latched;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // The gated clock rises only at a rising clock edge and is low when the low phase ends
  a_rise_with_clock :
  assert property (@(posedge o_clk) !i_clk);

  a_low_before_rise :
  assert property (@(posedge i_clk) !o_clk);

  a_rise_when_enabled :
  assert property (@(posedge o_clk) i_en || i_test_en);
`endif

endmodule
