// Single-port RAM with the ports of the project's wrapper and unconstrained read data.
module stn_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // Contents are not kept, so every read returns any value. The proofs that
  // use this model depend on no stored value.
  (* anyseq *) logic [WIDTH-1:0] any_data;

  logic unused;
  assign unused  = ^{i_addr, i_wdata, i_wmask};
  assign o_rdata = any_data;

  // SINGLE-PORT RULE
  always_ff @(posedge i_clk) begin
    assert (!(i_rd && i_wr));
  end

endmodule
