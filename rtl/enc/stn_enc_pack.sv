// Packs the kept bits of each chunk into 64-bit output beats, cut at E.
module stn_enc_pack
  import stn_pkg::*;
  import stn_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_start,
    input logic [E_W-1:0] i_e,
    input logic           i_drain,  // throw away every beat

    // CHUNK FROM THE WALK, DATA ONE CYCLE LATER
    input  logic                    i_chunk_valid,
    input  logic                    i_chunk_parity,
    input  logic [   CHUNK_POS-1:0] i_chunk_keep,
    input  logic [2*CHUNK_ROWS-1:0] i_sp_rdata,
    input  logic [  CHUNK_ROWS-1:0] i_p2_rdata,
    output logic                    o_room,
    output logic                    o_idle,

    // OUTPUT BEATS
    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [AXI_DATA_W-1:0] o_beat_data
);

  localparam int unsigned FILL_W = $clog2(AXI_DATA_W);
  localparam int unsigned WIDE_W = AXI_DATA_W + CHUNK_POS;
  localparam int unsigned FIFO_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);
  // Three chunks in flight and a final flush can each add one beat
  localparam int unsigned ROOM_LIMIT = OUT_FIFO_DEPTH - 4;

  // STAGE 1: BUFFER DATA
  logic read_valid_r;
  logic read_parity_r;
  logic [CHUNK_POS-1:0] read_keep_r;
  logic [CHUNK_POS-1:0] ordered;
  logic [CHUNK_POS-1:0] packed_bits;
  logic [CHUNK_COUNT_W-1:0] packed_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_chunk_valid && !i_drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      read_parity_r <= i_chunk_parity;
      read_keep_r   <= i_chunk_keep;
    end
  end

  always_comb begin
    ordered = '0;
    for (int unsigned b = 0; b < CHUNK_ROWS; b++) begin
      if (read_parity_r) begin
        ordered[2*b]   = i_sp_rdata[CHUNK_ROWS+b];
        ordered[2*b+1] = i_p2_rdata[b];
      end else begin
        ordered[b] = i_sp_rdata[b];
      end
    end
  end

  // Kept bits move down over the dropped ones
  always_comb begin
    packed_bits  = '0;
    packed_count = '0;
    for (int unsigned slot = 0; slot < CHUNK_POS; slot++) begin
      if (read_keep_r[slot]) begin
        packed_bits[$clog2(CHUNK_POS)'(packed_count)] = ordered[slot];
        packed_count = packed_count + 1'b1;
      end
    end
  end

  // STAGE 2: PACKED CHUNK
  logic chunk_valid_r;
  logic [CHUNK_POS-1:0] chunk_bits_r;
  logic [CHUNK_COUNT_W-1:0] chunk_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      chunk_count_r <= '0;
    end else begin
      chunk_valid_r <= read_valid_r && !i_drain;
      if (read_valid_r) begin
        chunk_count_r <= packed_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      chunk_bits_r <= packed_bits;
    end
  end

  // STAGE 3: ACCUMULATE
  logic [AXI_DATA_W-1:0] acc_r;
  logic [FILL_W-1:0] fill_r;
  logic [E_W-1:0] written_r;
  logic flush_r;
  logic [E_W-1:0] left;
  logic [CHUNK_COUNT_W-1:0] take;
  logic [CHUNK_POS-1:0] take_bits;
  logic [WIDE_W-1:0] wide;
  logic [FILL_W+1:0] total;
  logic last_take;
  logic push;
  logic [AXI_DATA_W-1:0] push_data;
  logic push_ready;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign left = i_e - written_r;
  assign take = !chunk_valid_r ? '0 :
      (left < E_W'(chunk_count_r)) ? CHUNK_COUNT_W'(left) : chunk_count_r;
  assign take_bits = chunk_bits_r & ~({CHUNK_POS{1'b1}} << take);
  assign wide = WIDE_W'(acc_r) | (WIDE_W'(take_bits) << fill_r);
  assign total = (FILL_W + 2)'(fill_r) + (FILL_W + 2)'(take);
  assign last_take = (take != '0) && (E_W'(take) == left);

  always_comb begin
    push = 1'b0;
    push_data = wide[AXI_DATA_W-1:0];
    if (flush_r) begin
      push = 1'b1;
      push_data = acc_r;
    end else if (total >= (FILL_W + 2)'(AXI_DATA_W)) begin
      push = 1'b1;
    end else if (last_take) begin
      push = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= !i_drain && last_take && total > (FILL_W + 2)'(AXI_DATA_W);
    end
  end

  // The final partial beat is flushed with its upper bits zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      acc_r     <= '0;
      fill_r    <= '0;
      written_r <= '0;
    end else if (flush_r) begin
      acc_r  <= '0;
      fill_r <= '0;
    end else if (take != '0) begin
      written_r <= written_r + E_W'(take);
      if (total >= (FILL_W + 2)'(AXI_DATA_W)) begin
        acc_r  <= AXI_DATA_W'(wide >> AXI_DATA_W);
        fill_r <= FILL_W'(total - (FILL_W + 2)'(AXI_DATA_W));
      end else if (last_take) begin
        acc_r  <= '0;
        fill_r <= '0;
      end else begin
        acc_r  <= wide[AXI_DATA_W-1:0];
        fill_r <= FILL_W'(total);
      end
    end
  end

  // OUTPUT FIFO
  logic fifo_valid;

  stn_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push && !i_drain),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (i_beat_ready || i_drain),
      .o_pop_data  (o_beat_data),
      .o_count     (fifo_count)
  );

  assign o_beat_valid = fifo_valid && !i_drain;
  assign o_room = fifo_count <= FIFO_COUNT_W'(ROOM_LIMIT);
  assign o_idle = !read_valid_r && !chunk_valid_r && !flush_r && !fifo_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !i_drain) |-> push_ready);

  a_written_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take != '0 |-> (E_W + 1)'(written_r) + (E_W + 1)'(take) <= (E_W + 1)'(i_e));

  a_no_take_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> take == '0);
`endif

endmodule
