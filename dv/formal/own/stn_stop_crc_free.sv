// CRC unit with the ports of stn_stop_crc that takes chunks at any pace and gives any verdict.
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

  // Done one cycle after the last chunk is taken
  (* anyseq *)logic ready_choice;
  (* anyseq *)logic pass_choice;

  logic active_r;
  logic done_r;
  logic last_taken;

  assign last_taken = active_r && i_chunk_valid && o_chunk_ready && i_chunk_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      done_r <= last_taken;
      if (i_start) begin
        active_r <= 1'b1;
      end else if (last_taken) begin
        active_r <= 1'b0;
      end
    end
  end

  logic unused;
  assign unused = ^{i_len, i_poly, i_chunk_data, i_chunk_count};

  assign o_chunk_ready = ready_choice;
  assign o_done = done_r;
  assign o_pass = pass_choice;

endmodule
