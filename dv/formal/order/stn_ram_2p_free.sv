// Two-port RAM with the ports of the project's wrapper and unconstrained read data.
module stn_ram_2p #(
    parameter  int unsigned DEPTH    = 64,
    parameter  int unsigned WIDTH    = 8,
    parameter  bit          BIT_MASK = 1'b0,
    localparam int unsigned ADDR_W   = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    input  logic              i_rd,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] any_data;

  logic unused;
  assign unused  = ^{i_clk, i_wr, i_waddr, i_wdata, i_wmask, i_rd, i_raddr, BIT_MASK};
  assign o_rdata = any_data;

endmodule
