// Job scheduler: dispatch, load, decode and output stages and the job reports.
module stn_sched
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DESCRIPTOR RING AND COMPLETIONS
    input  logic               i_desc_valid,
    output logic               o_desc_ready,
    input  desc_t              i_desc,
    input  logic  [SLOT_W-1:0] i_desc_slot,
    output logic               o_cmpl_valid,
    input  logic               i_cmpl_ready,
    output cmpl_t              o_cmpl,
    output logic  [SLOT_W-1:0] o_cmpl_slot,

    // RATE RECOVERY
    output logic    o_ratedm_clk_en,
    output logic    o_load_start,
    output desc_t   o_load_desc,
    input  logic    i_load_done,
    input  status_e i_load_status,
    input  logic    i_load_ar_start,
    input  logic    i_load_busy,

    // COLUMN TABLE AND ENCODER
    input  logic    [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,
    output logic                                    o_enc_clk_en,
    output logic                                    o_enc_start,
    output desc_t                                   o_enc_desc,
    input  logic                                    i_enc_done,
    input  status_e                                 i_enc_status,
    input  logic                                    i_enc_ar_start,
    input  logic                                    i_enc_busy,

    // QPP GENERATOR
    output logic                           o_qpp_setup,
    output logic [    K_W-1:0]             o_qpp_k,
    output logic [QPP_F_W-1:0]             o_qpp_f1,
    output logic [QPP_F_W-1:0]             o_qpp_f2,
    input  logic                           i_qpp_setup_done,
    output logic                           o_qpp_interleave,
    output logic                           o_qpp_fwd_start,
    output logic                           o_qpp_fwd_step,
    input  logic [  ROW_W-1:0]             i_qpp_fwd_row,
    input  logic [  ROW_W-1:0]             i_qpp_fwd_row_nat,
    input  logic [  LANES-1:0][BANK_W-1:0] i_qpp_fwd_bank,
    output logic                           o_qpp_bwd_start,
    output logic                           o_qpp_bwd_step,
    input  logic [  ROW_W-1:0]             i_qpp_bwd_row,
    input  logic [  LANES-1:0][BANK_W-1:0] i_qpp_bwd_bank,
    input  logic                           i_qpp_collision,

    // LLR AND EXTRINSIC MEMORY
    output logic                               o_llr_load_set,
    output logic                               o_llr_dec_set,
    output logic                               o_llr_rd_valid,
    output logic                               o_llr_rd_interleave,
    output logic       [ROW_W-1:0]             o_llr_rd_row,
    output logic       [ROW_W-1:0]             o_llr_rd_row_nat,
    output logic       [LANES-1:0][BANK_W-1:0] o_llr_rd_bank,
    input  logic                               i_llr_rd_valid,
    output logic                               o_llr_wr_valid,
    output logic       [ROW_W-1:0]             o_llr_wr_row,
    output logic       [LANES-1:0][BANK_W-1:0] o_llr_wr_bank,
    output extr_word_t [LANES-1:0]             o_llr_wr_data,
    input  logic                               i_llr_wr_idle,
    input  logic                               i_llr_hold_overflow,

    // SISO ENGINES
    output logic      [  LANES-1:0] o_siso_clk_en,
    output dec_mode_e               o_siso_mode,
    output logic      [SCALE_W-1:0] o_siso_scale,
    output logic      [  SEG_W-1:0] o_siso_seg_len,
    output logic                    o_siso_start,
    output logic                    o_siso_dec,
    output logic                    o_siso_first_job,
    output logic                    o_siso_first_dec,
    output logic                    o_siso_abort,
    output logic                    o_siso_in_valid,
    input  logic      [  LANES-1:0] i_siso_out_valid,
    input  siso_out_t [  LANES-1:0] i_siso_out,
    input  logic      [  LANES-1:0] i_siso_done,

    // EARLY STATE DECISION OF THE HALF-ITERATION
    output logic [ESD_THRESH_W-1:0] o_siso_esd_thresh,
    output logic                    o_siso_esd_decide,
    output logic                    o_siso_esd_read,

    // STOPPING UNIT
    output logic                                        o_stop_hd_valid,
    output logic                                        o_stop_hd_buf,
    output logic         [       ROW_W-1:0]             o_stop_hd_row,
    output logic         [       LANES-1:0][BANK_W-1:0] o_stop_hd_bank,
    output logic         [       LANES-1:0]             o_stop_hd_bit,
    output logic         [       LANES-1:0]             o_stop_hd_changed,
    input  logic         [HARD_BUFFERS-1:0]             i_stop_buf_free,
    output logic                                        o_stop_alloc,
    output logic                                        o_stop_alloc_buf,
    output logic                                        o_stop_abort_done,
    output logic                                        o_stop_abort_buf,
    output logic                                        o_stop_hi_done,
    output logic                                        o_stop_hi_buf,
    output logic         [      HALF_W-1:0]             o_stop_hi_h,
    output logic         [         K_W-1:0]             o_stop_k,
    output logic         [         K_W-1:0]             o_stop_f,
    output logic         [   CRC_LEN_W-1:0]             o_stop_crc_len,
    output logic         [     CRC_MAX-1:0]             o_stop_crc_poly,
    output logic                                        o_stop_crc_stop,
    output logic         [      SIGN_W-1:0]             o_stop_sign_count,
    output logic         [      ITER_W-1:0]             o_stop_iter_limit,
    input  logic                                        i_stop_verdict_valid,
    input  logic         [      HALF_W-1:0]             i_stop_verdict_h,
    input  logic                                        i_stop_verdict_buf,
    input  stop_reason_e                                i_stop_verdict_stop,
    input  crc_result_e                                 i_stop_verdict_crc,
    input  logic                                        i_stop_sign_due,
    output logic                                        o_stop_out_start,
    output logic                                        o_stop_out_buf,
    output logic         [         K_W-1:0]             o_stop_out_k,
    output logic         [         K_W-1:0]             o_stop_out_f,
    input  logic                                        i_stop_out_valid,
    output logic                                        o_stop_out_ready,
    input  logic         [  AXI_DATA_W-1:0]             i_stop_out_data,
    input  logic                                        i_stop_out_last,
    input  logic                                        i_stop_out_done,

    // DECODED-BIT WRITE STREAM
    output logic                   o_dec_cmd_valid,
    input  logic                   i_dec_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_dec_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_dec_cmd_bytes,
    output logic                   o_dec_valid,
    input  logic                   i_dec_ready,
    output logic [ AXI_DATA_W-1:0] o_dec_data,
    input  logic                   i_dec_done,
    input  logic                   i_dec_err,

    // RAM WRAPPER ENABLES FOR THE ACCESS COUNTERS
    input acc_events_t i_acc
);

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SOURCE_OUTPUT = 0;
  localparam int unsigned SOURCE_LOAD = 1;
  localparam int unsigned SOURCE_DISPATCH = 2;
  localparam int unsigned SOURCE_ENCODE = 3;
  localparam int unsigned POST_DELAY = 3;  // report grant to the first cycle CQ_PI counts it

  // CYCLE COUNT
  logic [CYCLE_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // STAGE LINKS
  logic hold;
  logic disp_job_valid;
  logic disp_job_ready;
  desc_t disp_job;
  logic [SLOT_W-1:0] disp_job_slot;
  logic checked_valid;
  logic checked_ready;
  logic enc_job_ready;
  logic load_halt_risk;
  logic loaded_valid;
  logic loaded_ready;
  dec_job_t loaded_job;
  job_info_t loaded_info;
  logic loaded_set;
  logic decode_busy;
  logic [LEFT_W-1:0] decode_left;
  logic decode_set;
  logic decoded_valid;
  logic decoded_ready;
  out_job_t decoded_job;
  job_info_t decoded_info;
  logic siso_clk_en;
  logic [SOURCES-1:0] report_valid;
  logic [SOURCES-1:0] report_ready;
  report_t [SOURCES-1:0] report;

  // DISPATCH
  stn_sched_dispatch u_dispatch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (o_desc_ready),
      .i_desc        (i_desc),
      .i_desc_slot   (i_desc_slot),
      .i_hold        (hold),
      .i_perm        (i_perm),
      .o_job_valid   (checked_valid),
      .i_job_ready   (checked_ready),
      .o_job         (disp_job),
      .o_job_slot    (disp_job_slot),
      .o_report_valid(report_valid[SOURCE_DISPATCH]),
      .i_report_ready(report_ready[SOURCE_DISPATCH]),
      .o_report      (report[SOURCE_DISPATCH])
  );

  // Encode jobs go to the encoder, so disp_job_valid offers decode jobs to the load stage only
  assign disp_job_valid = checked_valid && (disp_job.job_type == JOB_DECODE);
  assign checked_ready  = (disp_job.job_type == JOB_ENCODE) ? enc_job_ready : disp_job_ready;

  // ENCODE
  stn_sched_encode u_encode (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (checked_valid && (disp_job.job_type == JOB_ENCODE)),
      .o_job_ready   (enc_job_ready),
      .i_job         (disp_job),
      .i_job_slot    (disp_job_slot),
      .i_now         (now_r),
      .o_start       (o_enc_start),
      .o_desc        (o_enc_desc),
      .i_done        (i_enc_done),
      .i_status      (i_enc_status),
      .i_ar_start    (i_enc_ar_start),
      .i_busy        (i_enc_busy),
      .o_clk_en      (o_enc_clk_en),
      .o_report_valid(report_valid[SOURCE_ENCODE]),
      .i_report_ready(report_ready[SOURCE_ENCODE]),
      .o_report      (report[SOURCE_ENCODE])
  );

  // LOAD
  stn_sched_load u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (disp_job_valid),
      .o_job_ready   (disp_job_ready),
      .i_job         (disp_job),
      .i_job_slot    (disp_job_slot),
      .i_decode_busy (decode_busy),
      .i_decode_left (decode_left),
      .i_decode_set  (decode_set),
      .i_now         (now_r),
      .o_start       (o_load_start),
      .o_desc        (o_load_desc),
      .o_set         (o_llr_load_set),
      .i_done        (i_load_done),
      .i_status      (i_load_status),
      .i_ar_start    (i_load_ar_start),
      .i_busy        (i_load_busy),
      .o_clk_en      (o_ratedm_clk_en),
      .o_loaded_valid(loaded_valid),
      .i_loaded_ready(loaded_ready),
      .o_loaded_job  (loaded_job),
      .o_loaded_info (loaded_info),
      .o_loaded_set  (loaded_set),
      .o_report_valid(report_valid[SOURCE_LOAD]),
      .i_report_ready(report_ready[SOURCE_LOAD]),
      .o_report      (report[SOURCE_LOAD]),
      .o_halt_risk   (load_halt_risk)
  );

  // DECODE
  stn_sched_decode u_decode (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (loaded_valid),
      .o_job_ready         (loaded_ready),
      .i_job               (loaded_job),
      .i_info              (loaded_info),
      .i_set               (loaded_set),
      .o_busy              (decode_busy),
      .o_left              (decode_left),
      .o_set               (decode_set),
      .o_qpp_setup         (o_qpp_setup),
      .o_qpp_k             (o_qpp_k),
      .o_qpp_f1            (o_qpp_f1),
      .o_qpp_f2            (o_qpp_f2),
      .i_qpp_setup_done    (i_qpp_setup_done),
      .o_qpp_interleave    (o_qpp_interleave),
      .o_qpp_fwd_start     (o_qpp_fwd_start),
      .o_qpp_fwd_step      (o_qpp_fwd_step),
      .i_qpp_fwd_row       (i_qpp_fwd_row),
      .i_qpp_fwd_row_nat   (i_qpp_fwd_row_nat),
      .i_qpp_fwd_bank      (i_qpp_fwd_bank),
      .o_qpp_bwd_start     (o_qpp_bwd_start),
      .o_qpp_bwd_step      (o_qpp_bwd_step),
      .i_qpp_bwd_row       (i_qpp_bwd_row),
      .i_qpp_bwd_bank      (i_qpp_bwd_bank),
      .i_qpp_collision     (i_qpp_collision),
      .o_llr_dec_set       (o_llr_dec_set),
      .o_llr_rd_valid      (o_llr_rd_valid),
      .o_llr_rd_interleave (o_llr_rd_interleave),
      .o_llr_rd_row        (o_llr_rd_row),
      .o_llr_rd_row_nat    (o_llr_rd_row_nat),
      .o_llr_rd_bank       (o_llr_rd_bank),
      .i_llr_rd_valid      (i_llr_rd_valid),
      .o_llr_wr_valid      (o_llr_wr_valid),
      .o_llr_wr_row        (o_llr_wr_row),
      .o_llr_wr_bank       (o_llr_wr_bank),
      .o_llr_wr_data       (o_llr_wr_data),
      .i_llr_wr_idle       (i_llr_wr_idle),
      .i_llr_hold_overflow (i_llr_hold_overflow),
      .o_siso_clk_en       (siso_clk_en),
      .o_siso_mode         (o_siso_mode),
      .o_siso_scale        (o_siso_scale),
      .o_siso_seg_len      (o_siso_seg_len),
      .o_siso_start        (o_siso_start),
      .o_siso_dec          (o_siso_dec),
      .o_siso_first_job    (o_siso_first_job),
      .o_siso_first_dec    (o_siso_first_dec),
      .o_siso_esd_thresh   (o_siso_esd_thresh),
      .o_siso_esd_decide   (o_siso_esd_decide),
      .o_siso_esd_read     (o_siso_esd_read),
      .o_siso_abort        (o_siso_abort),
      .o_siso_in_valid     (o_siso_in_valid),
      .i_siso_out_valid    (i_siso_out_valid),
      .i_siso_out          (i_siso_out),
      .i_siso_done         (i_siso_done),
      .o_stop_hd_valid     (o_stop_hd_valid),
      .o_stop_hd_buf       (o_stop_hd_buf),
      .o_stop_hd_row       (o_stop_hd_row),
      .o_stop_hd_bank      (o_stop_hd_bank),
      .o_stop_hd_bit       (o_stop_hd_bit),
      .o_stop_hd_changed   (o_stop_hd_changed),
      .i_stop_buf_free     (i_stop_buf_free),
      .o_stop_alloc        (o_stop_alloc),
      .o_stop_alloc_buf    (o_stop_alloc_buf),
      .o_stop_abort_done   (o_stop_abort_done),
      .o_stop_abort_buf    (o_stop_abort_buf),
      .o_stop_hi_done      (o_stop_hi_done),
      .o_stop_hi_buf       (o_stop_hi_buf),
      .o_stop_hi_h         (o_stop_hi_h),
      .o_stop_k            (o_stop_k),
      .o_stop_f            (o_stop_f),
      .o_stop_crc_len      (o_stop_crc_len),
      .o_stop_crc_poly     (o_stop_crc_poly),
      .o_stop_crc_stop     (o_stop_crc_stop),
      .o_stop_sign_count   (o_stop_sign_count),
      .o_stop_iter_limit   (o_stop_iter_limit),
      .i_stop_verdict_valid(i_stop_verdict_valid),
      .i_stop_verdict_h    (i_stop_verdict_h),
      .i_stop_verdict_buf  (i_stop_verdict_buf),
      .i_stop_verdict_stop (i_stop_verdict_stop),
      .i_stop_verdict_crc  (i_stop_verdict_crc),
      .i_stop_sign_due     (i_stop_sign_due),
      .o_out_valid         (decoded_valid),
      .i_out_ready         (decoded_ready),
      .o_out_job           (decoded_job),
      .o_out_info          (decoded_info)
  );

  // The four engines run in lockstep on one enable, one gate each
  assign o_siso_clk_en = {LANES{siso_clk_en}};

  // OUTPUT
  stn_sched_output u_output (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (decoded_valid),
      .o_job_ready     (decoded_ready),
      .i_job           (decoded_job),
      .i_info          (decoded_info),
      .o_stop_out_start(o_stop_out_start),
      .o_stop_out_buf  (o_stop_out_buf),
      .o_stop_out_k    (o_stop_out_k),
      .o_stop_out_f    (o_stop_out_f),
      .i_stop_out_valid(i_stop_out_valid),
      .o_stop_out_ready(o_stop_out_ready),
      .i_stop_out_data (i_stop_out_data),
      .i_stop_out_last (i_stop_out_last),
      .i_stop_out_done (i_stop_out_done),
      .o_dec_cmd_valid (o_dec_cmd_valid),
      .i_dec_cmd_ready (i_dec_cmd_ready),
      .o_dec_cmd_addr  (o_dec_cmd_addr),
      .o_dec_cmd_bytes (o_dec_cmd_bytes),
      .o_dec_valid     (o_dec_valid),
      .i_dec_ready     (i_dec_ready),
      .o_dec_data      (o_dec_data),
      .i_dec_done      (i_dec_done),
      .i_dec_err       (i_dec_err),
      .o_report_valid  (report_valid[SOURCE_OUTPUT]),
      .i_report_ready  (report_ready[SOURCE_OUTPUT]),
      .o_report        (report[SOURCE_OUTPUT])
  );

  // REPORTS
  // One report a cycle, held in a register, the lowest source first
  logic report_valid_r;
  report_t report_r;
  logic [CYCLE_W-1:0] cycles_r;
  logic report_load;
  logic [SOURCES-1:0] grant;

  assign report_load = !report_valid_r || i_cmpl_ready;

  always_comb begin
    grant = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (report_valid[s] && grant == '0) begin
        grant[s] = report_load;
      end
    end
  end

  assign report_ready = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
      report_r       <= '0;
      cycles_r       <= '0;
    end else begin
      if (report_load) begin
        report_valid_r <= |grant;
      end
      // The count is taken at the grant, POST_DELAY cycles before stn_csr posts the report of
      // an oldest job, so it ends in the cycle before the o_irq rise that the posting causes
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (grant[s]) begin
          report_r <= report[s];
          cycles_r <= report[s].info.fetched ?
              now_r - report[s].info.start + CYCLE_W'(POST_DELAY) : '0;
        end
      end
    end
  end

  assign o_cmpl_valid = report_valid_r;
  assign o_cmpl_slot  = report_r.info.slot;

  // ACCESS COUNTERS
  // Only a job that leaves the output stage without error reports its counts
  logic [ACC_COUNTERS-1:0][ACC_W-1:0] access;

  stn_sched_stats u_stats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_acc           (i_acc),
      .i_load_start    (o_load_start),
      .i_load_set      (o_llr_load_set),
      .i_decode_take   (loaded_valid && loaded_ready),
      .i_decode_set    (loaded_set),
      .i_decode_h_odd  (o_stop_hi_h[0]),
      .i_verdict_valid (i_stop_verdict_valid),
      .i_verdict_h_odd (i_stop_verdict_h[0]),
      .i_output_take   (decoded_valid && decoded_ready),
      .i_report_take   (report_load && (grant != '0)),
      .i_report_counted(grant[SOURCE_OUTPUT] && report[SOURCE_OUTPUT].status == STATUS_OK),
      .o_access        (access)
  );

  always_comb begin
    o_cmpl            = '0;
    o_cmpl.irq        = report_r.info.irq;
    o_cmpl.status     = report_r.status;
    o_cmpl.stop       = report_r.stop;
    o_cmpl.crc        = report_r.crc;
    o_cmpl.sb_invalid = report_r.sb_invalid;
    o_cmpl.halt       = report_r.halt;
    o_cmpl.half_iters = report_r.half_iters;
    o_cmpl.tag        = report_r.info.tag;
    o_cmpl.cycles     = cycles_r;
    o_cmpl.access     = access;
  end

  // HALT RULE
  // Nothing is taken from the ring while a job that could still halt dispatch is in flight
  // or while a halting report is offered, so no job passes a halt.
  assign hold = load_halt_risk || (report_valid_r && report_r.halt);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RING_SLOTS-1:0] in_flight_r;
  logic desc_accept;
  logic cmpl_taken;

  assign desc_accept = i_desc_valid && o_desc_ready;
  assign cmpl_taken  = o_cmpl_valid && i_cmpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      if (desc_accept) begin
        in_flight_r[i_desc_slot] <= 1'b1;
      end
      if (cmpl_taken) begin
        in_flight_r[o_cmpl_slot] <= 1'b0;
      end
    end
  end

  a_dispatch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_accept |-> !in_flight_r[i_desc_slot]);

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmpl_taken |-> in_flight_r[o_cmpl_slot] && !(desc_accept && i_desc_slot == o_cmpl_slot));

  a_no_accept_with_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(desc_accept && o_cmpl_valid && o_cmpl.halt));

  // Each report carries the tag, interrupt bit and kind of the job taken for its slot, and
  // only the newest job may halt dispatch
  logic [RING_SLOTS-1:0][TAG_W-1:0] taken_tag_r;
  logic [RING_SLOTS-1:0] taken_irq_r;
  logic [RING_SLOTS-1:0] taken_encode_r;
  logic [SLOT_W-1:0] newest_slot_r;
  logic report_encode_status;

  always_ff @(posedge i_clk) begin
    if (desc_accept) begin
      taken_tag_r[i_desc_slot]    <= i_desc.tag;
      taken_irq_r[i_desc_slot]    <= i_desc.irq;
      taken_encode_r[i_desc_slot] <= i_desc.job_type == JOB_ENCODE;
      newest_slot_r               <= i_desc_slot;
    end
  end

  assign report_encode_status = o_cmpl.status inside {STATUS_AXI_ENC_RD, STATUS_AXI_ENC_WR};

  a_report_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmpl_taken |-> o_cmpl.tag == taken_tag_r[o_cmpl_slot] &&
      o_cmpl.irq == taken_irq_r[o_cmpl_slot]);

  a_report_of_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmpl_taken |-> taken_encode_r[o_cmpl_slot] ?
      (report_encode_status || o_cmpl.status inside {STATUS_OK, STATUS_PARAM, STATUS_QPP}) :
      !report_encode_status);

  a_halt_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl_valid && o_cmpl.halt |-> o_cmpl_slot == newest_slot_r);

  a_halt_risk_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_halt_risk |-> loaded_info.slot == newest_slot_r);

  logic cmpl_wait;
  logic [$bits({o_cmpl, o_cmpl_slot})-1:0] cmpl_fields;

  assign cmpl_wait   = o_cmpl_valid && !i_cmpl_ready;
  assign cmpl_fields = {o_cmpl, o_cmpl_slot};

  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmpl_wait |=> o_cmpl_valid);

  a_report_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmpl_wait |=> $stable(cmpl_fields));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ratedm_clk_en && decode_busy) |-> (o_llr_load_set != o_llr_dec_set));

  // The set being loaded is never the set of the job that has entered the decode stage
  a_load_set_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ratedm_clk_en || loaded_valid) |-> (o_llr_load_set != o_llr_dec_set));

  // Owners of the hard-decision buffers, seen from the stopping-unit ports: the running
  // half-iteration, the half-iterations waiting for a verdict, and the output buffer claimed
  // by a stopping verdict until its read-out ends. Each buffer has at most one owner, and it
  // has one exactly when it is not free.
  localparam int unsigned SWEEP_ENTRIES = 2;
  localparam int unsigned OWNER_KINDS = 3;
  localparam int unsigned OWNER_RUN = 0;
  localparam int unsigned OWNER_SWEEP = 1;
  localparam int unsigned OWNER_OUTPUT = 2;

  logic [SWEEP_ENTRIES-1:0] sweep_valid_r;
  logic [SWEEP_ENTRIES-1:0] sweep_buf_r;
  logic [HARD_BUFFERS-1:0] claimed_r;
  logic verdict_stops;
  logic [HARD_BUFFERS-1:0][OWNER_KINDS-1:0] hard_owner;

  assign verdict_stops = i_stop_verdict_valid && (i_stop_verdict_stop != STOP_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_valid_r <= '0;
      claimed_r     <= '0;
    end else begin
      if (verdict_stops) begin
        sweep_valid_r <= '0;
      end else begin
        if (i_stop_verdict_valid) begin
          sweep_valid_r  <= {1'b0, sweep_valid_r[1]};
          sweep_buf_r[0] <= sweep_buf_r[1];
        end
        if (o_stop_hi_done) begin
          if (i_stop_verdict_valid ? !sweep_valid_r[1] : !sweep_valid_r[0]) begin
            sweep_valid_r[0] <= 1'b1;
            sweep_buf_r[0]   <= o_stop_hi_buf;
          end else begin
            sweep_valid_r[1] <= 1'b1;
            sweep_buf_r[1]   <= o_stop_hi_buf;
          end
        end
      end
      if (verdict_stops) begin
        claimed_r[i_stop_verdict_buf] <= 1'b1;
      end
      if (i_stop_out_done) begin
        claimed_r[o_stop_out_buf] <= 1'b0;
      end
    end
  end

  for (genvar b = 0; b < HARD_BUFFERS; b++) begin : g_hard_owner
    assign hard_owner[b][OWNER_RUN] = siso_clk_en && (o_stop_hd_buf == 1'(b));
    assign hard_owner[b][OWNER_SWEEP] = (sweep_valid_r[0] && sweep_buf_r[0] == 1'(b)) ||
        (sweep_valid_r[1] && sweep_buf_r[1] == 1'(b));
    assign hard_owner[b][OWNER_OUTPUT] = claimed_r[b];

    a_hard_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        hard_owner[b]
    ) && !(sweep_valid_r[0] && sweep_valid_r[1] && sweep_buf_r[0] == sweep_buf_r[1]));

    a_hard_free_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_stop_buf_free[b] |-> hard_owner[b] == '0);

    a_hard_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_stop_buf_free[b] |-> hard_owner[b] != '0);
  end

  a_hard_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stop_hd_valid |-> siso_clk_en);

  // Half-iteration from its allocation to its end or abort
  logic running_r;
  logic running_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else if (o_stop_alloc) begin
      running_r     <= 1'b1;
      running_buf_r <= o_stop_alloc_buf;
    end else if (o_stop_hi_done || o_stop_abort_done) begin
      running_r <= 1'b0;
    end
  end

  // releases by the owner
  a_abort_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stop_abort_done |-> running_r && running_buf_r == o_stop_abort_buf &&
      hard_owner[o_stop_abort_buf][OWNER_RUN]);

  a_verdict_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_verdict_valid |-> sweep_valid_r[0] && sweep_buf_r[0] == i_stop_verdict_buf);

  a_out_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_out_done |-> claimed_r[o_stop_out_buf]);

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_quiet_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      !report_valid_r && !running_r && hard_owner == '0 && i_stop_buf_free == '1);

  // At most one job in each stage, and a stage takes a job only when empty
  a_stage_slots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(disp_job_valid && loaded_valid && disp_job_slot == loaded_info.slot) &&
      !(loaded_valid && decoded_valid && loaded_info.slot == decoded_info.slot));
`endif

endmodule
