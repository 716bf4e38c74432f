// Natural-order reader of one hard-decision buffer, from position F to K - 1.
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

  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned OFFSET_W = $clog2(WORD_BITS);
  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned CHUNK_W = WORD_BITS + COUNT_W + 1;

  typedef enum logic [1:0] {
    READER_IDLE,
    READER_SETUP,
    READER_ISSUE,
    READER_DRAIN
  } reader_state_e;

  reader_state_e state_r;
  reader_state_e state_nxt;

  logic [SEG_W-1:0] seg_len_r;
  logic [K_W-1:0] first_r;
  logic [BANK_W-1:0] bank_r;
  logic [BANK_W-1:0] bank_nxt;
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] word_nxt;
  logic [SEG_W-1:0] rows_left_r;  // rows of the bank from this word on
  logic [SEG_W-1:0] rows_left_nxt;
  logic [OFFSET_W-1:0] low_r;  // first valid bit of the next word
  logic [OFFSET_W-1:0] low_nxt;

  logic [K_W-1:0] start_row;
  logic [BANK_W-1:0] start_bank;

  logic issue;
  logic word_last_in_bank;
  logic stream_last;
  logic [COUNT_W-1:0] word_high;

  logic inflight_r;
  logic [OFFSET_W-1:0] inflight_low_r;
  logic [COUNT_W-1:0] inflight_high_r;
  logic inflight_last_r;

  logic [WORD_BITS-1:0] shifted;
  logic [WORD_BITS-1:0] keep_mask;
  logic [COUNT_W-1:0] chunk_count;
  logic fifo_push_ready;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic [CHUNK_W-1:0] fifo_out;

  // SEGMENT OF POSITION F
  // F is compared against W, 2W and 3W rather than divided
  always_comb begin
    logic [K_W-1:0] seg;
    seg = K_W'(seg_len_r);
    if (first_r >= 3 * seg) begin
      start_bank = 2'd3;
      start_row  = first_r - 3 * seg;
    end else if (first_r >= 2 * seg) begin
      start_bank = 2'd2;
      start_row  = first_r - 2 * seg;
    end else if (first_r >= seg) begin
      start_bank = 2'd1;
      start_row  = first_r - seg;
    end else begin
      start_bank = 2'd0;
      start_row  = first_r;
    end
  end

  // ISSUE
  assign word_last_in_bank = rows_left_r <= SEG_W'(WORD_BITS);
  assign stream_last = word_last_in_bank && (bank_r == 2'd3);
  assign word_high = word_last_in_bank ? COUNT_W'(rows_left_r) : COUNT_W'(WORD_BITS);
  assign issue = (state_r == READER_ISSUE) && (32'(fifo_count) + 32'(inflight_r) < FIFO_DEPTH - 1);

  assign o_rd = issue;
  assign o_rd_bank = bank_r;
  assign o_rd_word = word_r;

  always_comb begin
    state_nxt     = state_r;
    bank_nxt      = bank_r;
    word_nxt      = word_r;
    rows_left_nxt = rows_left_r;
    low_nxt       = low_r;

    case (state_r)
      READER_IDLE: begin
        if (i_start) begin
          state_nxt = READER_SETUP;
        end
      end

      READER_SETUP: begin
        bank_nxt      = start_bank;
        word_nxt      = WORD_W'(start_row >> OFFSET_W);
        rows_left_nxt = seg_len_r - SEG_W'(start_row & ~K_W'(WORD_BITS - 1));
        low_nxt       = start_row[OFFSET_W-1:0];
        state_nxt     = READER_ISSUE;
      end

      READER_ISSUE: begin
        if (issue) begin
          low_nxt = '0;
          if (stream_last) begin
            state_nxt = READER_DRAIN;
          end else if (word_last_in_bank) begin
            bank_nxt      = bank_r + 1'b1;
            word_nxt      = '0;
            rows_left_nxt = seg_len_r;
          end else begin
            word_nxt      = word_r + 1'b1;
            rows_left_nxt = rows_left_r - SEG_W'(WORD_BITS);
          end
        end
      end

      READER_DRAIN: begin
        if (!inflight_r && fifo_count == '0) begin
          state_nxt = READER_IDLE;
        end
      end

      default: state_nxt = READER_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= READER_IDLE;
      inflight_r      <= 1'b0;
      rows_left_r     <= '0;
      seg_len_r       <= '0;
      first_r         <= '0;
      bank_r          <= '0;
      word_r          <= '0;
      low_r           <= '0;
      inflight_low_r  <= '0;
      inflight_high_r <= '0;
      inflight_last_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      inflight_r  <= issue;
      rows_left_r <= rows_left_nxt;
      bank_r      <= bank_nxt;
      word_r      <= word_nxt;
      low_r       <= low_nxt;
      if (i_start && state_r == READER_IDLE) begin
        seg_len_r <= SEG_W'(i_k >> 2);
        first_r   <= i_f;
      end
      if (issue) begin
        inflight_low_r  <= low_r;
        inflight_high_r <= word_high;
        inflight_last_r <= stream_last;
      end
    end
  end

  // CHUNK FORMATION
  assign chunk_count = inflight_high_r - COUNT_W'(inflight_low_r);
  assign shifted = i_rdata >> inflight_low_r;
  assign keep_mask = (chunk_count == COUNT_W'(WORD_BITS)) ? '1
                   : ((WORD_BITS'(1) << chunk_count) - 1'b1);

  stn_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(FIFO_DEPTH)
  ) u_chunks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(inflight_r),
      .o_push_ready(fifo_push_ready),
      .i_push_data ({inflight_last_r, chunk_count, shifted & keep_mask}),
      .o_pop_valid (o_chunk_valid),
      .i_pop_ready (i_chunk_ready),
      .o_pop_data  (fifo_out),
      .o_count     (fifo_count)
  );

  assign {o_chunk_last, o_chunk_count, o_chunk_data} = fifo_out;
  assign o_busy = state_r != READER_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_chunk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_r || fifo_push_ready);

  a_chunk_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !inflight_r || (chunk_count != '0 && chunk_count <= COUNT_W'(WORD_BITS)));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start || state_r == READER_IDLE);

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !issue || 32'(word_r) < WORDS);
`endif

endmodule
