// Buffer shapes, job record and trellis steps of the encoder.
package stn_enc_pkg;

  import stn_pkg::*;

  // INFORMATION-BIT BUFFER
  localparam int unsigned INFO_WORD_W = AXI_DATA_W;  // one read beat
  localparam int unsigned INFO_WORDS = K_MAX / INFO_WORD_W;  // 96
  localparam int unsigned INFO_ADDR_W = $clog2(INFO_WORDS);
  localparam int unsigned INFO_BIT_W = $clog2(INFO_WORD_W);

  // CODED-BIT BUFFERS
  // A word holds eight consecutive rows of one sub-block column, so a read gives eight
  // consecutive positions of the interleaved stream.
  localparam int unsigned CHUNK_ROWS = 8;
  localparam int unsigned CHUNK_ROW_W = $clog2(CHUNK_ROWS);
  localparam int unsigned CHUNKS_MAX = (SUBBLOCK_ROWS_MAX + CHUNK_ROWS - 1) / CHUNK_ROWS;  // 25
  localparam int unsigned CHUNK_W = 5;
  localparam int unsigned COL_W = $clog2(SUBBLOCK_COLS);
  localparam int unsigned CODED_WORDS = CHUNKS_MAX * SUBBLOCK_COLS;  // 800
  localparam int unsigned CODED_ADDR_W = CHUNK_W + COL_W;
  localparam int unsigned ROWS_W = 8;  // R up to 193
  localparam int unsigned POS_W = K_W;  // sub-block position 0..KPI-1

  // RATE MATCHING
  localparam int unsigned CHUNK_POS = 2 * CHUNK_ROWS;  // positions of a parity chunk
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_POS + 1);
  localparam int unsigned E_W = CB_W;
  localparam int unsigned OUT_FIFO_DEPTH = 8;

  // Parameters of one encode job
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [CB_W-1:0]       ncb;
    logic [CB_W-1:0]       e;
    logic [QPP_F_W-1:0]    f2;
    logic [QPP_F_W-1:0]    f1;
    logic [K_W-1:0]        f;
    logic [K_W-1:0]        k;
    logic [RV_W-1:0]       rv;
  } enc_job_t;

  // Sub-block geometry of a job
  typedef struct packed {
    logic [ROWS_W-1:0] rows;  // R
    logic [COL_W-1:0] dummies;  // ND
    logic [ROWS_W-1:0] null_quotient;  // (ND + F) / 32
    logic [COL_W-1:0] null_remainder;  // (ND + F) mod 32
  } enc_geom_t;

  // RSC STEP
  // State s = 4 r1 + 2 r2 + r3, r1 the newest bit
  function automatic logic [STATE_W:0] rsc_step(input logic [STATE_W-1:0] state,
                                                input logic bit_in);
    logic feedback;
    logic parity;
    feedback = bit_in ^ state[1] ^ state[0];
    parity   = feedback ^ state[2] ^ state[0];
    return {feedback, state[2:1], parity};
  endfunction

  // Six termination bits x0, z0, x1, z1, x2, z2 of a final state, bit 0 first
  function automatic logic [5:0] rsc_tail(input logic [STATE_W-1:0] state);
    logic r1;
    logic r2;
    logic r3;
    r1 = state[2];
    r2 = state[1];
    r3 = state[0];
    return {r1, r1, r2, r1 ^ r2, r1 ^ r3, r2 ^ r3};
  endfunction

  // Word address and row bit of a sub-block position
  typedef struct packed {
    logic [CODED_ADDR_W-1:0] addr;
    logic [CHUNK_ROW_W-1:0]  row;
  } coded_place_t;

  function automatic coded_place_t coded_place(input logic [POS_W-1:0] position);
    coded_place_t place;
    place.addr = {position[POS_W-1:COL_W+CHUNK_ROW_W], position[COL_W-1:0]};
    place.row  = position[COL_W+:CHUNK_ROW_W];
    return place;
  endfunction

endpackage
