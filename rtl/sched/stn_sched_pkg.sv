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

  // What the report of a job needs from every stage it passes
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [31:0]       tag;
    logic              irq;
    logic              fetched;  // the first LLR read request was issued
    logic [31:0]       start;    // cycle stamp of that request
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
    logic [31:0]             out_addr;
  } dec_job_t;

  // A decoded job on its way to the output stage
  typedef struct packed {
    logic [K_W-1:0]    k;
    logic [K_W-1:0]    f;
    logic [31:0]       out_addr;
    status_e           status;
    logic              has_buf;     // an output buffer is owned and must be read out
    logic              hd_buf;
    stop_reason_e      stop;
    crc_result_e       crc;
    logic [HALF_W-1:0] half_iters;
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
    logic [2*LANES-1:0] llr_rd;       // word 1 of banks 0..3, then word 2, either set
    logic [2*LANES-1:0] llr_wr;
    logic [2*LANES-1:0] extr_rd;      // even and odd half of each extrinsic bank
    logic [2*LANES-1:0] extr_wr;
    logic [LANES-1:0]   metric_rd;    // one forward-metric array per engine
    logic [LANES-1:0]   metric_wr;
    logic [LANES-1:0]   decided_rd;
    logic [LANES-1:0]   decided_wr;
    logic [LANES-1:0]   boundary_rd;
    logic [LANES-1:0]   boundary_wr;
    logic [LANES-1:0]   hard_wr;      // bank of the hard-decision buffer being written
    logic               sweep_rd;     // CRC sweep
    logic               out_rd;       // decoded-bit read-out
  } acc_events_t;

  // Positions of the sub-block interleaver, 32 ceil((K + 4) / 32)
  function automatic logic [K_W:0] kpi_of(input logic [K_W-1:0] k);
    logic [K_W:0] padded;
    padded = (K_W + 1)'(k) + (K_W + 1)'(4 + SUBBLOCK_COLS - 1);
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
    reads = bytes >> 3;
    walk  = LEFT_W'(kpi_of(k) >> 3) + LEFT_W'(ncb >> 3);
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
