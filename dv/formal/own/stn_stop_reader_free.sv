// Buffer reader with the ports of stn_stop_reader that reads and hands on chunks at any pace.
module stn_stop_reader
  import stn_pkg::*;
#(
    parameter int unsigned WORD_BITS = 32,
    parameter int unsigned WORDS = SEG_MAX / WORD_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_start,
    input  logic [K_W-1:0] i_k,
    input  logic [K_W-1:0] i_f,
    output logic           o_busy,

    // BUFFER READ PORT
    output logic                     o_rd,
    output logic [       BANK_W-1:0] o_rd_bank,
    output logic [$clog2(WORDS)-1:0] o_rd_word,
    input  logic [    WORD_BITS-1:0] i_rdata,

    // CHUNKS OF CONSECUTIVE BITS, LOWEST POSITION IN BIT 0
    output logic                       o_chunk_valid,
    input  logic                       i_chunk_ready,
    output logic [      WORD_BITS-1:0] o_chunk_data,
    output logic [$clog2(WORD_BITS):0] o_chunk_count,
    output logic                       o_chunk_last
);

  // Busy from the start until its last chunk is taken. Reads, chunks and the last flag come
  // at any time in between.
  (* anyseq *) logic read_choice;
  (* anyseq *) logic chunk_choice;
  (* anyseq *) logic last_choice;
  (* anyseq *) logic [BANK_W-1:0] bank_choice;
  (* anyseq *) logic [$clog2(WORDS)-1:0] word_choice;
  (* anyseq *) logic [WORD_BITS-1:0] data_choice;
  (* anyseq *) logic [$clog2(WORD_BITS):0] count_choice;

  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start && !busy_r) begin
      busy_r <= 1'b1;
    end else if (o_chunk_valid && i_chunk_ready && o_chunk_last) begin
      busy_r <= 1'b0;
    end
  end

  logic unused;
  assign unused = ^{i_k, i_f, i_rdata};

  assign o_busy = busy_r;
  assign o_rd = busy_r && read_choice;
  assign o_rd_bank = bank_choice;
  assign o_rd_word = word_choice;
  assign o_chunk_valid = busy_r && chunk_choice;
  assign o_chunk_data = data_choice;
  assign o_chunk_count = count_choice;
  assign o_chunk_last = last_choice;

endmodule
