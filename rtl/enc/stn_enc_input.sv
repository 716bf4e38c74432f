// Information-bit intake: aligns read beats behind the filler into the bit buffer.
module stn_enc_input
  import stn_pkg::*;
  import stn_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_start,
    input logic [K_W-1:0] i_f,

    // READ BEATS
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic                  i_beat_last,

    // BIT BUFFER WRITE PORT
    output logic                   o_wr,
    output logic [INFO_ADDR_W-1:0] o_waddr,
    output logic [INFO_WORD_W-1:0] o_wdata
);

  logic [INFO_BIT_W-1:0] offset_r;  // F mod 64
  logic [INFO_ADDR_W:0] word_r;  // next word, one bit wide for the flush past the end
  logic [AXI_DATA_W-1:0] previous_r;
  logic flush_r;
  logic beat;
  logic [2*INFO_WORD_W-1:0] window;
  logic [INFO_BIT_W:0] shift;

  assign beat = i_beat_valid && o_beat_ready;
  assign o_beat_ready = i_rst_n;

  // Each word takes the top of the previous beat and the bottom of this one
  assign shift = (INFO_BIT_W + 1)'(INFO_WORD_W) - (INFO_BIT_W + 1)'(offset_r);
  assign window = flush_r ? {{INFO_WORD_W{1'b0}}, previous_r} : {i_beat_data, previous_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= beat && i_beat_last && (offset_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      offset_r   <= i_f[INFO_BIT_W-1:0];
      word_r     <= (INFO_ADDR_W + 1)'(i_f >> INFO_BIT_W);
      previous_r <= '0;
    end else if (beat) begin
      word_r     <= word_r + 1'b1;
      previous_r <= i_beat_data;
    end
  end

  // BUFFER WRITE
  assign o_wr = (beat || flush_r) && (word_r < (INFO_ADDR_W + 1)'(INFO_WORDS));
  assign o_waddr = word_r[INFO_ADDR_W-1:0];
  assign o_wdata = INFO_WORD_W'(window >> shift);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_beat_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !i_beat_valid);

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> word_r < (INFO_ADDR_W + 1)'(INFO_WORDS));
`endif

endmodule
