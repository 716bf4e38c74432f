// Two-port RAM, one write and one read port, optional bit write mask, one-cycle read latency.
module stn_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit BIT_MASK = 1'b0  // 0: every write is a whole word
) (
    input  logic                     i_clk,
    input  logic                     i_wr,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask,
    input  logic                     i_rd,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  import stn_prim_pkg::*;

  // Macros under synthesis only, simulation keeps the behavioural array
`ifdef SYNTHESIS
  localparam bit MAP_TO_MACROS = 1'b1;
`else
  localparam bit MAP_TO_MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MAP_TO_MACROS && (DEPTH * WIDTH > FLOP_RAM_MAX_BITS);

  if (USE_MACRO) begin : g_macro

    // MACRO TILING
    localparam sram_shape_t SHAPE = sram_2p_shape(DEPTH, WIDTH, BIT_MASK);
    localparam int unsigned ROWS = tile_count(DEPTH, SHAPE.depth);
    localparam int unsigned COLUMNS = tile_count(WIDTH, SHAPE.width);
    localparam int unsigned TILE_ADDR_WIDTH = $clog2(SHAPE.depth);
    localparam int unsigned ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * SHAPE.width;

    logic [TILE_ADDR_WIDTH+ROW_WIDTH-1:0] waddr_full;
    logic [TILE_ADDR_WIDTH+ROW_WIDTH-1:0] raddr_full;
    logic [TILE_ADDR_WIDTH-1:0] tile_waddr;
    logic [TILE_ADDR_WIDTH-1:0] tile_raddr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [PADDED_WIDTH-1:0] wmask_padded;
    logic [PADDED_WIDTH-1:0] rdata_row[ROWS];

    // Macro depths are powers of two, so the row is the upper address bits
    assign waddr_full = (TILE_ADDR_WIDTH + ROW_WIDTH)'(i_waddr);
    assign raddr_full = (TILE_ADDR_WIDTH + ROW_WIDTH)'(i_raddr);
    assign tile_waddr = waddr_full[TILE_ADDR_WIDTH-1:0];
    assign tile_raddr = raddr_full[TILE_ADDR_WIDTH-1:0];
    assign write_row = waddr_full[TILE_ADDR_WIDTH+:ROW_WIDTH];
    assign read_row = raddr_full[TILE_ADDR_WIDTH+:ROW_WIDTH];
    assign wdata_padded = PADDED_WIDTH'(i_wdata);
    assign wmask_padded = PADDED_WIDTH'(i_wmask);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read;
      logic write;

      assign read  = i_rd && (read_row == ROW_WIDTH'(r));
      assign write = i_wr && (write_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        stn_sram_2p_tile #(
            .DEPTH(SHAPE.depth),
            .WIDTH(SHAPE.width)
        ) u_tile (
            .i_clk  (i_clk),
            .i_write(write),
            .i_waddr(tile_waddr),
            .i_wdata(wdata_padded[c*SHAPE.width+:SHAPE.width]),
            .i_wmask(wmask_padded[c*SHAPE.width+:SHAPE.width]),
            .i_read (read),
            .i_raddr(tile_raddr),
            .o_rdata(rdata_row[r][c*SHAPE.width+:SHAPE.width])
        );
      end
    end

    // Read row select, held between reads like the macro outputs
    always_ff @(posedge i_clk) begin
      if (i_rd) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = rdata_row[read_row_r][WIDTH-1:0];

  end else begin : g_array

    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (i_wmask[b]) begin
            memory[i_waddr][b] <= i_wdata[b];
          end
        end
      end
      if (i_rd) begin
        rdata_r <= memory[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) !i_wr || (32'(i_waddr) < DEPTH));

  a_raddr_range :
  assert property (@(posedge i_clk) !i_rd || (32'(i_raddr) < DEPTH));

  // The SG13G2 two-port macros have no collision logic between their ports
  a_no_collision :
  assert property (@(posedge i_clk) !(i_wr && i_rd && (i_waddr == i_raddr)));

  // Without BIT_MASK the wrapper may map to macros that ignore the mask
  a_whole_word :
  assert property (@(posedge i_clk) !i_wr || BIT_MASK || (i_wmask == '1));
`endif

endmodule
