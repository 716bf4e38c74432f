// One SG13G2 two-port SRAM macro, picked by shape, port A writing and port B reading.
module stn_sram_2p_tile #(
    parameter int unsigned DEPTH,
    parameter int unsigned WIDTH
) (
    input  logic                     i_clk,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    // The 64-word macros have no mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        WIDTH-1:0] i_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_read,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
    RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_write),
        .A_WEN      (i_write),
        .A_REN      (1'b0),
        .A_ADDR     (i_waddr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT     (),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (i_clk),
        .B_MEN      (i_read),
        .B_WEN      (1'b0),
        .B_REN      (i_read),
        .B_ADDR     (i_raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (o_rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : g_64x22
    RM_IHPSG13_2P_64x22_c2 u_macro (
        .A_CLK (i_clk),
        .A_MEN (i_write),
        .A_WEN (i_write),
        .A_REN (1'b0),
        .A_ADDR(i_waddr),
        .A_DIN (i_wdata),
        .A_DLY (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT(),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .B_CLK (i_clk),
        .B_MEN (i_read),
        .B_WEN (1'b0),
        .B_REN (i_read),
        .B_ADDR(i_raddr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 32) begin : g_64x32
    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (i_clk),
        .A_MEN (i_write),
        .A_WEN (i_write),
        .A_REN (1'b0),
        .A_ADDR(i_waddr),
        .A_DIN (i_wdata),
        .A_DLY (1'b1),
        // verilator lint_off PINCONNECTEMPTY
        .A_DOUT(),         // port A only writes
        // verilator lint_on PINCONNECTEMPTY
        .B_CLK (i_clk),
        .B_MEN (i_read),
        .B_WEN (1'b0),
        .B_REN (i_read),
        .B_ADDR(i_raddr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(o_rdata)
    );
  end else begin : g_unknown
    $error("stn_sram_2p_tile: no SG13G2 macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
