// Types and column geometry of the rate-recovery unit.
package stn_ratedm_pkg;

  import stn_pkg::*;

  // SUB-BLOCK GEOMETRY
  localparam int unsigned ROWS_W = 8;  // sub-block rows, up to 193
  localparam int unsigned COL_OFFSET_W = $clog2(SUBBLOCK_COLS);  // position within a row
  localparam int unsigned THRESHOLDS = 5;  // starts of banks 0 to 3 and of the tail
  localparam int unsigned WALK_COLUMNS = 2 * SUBBLOCK_COLS;  // 32 systematic, then 32 parity
  localparam int unsigned WALK_COL_W = 6;
  localparam int unsigned TAIL_OFFSET_W = 2;

  // WALK GROUPS
  localparam int unsigned GROUP_LANES = 8;  // circular-buffer positions per cycle
  localparam int unsigned LANE_IDX_W = 3;
  localparam int unsigned LANE_COUNT_W = 4;
  localparam int unsigned SYS_GROUP_ROWS = 8;
  localparam int unsigned PAR_GROUP_ROWS = 4;

  // COLUMN BUFFERS
  localparam int unsigned SLOTS_MAX = 48;  // rows of one column in one bank
  localparam int unsigned CB_SLOT_W = 6;
  localparam int unsigned SUBBANKS = 4;
  localparam int unsigned CB_SETS = 2;  // parity-1 and parity-2, both halves for systematic
  localparam int unsigned CB_RAMS = CB_SETS * SUBBANKS;
  localparam int unsigned COL_BUFFERS = 2;
  localparam int unsigned CB_DEPTH = COL_BUFFERS * SLOTS_MAX;
  localparam int unsigned CB_ADDR_W = $clog2(CB_DEPTH);
  localparam int unsigned CB_RAM_IDX_W = $clog2(CB_RAMS);

  // CHANNEL BYTE RING
  localparam int unsigned RING_WORDS = 4;
  localparam int unsigned RING_BYTES = RING_WORDS * AXI_STRB_W;
  localparam int unsigned RING_PTR_W = $clog2(RING_BYTES);
  localparam int unsigned WORD_OFFSET_W = $clog2(AXI_STRB_W);  // byte lane of a memory word

  // SOFT-BUFFER BEATS
  localparam int unsigned SB_FIFO_DEPTH = 8;
  localparam int unsigned SB_CREDIT_W = $clog2(SB_FIFO_DEPTH + 1);

  typedef logic signed [CH_W-1:0] llr_t;

  localparam logic signed [CH_W:0] SUM_MAX = (CH_W + 1)'(CH_MAX);

  typedef enum logic [1:0] {
    PLACE_NULL,
    PLACE_BANK,
    PLACE_TAIL
  } place_e;

  // Per-job thresholds T = ND + b W (b = 0 to 3) and ND + K, split at 32
  typedef struct packed {
    logic [THRESHOLDS-1:0][ROWS_W-1:0]       quotient;
    logic [THRESHOLDS-1:0][COL_OFFSET_W-1:0] remainder;
    logic [ROWS_W-1:0]                       filler_quotient;   // ND + F
    logic [COL_OFFSET_W-1:0]                 filler_remainder;
  } job_geom_t;

  // One stream of one column
  typedef struct packed {
    logic [THRESHOLDS-1:0][ROWS_W-1:0]       start;   // first row at or above each threshold
    logic [THRESHOLDS-1:0][COL_OFFSET_W-1:0] offset;  // bank row (tail: n - K) of that row, mod 32
  } stream_geom_t;

  typedef struct packed {
    logic              parity;
    logic              wrap_b;      // last parity-2 row wraps to position 0, a null
    logic [ROWS_W-1:0] filler_end;  // rows below hold filler in streams 0 and 1
    stream_geom_t      a;           // systematic or parity-1
    stream_geom_t      b;           // parity-2
  } col_geom_t;

  // Where the rows of one stream in a group go
  typedef struct packed {
    place_e                   place;
    logic [BANK_W-1:0]        bank;
    logic [CB_SLOT_W-1:0]     slot;   // slot of the group's first row in its bank
    logic [TAIL_OFFSET_W-1:0] tail;
  } stream_place_t;

  // Positions of one walk cycle; lane 2i + s is stream s of row i in the parity region
  typedef struct packed {
    logic                                   parity;
    logic                                   buffer;
    logic                                   col_end;
    logic [LANE_COUNT_W-1:0]                rows;
    logic [LANE_COUNT_W-1:0]                sb_count;    // lanes below Ncb, from lane 0
    logic [GROUP_LANES-1:0]                 data;        // takes a channel byte while any remain
    logic [GROUP_LANES-1:0]                 null_pos;    // dummy or filler
    logic [GROUP_LANES-1:0]                 filler;
    logic [GROUP_LANES-1:0]                 beyond;      // at or above Ncb
    logic [GROUP_LANES-1:0][LANE_IDX_W-1:0] rank;        // data lanes below this one
    logic [LANE_COUNT_W-1:0]                data_count;
    stream_place_t                          a;
    stream_place_t                          b;
  } group_t;

  // Column of each stream from the entry P of the permutation. first_index is P for streams 0
  // and 1 and P + 1 for stream 2, where 32 means the last row wraps to index 0.
  function automatic stream_geom_t stream_geometry(
      input logic [COL_OFFSET_W:0] first_index, input logic [THRESHOLDS-1:0][ROWS_W-1:0] quotient,
      input logic [THRESHOLDS-1:0][COL_OFFSET_W-1:0] remainder);
    stream_geom_t geom;
    for (int unsigned j = 0; j < THRESHOLDS; j++) begin
      if (first_index[COL_OFFSET_W]) begin
        geom.start[j] = quotient[j] - ROWS_W'(remainder[j] == '0);
      end else begin
        geom.start[j] = quotient[j] + ROWS_W'(remainder[j] > first_index[COL_OFFSET_W-1:0]);
      end
      geom.offset[j] = first_index[COL_OFFSET_W-1:0] - remainder[j];
    end
    return geom;
  endfunction

  function automatic col_geom_t column_geometry(
      input logic parity, input logic [PERM_W-1:0] perm_entry, input job_geom_t job);
    col_geom_t geom;
    logic [COL_OFFSET_W:0] index_a;
    logic [COL_OFFSET_W:0] index_b;
    index_a = {1'b0, perm_entry};
    index_b = index_a + 1'b1;
    geom.parity = parity;
    geom.wrap_b = index_b[COL_OFFSET_W];
    geom.filler_end = job.filler_quotient + ROWS_W'(job.filler_remainder > perm_entry);
    geom.a = stream_geometry(index_a, job.quotient, job.remainder);
    geom.b = stream_geometry(index_b, job.quotient, job.remainder);
    return geom;
  endfunction

  // Region of a row: 0 null, 1 to 4 banks 0 to 3, 5 tail
  function automatic logic [2:0] region_of(input logic [THRESHOLDS-1:0][ROWS_W-1:0] start,
                                           input logic [ROWS_W-1:0] row);
    logic [2:0] region;
    region = '0;
    for (int unsigned j = 0; j < THRESHOLDS; j++) begin
      region = region + 3'(start[j] <= row);
    end
    return region;
  endfunction

  // Saturation of a channel byte to [-31, 31]
  function automatic llr_t saturate_byte(input logic signed [7:0] value);
    if (value > 8'sd31) begin
      return llr_t'(CH_MAX);
    end else if (value < -8'sd31) begin
      return llr_t'(-CH_MAX);
    end
    return value[CH_W-1:0];
  endfunction

  // Saturating sum of the stored soft-buffer byte and the new LLR
  function automatic llr_t combine(input llr_t stored, input llr_t fresh);
    logic signed [CH_W:0] sum;
    sum = {stored[CH_W-1], stored} + {fresh[CH_W-1], fresh};
    if (sum > SUM_MAX) begin
      return llr_t'(CH_MAX);
    end else if (sum < -SUM_MAX) begin
      return llr_t'(-CH_MAX);
    end
    return sum[CH_W-1:0];
  endfunction

endpackage
