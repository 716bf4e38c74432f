// Job records and cycle estimates shared by the scheduler stages.
package stn_sched_pkg;

  import stn_pkg::*;

  // ESTIMATES
  localparam int unsigned LEFT_W = 17;  // decode cycles up to the limit, 16 x (W + overhead)
  localparam int unsigned HI_OVERHEAD = 48;  // half-iteration cycles beyond W
  localparam int unsigned SWEEP_OVERHEAD = 16;  // verdict cycles beyond the CRC sweep
  localparam int unsigned LOAD_OVERHEAD = 64;  // load cycles beyond the walk or the reads
  localparam int unsigned MARGIN_W = 3;  // learned load margin, in 1/16 of the estimate
  localparam int unsigned PENDING_W = 2;  // sweeps awaiting a verdict, at most two
  localparam int unsigned MARGIN_SHIFT = 4;  // the margin step is 1/16 of the estimate
  localparam int unsigned LOAD_RATE_SHIFT = 3;  // eight bytes or positions a cycle
  localparam int unsigned SWEEP_RATE_SHIFT = 3;  // the CRC sweep takes eight bits a cycle
  localparam int unsigned LANE_SHIFT = $clog2(LANES);  // W = K / 4

  // JOB RESOURCES
  localparam int unsigned HARD_BUFFERS = 2;  // hard-decision buffers of stn_stop
  localparam int unsigned LLR_SETS = 2;
  localparam int unsigned BANK_WRAPPERS = 2 * LANES;  // two RAM wrappers per LLR or extrinsic bank
  localparam int unsigned SCALE_MAX = 16;  // extrinsic scale of one

  // What the report of a job needs from every stage it passes
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [TAG_W-1:0]   tag;
    logic               irq;
    logic               fetched;  // the first input read burst was on ARVALID
    logic [CYCLE_W-1:0] start;    // cycle stamp of that burst
  } job_info_t;

  // Decoder parameters of a loaded job
  typedef struct packed {
    logic [K_W-1:0]          k;
    logic [K_W-1:0]          f;
    logic [QPP_F_W-1:0]      f1;
    logic [QPP_F_W-1:0]      f2;
    dec_mode_e               mode;
    logic [SCALE_W-1:0]      ext_scale;
    logic                    crc_stop;
    logic [CRC_LEN_W-1:0]    crc_len;
    logic [CRC_MAX-1:0]      crc_poly;
    logic [SIGN_W-1:0]       sign_count;
    logic [ITER_W-1:0]       iter_limit;
    logic                    esd_en;
    logic [ITER_W-1:0]       esd_start;
    logic [ESD_THRESH_W-1:0] esd_threshold;
    logic [AXI_ADDR_W-1:0]   out_addr;
  } dec_job_t;

  // A decoded job on its way to the output stage
  typedef struct packed {
    logic [K_W-1:0]        k;
    logic [K_W-1:0]        f;
    logic [AXI_ADDR_W-1:0] out_addr;
    status_e               status;
    logic                  has_buf;     // an output buffer is owned and must be read out
    logic                  hd_buf;
    stop_reason_e          stop;
    crc_result_e           crc;
    logic [HALF_W-1:0]     half_iters;
  } out_job_t;

  // A finished job waiting for its slot in the completion queue
  typedef struct packed {
    job_info_t         info;
    status_e           status;
    stop_reason_e      stop;
    crc_result_e       crc;
    logic [HALF_W-1:0] half_iters;
    logic              sb_invalid;
    logic              halt;
  } report_t;

  // RAM wrapper enables of one cycle, one bit per wrapper, for the access counters
  typedef struct packed {
    logic [BANK_WRAPPERS-1:0] llr_rd;       // word 1 of banks 0..3, then word 2, either set
    logic [BANK_WRAPPERS-1:0] llr_wr;
    logic [BANK_WRAPPERS-1:0] extr_rd;      // even and odd half of each extrinsic bank
    logic [BANK_WRAPPERS-1:0] extr_wr;
    logic [LANES-1:0]         metric_rd;    // one forward-metric array per engine
    logic [LANES-1:0]         metric_wr;
    logic [LANES-1:0]         decided_rd;
    logic [LANES-1:0]         decided_wr;
    logic [LANES-1:0]         boundary_rd;
    logic [LANES-1:0]         boundary_wr;
    logic [LANES-1:0]         hard_wr;      // bank of the hard-decision buffer being written
    logic                     sweep_rd;     // CRC sweep
    logic                     out_rd;       // decoded-bit read-out
  } acc_events_t;

  // Positions of the sub-block interleaver, 32 ceil((K + 4) / 32)
  function automatic logic [K_W:0] kpi_of(input logic [K_W-1:0] k);
    logic [K_W:0] padded;
    padded = (K_W + 1)'(k) + (K_W + 1)'(TAIL_BITS + SUBBLOCK_COLS - 1);
    return padded & ~(K_W + 1)'(SUBBLOCK_COLS - 1);
  endfunction

  // Load cycles: the reads at eight bytes a cycle or the column drain of the walk, which
  // takes four systematic and eight parity values a cycle. A HARQ job also reads its stored
  // soft buffer, and a job whose E passes Ncb reads back about E bytes more for its further
  // walks, which the learned margin refines.
  function automatic logic [LEFT_W-1:0] load_estimate(input logic [K_W-1:0] k,
                                                      input logic [CB_W-1:0] e,
                                                      input logic [CB_W-1:0] ncb, input logic harq);
    logic [LEFT_W-1:0] bytes;
    logic [LEFT_W-1:0] reads;
    logic [LEFT_W-1:0] walk;
    bytes = LEFT_W'(e);
    if (harq) begin
      bytes = bytes + LEFT_W'(ncb);
    end
    if (e > ncb) begin
      bytes = bytes + LEFT_W'(e);
    end
    reads = bytes >> LOAD_RATE_SHIFT;
    walk  = LEFT_W'(kpi_of(k) >> LOAD_RATE_SHIFT) + LEFT_W'(ncb >> LOAD_RATE_SHIFT);
    return ((reads > walk) ? reads : walk) + LEFT_W'(LOAD_OVERHEAD);
  endfunction

  // A report with no decoder result
  function automatic report_t error_report(input job_info_t info, input status_e status,
                                           input logic damaged);
    report_t report;
    report.info       = info;
    report.status     = status;
    report.stop       = STOP_NONE;
    report.crc        = CRC_NOT_CHECKED;
    report.half_iters = '0;
    report.sb_invalid = damaged;
    report.halt       = damaged;
    return report;
  endfunction

endpackage
