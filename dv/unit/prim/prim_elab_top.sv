// Wrapper sizes that cover macro tiling and flop arrays in the elaboration check.
module prim_elab_top (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_en,
    input  logic        i_test_en,
    input  logic        i_rd,
    input  logic        i_wr,
    input  logic [10:0] i_addr,
    input  logic [ 5:0] i_raddr,
    input  logic [79:0] i_wdata,
    input  logic [79:0] i_wmask,
    output logic [11:0] o_rdata_1536x12,
    output logic [ 9:0] o_rdata_768x10,
    output logic [79:0] o_rdata_64x80,
    output logic [79:0] o_rdata_64x80_masked,
    output logic [79:0] o_rdata_96x80,
    output logic [ 9:0] o_rdata_32x10,
    output logic        o_clk,
    output logic        o_push_ready,
    output logic        o_pop_valid,
    output logic [ 7:0] o_pop_data,
    output logic [ 4:0] o_count
);

  stn_ram_1p #(
      .DEPTH(1536),
      .WIDTH(12)
  ) u_ram_1536x12 (
      .i_clk  (i_clk),
      .i_rd   (i_rd),
      .i_wr   (i_wr),
      .i_addr (i_addr),
      .i_wdata(i_wdata[11:0]),
      .i_wmask(i_wmask[11:0]),
      .o_rdata(o_rdata_1536x12)
  );

  stn_ram_1p #(
      .DEPTH(768),
      .WIDTH(10)
  ) u_ram_768x10 (
      .i_clk  (i_clk),
      .i_rd   (i_rd),
      .i_wr   (i_wr),
      .i_addr (i_addr[9:0]),
      .i_wdata(i_wdata[9:0]),
      .i_wmask(i_wmask[9:0]),
      .o_rdata(o_rdata_768x10)
  );

  stn_ram_2p #(
      .DEPTH(64),
      .WIDTH(80)
  ) u_ram_64x80 (
      .i_clk  (i_clk),
      .i_wr   (i_wr),
      .i_waddr(i_addr[5:0]),
      .i_wdata(i_wdata),
      .i_wmask(i_wmask),
      .i_rd   (i_rd),
      .i_raddr(i_raddr[5:0]),
      .o_rdata(o_rdata_64x80)
  );

  stn_ram_2p #(
      .DEPTH   (64),
      .WIDTH   (80),
      .BIT_MASK(1'b1)
  ) u_ram_64x80_masked (
      .i_clk  (i_clk),
      .i_wr   (i_wr),
      .i_waddr(i_addr[5:0]),
      .i_wdata(i_wdata),
      .i_wmask(i_wmask),
      .i_rd   (i_rd),
      .i_raddr(i_raddr[5:0]),
      .o_rdata(o_rdata_64x80_masked)
  );

  stn_ram_1p #(
      .DEPTH(96),
      .WIDTH(80)
  ) u_ram_96x80 (
      .i_clk  (i_clk),
      .i_rd   (i_rd),
      .i_wr   (i_wr),
      .i_addr (i_addr[6:0]),
      .i_wdata(i_wdata),
      .i_wmask(i_wmask),
      .o_rdata(o_rdata_96x80)
  );

  stn_ram_2p #(
      .DEPTH(32),
      .WIDTH(10)
  ) u_ram_32x10 (
      .i_clk  (i_clk),
      .i_wr   (i_wr),
      .i_waddr(i_addr[4:0]),
      .i_wdata(i_wdata[9:0]),
      .i_wmask(i_wmask[9:0]),
      .i_rd   (i_rd),
      .i_raddr(i_raddr[4:0]),
      .o_rdata(o_rdata_32x10)
  );

  stn_clkgate u_clkgate (
      .i_clk    (i_clk),
      .i_en     (i_en),
      .i_test_en(i_test_en),
      .o_clk    (o_clk)
  );

  stn_fifo #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_wr),
      .o_push_ready(o_push_ready),
      .i_push_data (i_wdata[7:0]),
      .o_pop_valid (o_pop_valid),
      .i_pop_ready (i_rd),
      .o_pop_data  (o_pop_data),
      .o_count     (o_count)
  );

endmodule
