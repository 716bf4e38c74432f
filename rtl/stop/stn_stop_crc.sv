// Programmable CRC check over a bit stream, eight bits per cycle.
module stn_stop_crc
  import stn_pkg::*;
#(
    parameter int unsigned CHUNK_BITS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_start,
    input logic [CRC_LEN_W-1:0] i_len,
    input logic [  CRC_MAX-1:0] i_poly,

    input  logic                        i_chunk_valid,
    output logic                        o_chunk_ready,
    input  logic [      CHUNK_BITS-1:0] i_chunk_data,
    input  logic [$clog2(CHUNK_BITS):0] i_chunk_count,
    input  logic                        i_chunk_last,

    output logic o_done,
    output logic o_pass
);

  localparam int unsigned STEP_BITS = 8;
  localparam int unsigned COUNT_W = $clog2(CHUNK_BITS) + 1;

  // The register is kept aligned to bit 23, so the feedback tap never moves
  logic [CRC_MAX-1:0] crc_r;
  logic [CRC_MAX-1:0] crc_nxt;
  logic [CRC_MAX-1:0] poly_r;
  logic [CHUNK_BITS-1:0] data_r;
  logic [COUNT_W-1:0] remaining_r;
  logic last_r;
  logic holding_r;
  logic done_r;

  logic take;
  logic finishing;
  logic [COUNT_W-1:0] step_count;

  assign step_count = (remaining_r > COUNT_W'(STEP_BITS)) ? COUNT_W'(STEP_BITS) : remaining_r;
  assign finishing = holding_r && (remaining_r <= COUNT_W'(STEP_BITS));
  assign o_chunk_ready = !holding_r || (finishing && !last_r);
  assign take = i_chunk_valid && o_chunk_ready;

  // EIGHT SERIAL STEPS
  always_comb begin
    logic feedback;
    feedback = 1'b0;
    crc_nxt  = crc_r;
    for (int unsigned bit_index = 0; bit_index < STEP_BITS; bit_index++) begin
      if (COUNT_W'(bit_index) < step_count) begin
        feedback = data_r[bit_index] ^ crc_nxt[CRC_MAX-1];
        crc_nxt  = {crc_nxt[CRC_MAX-2:0], 1'b0} ^ (feedback ? poly_r : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r   <= 1'b0;
      done_r      <= 1'b0;
      remaining_r <= '0;
      last_r      <= 1'b0;
    end else begin
      done_r <= finishing && last_r;
      if (i_start) begin
        holding_r <= 1'b0;
      end else if (take) begin
        holding_r <= 1'b1;
      end else if (finishing) begin
        holding_r <= 1'b0;
      end

      if (take) begin
        remaining_r <= i_chunk_count;
        last_r      <= i_chunk_last;
      end else if (holding_r) begin
        remaining_r <= remaining_r - step_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      crc_r  <= '0;
      poly_r <= i_poly << (CRC_MAX - 32'(i_len));
    end else if (holding_r) begin
      crc_r <= crc_nxt;
    end

    if (take) begin
      data_r <= i_chunk_data;
    end else if (holding_r) begin
      data_r <= data_r >> STEP_BITS;
    end
  end

  assign o_done = done_r;
  assign o_pass = crc_r == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start || (i_len <= CRC_LEN_W'(CRC_MAX)));

  a_chunk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !take || (i_chunk_count != '0 && 32'(i_chunk_count) <= CHUNK_BITS));
`endif

endmodule
