// Packs chunks of decoded bits into 64-bit little-endian beats.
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

  localparam int unsigned ACC_BITS = AXI_DATA_W + CHUNK_BITS;
  localparam int unsigned ACC_COUNT_W = $clog2(ACC_BITS + 1);

  logic [ACC_BITS-1:0] acc_r;
  logic [ACC_BITS-1:0] acc_nxt;
  logic [ACC_COUNT_W-1:0] count_r;
  logic [ACC_COUNT_W-1:0] count_nxt;
  logic ended_r;  // the last chunk is in the accumulator
  logic ended_nxt;

  logic beat_valid_r;
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic beat_last_r;

  logic beat_free;
  logic emit;
  logic emit_last;
  logic take;

  // A beat leaves when 64 bits are collected, or with the rest after the last chunk
  assign beat_free = !beat_valid_r || i_beat_ready;
  assign emit_last = ended_r && (count_r != '0) && (count_r <= ACC_COUNT_W'(AXI_DATA_W));
  assign emit = beat_free && ((count_r >= ACC_COUNT_W'(AXI_DATA_W)) || emit_last);
  assign o_chunk_ready = !ended_r && (count_r < ACC_COUNT_W'(AXI_DATA_W));
  assign take = i_chunk_valid && o_chunk_ready;

  always_comb begin
    acc_nxt   = acc_r;
    count_nxt = count_r;
    ended_nxt = ended_r;

    if (emit) begin
      acc_nxt   = acc_r >> AXI_DATA_W;
      count_nxt = emit_last ? '0 : count_r - ACC_COUNT_W'(AXI_DATA_W);
      if (emit_last) begin
        ended_nxt = 1'b0;
      end
    end
    if (take) begin
      acc_nxt   = acc_r | (ACC_BITS'(i_chunk_data) << count_r);
      count_nxt = count_r + ACC_COUNT_W'(i_chunk_count);
      ended_nxt = i_chunk_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      ended_r      <= 1'b0;
      beat_valid_r <= 1'b0;
      acc_r        <= '0;
    end else begin
      count_r <= count_nxt;
      ended_r <= ended_nxt;
      acc_r   <= acc_nxt;
      if (emit) begin
        beat_valid_r <= 1'b1;
      end else if (i_beat_ready) begin
        beat_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      beat_data_r <= acc_r[AXI_DATA_W-1:0];
      beat_last_r <= emit_last;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_data  = beat_data_r;
  assign o_beat_last  = beat_last_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && emit));

  // The beat register has no reset gate on its valid, so the cycle in reset is left out
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_beat_valid && !i_beat_ready
  ) || (o_beat_valid && o_beat_data == $past(
      o_beat_data
  )));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ACC_BITS);
`endif

endmodule
