// Beat packer with the ports of stn_stop_packer that turns each chunk into one beat.
module stn_stop_packer
  import stn_pkg::*;
#(
    parameter int unsigned CHUNK_BITS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_chunk_valid,
    output logic                        o_chunk_ready,
    input  logic [      CHUNK_BITS-1:0] i_chunk_data,
    input  logic [$clog2(CHUNK_BITS):0] i_chunk_count,
    input  logic                        i_chunk_last,

    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic                  o_beat_last
);

  logic beat_valid_r;
  logic beat_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (i_chunk_valid && o_chunk_ready) begin
      beat_valid_r <= 1'b1;
    end else if (i_beat_ready) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid && o_chunk_ready) begin
      beat_last_r <= i_chunk_last;
    end
  end

  logic unused;
  assign unused = ^{i_chunk_data, i_chunk_count};

  assign o_chunk_ready = !beat_valid_r;
  assign o_beat_valid = beat_valid_r;
  assign o_beat_data = '0;
  assign o_beat_last = beat_last_r;

endmodule
