// Widths, stream IDs and the burst split rule of the DMA.
package stn_dma_pkg;

  import stn_pkg::*;

  // BEATS AND BURSTS
  localparam int unsigned WORD_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WORD_OFFSET_W = $clog2(WORD_BYTES);
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - WORD_OFFSET_W;
  localparam int unsigned CMD_BEATS_W = DMA_BYTES_W - WORD_OFFSET_W + 1;  // up to 8,193 beats
  localparam int unsigned BURST_W = $clog2(BURST_BEATS_MAX + 1);  // 1..16 beats
  localparam int unsigned BURST_INDEX_W = $clog2(BURST_BEATS_MAX);
  localparam int unsigned PAGE_WORDS = 4096 / WORD_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_WORDS);
  localparam int unsigned READS_OUTSTANDING_W = $clog2(READS_OUTSTANDING + 1);

  // AXI CONSTANTS
  localparam logic [2:0] AXI_SIZE_WORD = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  // STREAMS
  localparam int unsigned STREAM_INDEX_W = 2;

  localparam logic [AXI_ID_W-1:0] RD_STREAM_ID[RD_STREAMS] = '{
      AXI_ID_W'(STREAM_LLR_RD),
      AXI_ID_W'(STREAM_SB_RD),
      AXI_ID_W'(STREAM_ENC_RD)
  };

  localparam logic [AXI_ID_W-1:0] WR_STREAM_ID[WR_STREAMS] = '{
      AXI_ID_W'(STREAM_SB_WR),
      AXI_ID_W'(STREAM_DEC_WR),
      AXI_ID_W'(STREAM_ENC_WR)
  };

  // Buffer beats per stream. The LLR and soft-buffer reads hold eight full bursts each, so either
  // of them alone can keep all eight read bursts in flight.
  localparam int unsigned RD_BUFFER_BEATS[RD_STREAMS] = '{128, 128, 16};
  localparam int unsigned WR_BUFFER_BEATS[WR_STREAMS] = '{32, 16, 16};

  localparam int unsigned CMD_SLOTS = 2;  // commands a stream holds
  localparam int unsigned CMD_SLOTS_W = $clog2(CMD_SLOTS + 1);
  localparam int unsigned CMD_INDEX_W = $clog2(CMD_SLOTS);
  localparam int unsigned WR_RESPONSES_MAX = 15;  // write bursts awaiting B, per stream
  localparam int unsigned W_ORDER_DEPTH = 8;  // write bursts awaiting their W beats

  // Beats of a command of bytes starting at byte offset within its first word
  function automatic logic [CMD_BEATS_W-1:0] command_beats(input logic [WORD_OFFSET_W-1:0] offset,
                                                           input logic [DMA_BYTES_W-1:0] bytes);
    logic [DMA_BYTES_W:0] span;
    span = (DMA_BYTES_W + 1)'(offset) + (DMA_BYTES_W + 1)'(bytes) +
        (DMA_BYTES_W + 1)'(WORD_BYTES - 1);
    return CMD_BEATS_W'(span >> WORD_OFFSET_W);
  endfunction

  // Next burst from word page_word of a 4 KB page, at most 16 beats and never past the page
  function automatic logic [BURST_W-1:0] burst_beats(input logic [PAGE_W-1:0] page_word,
                                                     input logic [CMD_BEATS_W-1:0] beats_left);
    logic [BURST_W-1:0] to_page;
    if (&page_word[PAGE_W-1:BURST_INDEX_W]) begin
      to_page = BURST_W'(BURST_BEATS_MAX) - BURST_W'(page_word[BURST_INDEX_W-1:0]);
    end else begin
      to_page = BURST_W'(BURST_BEATS_MAX);
    end
    if (beats_left >= CMD_BEATS_W'(to_page)) begin
      return to_page;
    end
    return BURST_W'(beats_left);
  endfunction

endpackage
