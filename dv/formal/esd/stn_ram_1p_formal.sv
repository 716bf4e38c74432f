// Behavioural single-port RAM with the ports of the project's wrapper, reduced for the formal harness.
module stn_ram_1p #(
    parameter  int unsigned DEPTH  = 2,
    parameter  int unsigned WIDTH  = 1,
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

  // Only the words of one segment for each decoder are stored, at 0 and at
  // half the depth. Every other address shares one word, so a stray access
  // reads back anything. All words start unconstrained, like a macro after
  // power-up.
  localparam int unsigned SLOTS = `ESD_FORMAL_WORDS;
  localparam int unsigned HALF = DEPTH / 2;

  logic [WIDTH-1:0] memory_r[2 * SLOTS + 1];
  int unsigned      slot;
  logic             in_segment;

  always_comb begin
    in_segment = 1'b1;
    if (int'(i_addr) < SLOTS) begin
      slot = int'(i_addr);
    end else if (int'(i_addr) >= HALF && int'(i_addr) < HALF + SLOTS) begin
      slot = SLOTS + int'(i_addr) - HALF;
    end else begin
      slot = 2 * SLOTS;
      in_segment = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr) begin
      memory_r[slot] <= (memory_r[slot] & ~i_wmask) | (i_wdata & i_wmask);
    end
    if (i_rd) begin
      o_rdata <= memory_r[slot];
    end
  end

  // SINGLE-PORT RULES
  // Every access also stays within the words of the segment
  always_comb begin
    assert (!(i_rd && i_wr));
    assert (!(i_rd || i_wr) || in_segment);
  end

endmodule
