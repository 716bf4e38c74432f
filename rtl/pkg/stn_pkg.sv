// Types, widths and formats shared by every Satun-TDEC unit.
package stn_pkg;

  // CODE BLOCK
  localparam int unsigned K_MIN = 40;
  localparam int unsigned K_MAX = 6144;
  localparam int unsigned K_W = 13;  // K, F and positions 0..K-1
  localparam int unsigned LANES = 4;  // SISO engines and memory banks
  localparam int unsigned BANK_W = 2;
  localparam int unsigned SEG_MAX = K_MAX / LANES;  // W at K = 6,144
  localparam int unsigned ROW_W = 11;  // row within a bank, 0..W-1
  localparam int unsigned SEG_W = 11;  // W itself, 10..1,536
  localparam int unsigned WIN_LEN = 32;
  localparam int unsigned WIN_MAX = SEG_MAX / WIN_LEN;  // 48
  localparam int unsigned WIN_IDX_W = 6;
  localparam int unsigned STATES = 8;
  localparam int unsigned STATE_W = 3;
  localparam int unsigned TAIL_BITS = 4;  // tail positions of each stream, D = K + 4
  localparam int unsigned TAIL_VALUES = 3 * TAIL_BITS;
  localparam int unsigned TAIL_IDX_W = $clog2(TAIL_VALUES);
  localparam int unsigned QPP_F_W = 10;  // f1 and f2

  // FIXED-POINT WIDTHS
  localparam int unsigned CH_W = 6;  // channel LLR
  localparam int unsigned EXT_W = 8;  // extrinsic and a-priori
  localparam int unsigned MET_W = 10;  // state metrics, modulo 1,024
  localparam int unsigned LE_W = 12;  // extrinsic sums before saturation
  localparam int signed CH_MAX = 31;
  localparam int signed EXT_MAX = 127;
  localparam int signed SYS_APR_MAX = 88;  // limit of systematic plus a-priori
  localparam int signed MET_FLOOR = -128;  // impossible state
  localparam int unsigned SCALE_W = 5;  // max-log extrinsic scale, in 1/16

  // RATE RECOVERY
  localparam int unsigned SUBBLOCK_COLS = 32;
  localparam int unsigned SUBBLOCK_ROWS_MAX = 193;  // R at K = 6,144
  localparam int unsigned KPI_MAX = SUBBLOCK_COLS * SUBBLOCK_ROWS_MAX;  // 6,176
  localparam int unsigned KW_MAX = 3 * KPI_MAX;  // 18,528
  localparam int unsigned CB_W = 15;  // E, Ncb and circular-buffer positions
  localparam int unsigned PERM_W = 5;
  localparam int unsigned RV_W = 2;  // redundancy version

  // CRC AND STOPPING
  localparam int unsigned CRC_MAX = 24;
  localparam int unsigned CRC_LEN_W = 5;
  localparam int unsigned ITER_W = 4;  // iteration limit 1..8
  localparam int unsigned ITER_MAX = 8;
  localparam int unsigned HALF_W = 5;  // half-iterations 0..16
  localparam int unsigned SIGN_W = 4;

  // RING AND REGISTERS
  localparam int unsigned RING_SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned IDX_W = 5;  // ring indices carry a wrap bit
  localparam int unsigned DESC_WORDS = 16;
  localparam int unsigned CMPL_WORDS = 16;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned TAG_W = 32;  // job tag, returned in the completion
  localparam int unsigned CYCLE_W = 32;  // cycle stamps and job cycle counts
  localparam logic [31:0] BLOCK_ID = 32'h5354_4E44;  // "STND"
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;

  // AXI4 MANAGER
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BURST_BEATS_MAX = 16;
  localparam int unsigned READS_OUTSTANDING = 8;
  localparam int unsigned DMA_BYTES_W = 16;  // bytes of one stream command

  // REGISTER OFFSETS
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_PI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DISPATCH_IDX = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_PI = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_CI = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_HALT = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RESUME = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERM_BASE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_BASE = 12'h800;

  // DESCRIPTOR WORDS
  localparam int unsigned DESC_CTRL = 0;
  localparam int unsigned DESC_SIZE = 1;
  localparam int unsigned DESC_QPP = 2;
  localparam int unsigned DESC_E = 3;
  localparam int unsigned DESC_NCB = 4;
  localparam int unsigned DESC_CRC_POLY = 5;
  localparam int unsigned DESC_ESD = 6;
  localparam int unsigned DESC_LLR_ADDR = 8;
  localparam int unsigned DESC_SB_IN_ADDR = 9;
  localparam int unsigned DESC_SB_OUT_ADDR = 10;
  localparam int unsigned DESC_OUT_ADDR = 11;
  localparam int unsigned DESC_TAG = 12;

  // COMPLETION WORDS
  localparam int unsigned CMPL_RESULT = 0;
  localparam int unsigned CMPL_CYCLES = 1;
  localparam int unsigned CMPL_TAG = 2;
  localparam int unsigned CMPL_ACC_BASE = 3;

  // ENUMERATIONS
  typedef enum logic {
    JOB_DECODE = 1'b0,
    JOB_ENCODE = 1'b1
  } job_type_e;

  typedef enum logic {
    MODE_LOG_MAP = 1'b0,
    MODE_MAX_LOG = 1'b1
  } dec_mode_e;

  typedef enum logic [7:0] {
    STATUS_OK         = 8'h00,
    STATUS_PARAM      = 8'h01,
    STATUS_QPP        = 8'h02,
    STATUS_COLLISION  = 8'h03,
    STATUS_AXI_LLR_RD = 8'h10,
    STATUS_AXI_SB_RD  = 8'h11,
    STATUS_AXI_SB_WR  = 8'h12,
    STATUS_AXI_DEC_WR = 8'h13,
    STATUS_AXI_ENC_RD = 8'h14,
    STATUS_AXI_ENC_WR = 8'h15
  } status_e;

  typedef enum logic [1:0] {
    STOP_NONE  = 2'd0,
    STOP_CRC   = 2'd1,
    STOP_SIGN  = 2'd2,
    STOP_LIMIT = 2'd3
  } stop_reason_e;

  typedef enum logic [1:0] {
    CRC_NOT_CHECKED = 2'd0,
    CRC_PASS        = 2'd1,
    CRC_FAIL        = 2'd2
  } crc_result_e;

  // AXI stream numbers double as AXI IDs
  typedef enum logic [2:0] {
    STREAM_LLR_RD = 3'd0,
    STREAM_SB_RD  = 3'd1,
    STREAM_SB_WR  = 3'd2,
    STREAM_DEC_WR = 3'd3,
    STREAM_ENC_RD = 3'd4,
    STREAM_ENC_WR = 3'd5
  } stream_e;

  localparam int unsigned STREAMS = 6;
  localparam int unsigned RD_STREAMS = 3;  // LLR, soft buffer, encoder input
  localparam int unsigned WR_STREAMS = 3;  // soft buffer, decoded bits, encoder output

  typedef enum logic [1:0] {
    LLR_FIELD_SYS  = 2'd0,
    LLR_FIELD_PAR1 = 2'd1,
    LLR_FIELD_PAR2 = 2'd2
  } llr_field_e;

  // MEMORY ACCESS COUNTERS
  // Completion word CMPL_ACC_BASE + counter
  typedef enum logic [3:0] {
    ACC_LLR_RD     = 4'd0,
    ACC_LLR_WR     = 4'd1,
    ACC_EXTR_RD    = 4'd2,
    ACC_EXTR_WR    = 4'd3,
    ACC_METRIC_RD  = 4'd4,
    ACC_METRIC_WR  = 4'd5,
    ACC_DECIDED_RD = 4'd6,
    ACC_DECIDED_WR = 4'd7,
    ACC_BOUNDARY   = 4'd8,
    ACC_HARD       = 4'd9,
    ACC_DROPPED    = 4'd10
  } acc_counter_e;

  localparam int unsigned ACC_COUNTERS = 11;
  localparam int unsigned ACC_W = 32;  // saturating

  // EARLY STATE DECISION
  localparam int unsigned ESD_THRESH_W = 8;
  localparam int unsigned DSTATE_PER_WORD = 4;  // stages of one decided-state word
  localparam int unsigned DSTATE_WORD_W = DSTATE_PER_WORD * (STATE_W + 1);
  localparam int unsigned DSTATE_WORDS = SEG_MAX / DSTATE_PER_WORD;  // per decoder, 384
  localparam int unsigned DSTATE_ADDR_W = 10;  // 384 * decoder + word

  typedef struct packed {
    logic               decided;
    logic [STATE_W-1:0] state;
  } dstate_t;

  // PARSED DESCRIPTOR
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [AXI_ADDR_W-1:0]   out_addr;
    logic [AXI_ADDR_W-1:0]   sb_out_addr;
    logic [AXI_ADDR_W-1:0]   sb_in_addr;
    logic [AXI_ADDR_W-1:0]   llr_addr;
    logic [ITER_W-1:0]       esd_start;
    logic [ESD_THRESH_W-1:0] esd_threshold;
    logic [CRC_MAX-1:0]      crc_poly;
    logic [CB_W-1:0]         ncb;
    logic [CB_W-1:0]         e;
    logic [QPP_F_W-1:0]      f2;
    logic [QPP_F_W-1:0]      f1;
    logic [K_W-1:0]          f;
    logic [K_W-1:0]          k;
    logic [RV_W-1:0]         rv;
    logic [CRC_LEN_W-1:0]    crc_len;
    logic [SCALE_W-1:0]      ext_scale;
    logic [SIGN_W-1:0]       sign_count;
    logic [ITER_W-1:0]       iter_limit;
    logic                    esd_en;
    logic                    crc_stop;
    dec_mode_e               mode;
    logic                    sb_write;
    logic                    harq;
    logic                    irq;
    job_type_e               job_type;
  } desc_t;

  // JOB REPORT FROM THE PIPELINE TO THE COMPLETION QUEUE
  typedef struct packed {
    logic [ACC_COUNTERS-1:0][ACC_W-1:0] access;
    logic [CYCLE_W-1:0]                         cycles;
    logic [TAG_W-1:0]                           tag;
    logic [HALF_W-1:0]                          half_iters;
    logic                                       halt;        // dispatch halts after this job
    logic                                       sb_invalid;
    crc_result_e                                crc;
    stop_reason_e                               stop;
    status_e                                    status;
    logic                                       irq;
  } cmpl_t;

  // STAGE INPUT OF A SISO ENGINE
  typedef struct packed {
    logic                    decided;     // decided flag of the extrinsic word
    logic                    hard;        // previous half-iteration's decision
    logic signed [EXT_W-1:0] apriori;
    logic signed [CH_W-1:0]  parity;
    logic signed [CH_W-1:0]  systematic;
  } siso_in_t;

  // STAGE OUTPUT OF A SISO ENGINE
  typedef struct packed {
    logic                    changed;    // hard decision differs from the previous one
    logic                    decided;
    logic                    hard;
    logic signed [EXT_W-1:0] extrinsic;
  } siso_out_t;

  // EXTRINSIC MEMORY WORD
  typedef struct packed {
    logic                    decided;
    logic                    hard;
    logic signed [EXT_W-1:0] extrinsic;
  } extr_word_t;

  localparam int unsigned EXTR_WORD_W = $bits(extr_word_t);

  // METRIC VECTOR OF ONE TRELLIS STAGE
  typedef logic [STATES-1:0][MET_W-1:0] metric_vec_t;

  // LTE BLOCK SIZES, index i = 0..187
  function automatic logic [K_W-1:0] k_of_index(input logic [7:0] index);
    if (index < 8'd60) begin
      return K_W'(40 + 8 * int'(index));
    end else if (index < 8'd92) begin
      return K_W'(512 + 16 * (int'(index) - 59));
    end else if (index < 8'd124) begin
      return K_W'(1024 + 32 * (int'(index) - 91));
    end else begin
      return K_W'(2048 + 64 * (int'(index) - 123));
    end
  endfunction

  // Membership in the LTE table without a search
  function automatic logic k_is_valid(input logic [K_W-1:0] k);
    if (k < K_W'(40) || k > K_W'(6144)) begin
      return 1'b0;
    end else if (k <= K_W'(512)) begin
      return k[2:0] == 3'd0;
    end else if (k <= K_W'(1024)) begin
      return k[3:0] == 4'd0;
    end else if (k <= K_W'(2048)) begin
      return k[4:0] == 5'd0;
    end else begin
      return k[5:0] == 6'd0;
    end
  endfunction

  // Table index of a valid K
  function automatic logic [7:0] k_index(input logic [K_W-1:0] k);
    if (k <= K_W'(512)) begin
      return 8'((k - K_W'(40)) >> 3);
    end else if (k <= K_W'(1024)) begin
      return 8'(K_W'(59) + ((k - K_W'(512)) >> 4));
    end else if (k <= K_W'(2048)) begin
      return 8'(K_W'(91) + ((k - K_W'(1024)) >> 5));
    end else begin
      return 8'(K_W'(123) + ((k - K_W'(2048)) >> 6));
    end
  endfunction

endpackage
