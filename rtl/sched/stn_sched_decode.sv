// Decode stage: half-iteration sequencer of the four SISO engines in lockstep.
module stn_sched_decode
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LOADED JOB
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  dec_job_t  i_job,
    input  job_info_t i_info,
    input  logic      i_set,

    // PROGRESS TOWARD THE LOAD STAGE
    output logic              o_busy,
    output logic [LEFT_W-1:0] o_left,
    output logic              o_set,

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
    output logic                    o_siso_clk_en,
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

    // DECODED JOB TOWARD THE OUTPUT STAGE
    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_job_t  o_out_job,
    output job_info_t o_out_info
);

  localparam int unsigned INFLIGHT_W = 3;  // LLR reads between request and data
  localparam int unsigned HI_EST_W = SEG_W + 1;
  localparam logic [SEG_W-1:0] LAST_LEFT = SEG_W'(1);  // one stage left to read or output
  localparam logic [HALF_W-1:0] FIRST_HALF = HALF_W'(1);
  localparam logic [HALF_W-1:0] FIRST_DEC_HALVES = HALF_W'(2);  // both decoders once

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_SETUP,
    DEC_ALLOC,
    DEC_START,
    DEC_RUN,
    DEC_WAIT,
    DEC_DRAIN,
    DEC_HANDOFF
  } dec_state_e;

  dec_state_e state_r;
  dec_state_e state_nxt;

  // JOB
  dec_job_t job_r;
  job_info_t info_r;
  logic set_r;
  logic [SEG_W-1:0] seg_len_r;  // W
  logic [HALF_W-1:0] limit_h_r;  // twice the iteration limit
  logic [HI_EST_W-1:0] hi_estimate_r;
  logic [K_W-1:0] sweep_estimate_r;  // the verdict of the last half-iteration
  logic setup_pulse_r;
  logic take;

  // HALF-ITERATION
  logic [HALF_W-1:0] h_r;
  logic buf_r;
  logic live_r;  // stages of the running half-iteration may enter the engines
  logic [SEG_W-1:0] rd_left_r;
  logic [SEG_W-1:0] out_left_r;
  logic siso_done_r;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic reading;
  logic out_fire;
  logic barrier;
  logic another;
  logic successor_r;  // the last finished half-iteration gets a successor
  logic buf_any;
  logic buf_pick;
  logic alloc;
  logic start;
  logic abort;
  logic abort_start;
  logic dec;

  // VERDICTS AND RESULT
  logic verdict_valid_r;
  logic [HALF_W-1:0] verdict_h_r;
  logic verdict_buf_r;
  stop_reason_e verdict_stop_r;
  crc_result_e verdict_crc_r;
  logic verdict_ends;
  logic [PENDING_W-1:0] pending_r;
  logic fault;
  logic fault_r;  // bank collision seen, the job ends with an error
  logic ending;
  status_e result_status_r;
  logic result_has_buf_r;
  logic result_buf_r;
  stop_reason_e result_stop_r;
  crc_result_e result_crc_r;
  logic [HALF_W-1:0] result_h_r;

  // WRITE STAGE
  logic wr_valid_r;
  logic wr_drained_r;  // no extrinsic held or written in stn_llrmem
  logic [ROW_W-1:0] wr_row_r;
  logic [LANES-1:0][BANK_W-1:0] wr_bank_r;
  siso_out_t [LANES-1:0] wr_out_r;
  logic wr_go;

  // LOAD ESTIMATE
  logic [LEFT_W-1:0] left_r;
  logic [HALF_W-1:0] halves_left;
  logic [LEFT_W-1:0] left_product;
  logic clk_en_r;

  assign take = i_job_valid && o_job_ready;
  assign dec = !h_r[0];

  // EVENTS
  assign verdict_ends = verdict_valid_r && (verdict_stop_r != STOP_NONE);
  assign fault = i_qpp_collision || i_llr_hold_overflow;
  // A fault ends the half-iteration from its register, a cycle after it is seen. Taken straight
  // from the inputs, the fault flags of stn_qpp and stn_llrmem would start a path through this
  // unit and stn_stop and back again that one period cannot hold.
  assign ending = verdict_ends || fault_r;

  assign reading = (state_r == DEC_RUN) && live_r && (rd_left_r != '0);
  assign out_fire = live_r && i_siso_out_valid[0];
  assign barrier = (state_r == DEC_RUN) && (rd_left_r == '0) && (out_left_r == '0) &&
      siso_done_r && !wr_valid_r && wr_drained_r && (inflight_r == '0);
  // A half-iteration that the sign rule will end gets no successor, which would only be dropped.
  // The answer of stn_stop is registered at the barrier and acts in the allocation cycle after
  // it. Taken straight into the allocation, it would start a path through this unit, stn_stop
  // and back again, which one period cannot hold.
  assign another = (h_r != limit_h_r) && !i_stop_sign_due;

  assign buf_any = |i_stop_buf_free;
  assign buf_pick = !i_stop_buf_free[0];

  // A half-iteration either ends at the barrier or is aborted, never both
  assign abort = (state_r == DEC_RUN) && ending;
  assign abort_start = (state_r == DEC_START) && ending;
  assign start = (state_r == DEC_START) && !ending;
  assign alloc = buf_any && !ending && (state_r == DEC_ALLOC) && successor_r;

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      DEC_IDLE: begin
        if (take) begin
          state_nxt = DEC_SETUP;
        end
      end
      DEC_SETUP: begin
        if (i_qpp_setup_done) begin
          state_nxt = DEC_ALLOC;
        end
      end
      DEC_ALLOC: begin
        if (ending) begin
          state_nxt = DEC_DRAIN;
        end else if (!successor_r) begin
          state_nxt = DEC_WAIT;
        end else if (alloc) begin
          state_nxt = DEC_START;
        end
      end
      DEC_START: begin
        state_nxt = ending ? DEC_DRAIN : DEC_RUN;
      end
      DEC_RUN: begin
        if (ending) begin
          state_nxt = DEC_DRAIN;
        end else if (barrier) begin
          state_nxt = DEC_ALLOC;
        end
      end
      DEC_WAIT: begin
        if (ending) begin
          state_nxt = DEC_DRAIN;
        end
      end
      DEC_DRAIN: begin
        if ((inflight_r == '0) && i_llr_wr_idle && !wr_valid_r && (pending_r == '0) &&
            !verdict_valid_r) begin
          state_nxt = DEC_HANDOFF;
        end
      end
      DEC_HANDOFF: begin
        if (i_out_ready) begin
          state_nxt = DEC_IDLE;
        end
      end
      default: state_nxt = DEC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= DEC_IDLE;
      set_r         <= 1'b0;
      setup_pulse_r <= 1'b0;
      h_r           <= '0;
      buf_r         <= 1'b0;
      live_r        <= 1'b0;
      rd_left_r     <= '0;
      out_left_r    <= '0;
      siso_done_r   <= 1'b0;
      inflight_r    <= '0;
      pending_r     <= '0;
      fault_r       <= 1'b0;
      successor_r   <= 1'b0;
      clk_en_r      <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      setup_pulse_r <= take;
      clk_en_r      <= (state_nxt == DEC_START) || (state_nxt == DEC_RUN);

      if (take) begin
        set_r   <= i_set;
        h_r     <= '0;
        fault_r <= 1'b0;
      end else if (state_r != DEC_IDLE && state_r != DEC_HANDOFF && fault) begin
        fault_r <= 1'b1;
      end

      if (take) begin
        successor_r <= 1'b1;
      end else if (barrier) begin
        successor_r <= another;
      end

      if (alloc) begin
        h_r   <= h_r + 1'b1;
        buf_r <= buf_pick;
      end

      if (start) begin
        live_r      <= 1'b1;
        rd_left_r   <= seg_len_r;
        out_left_r  <= seg_len_r;
        siso_done_r <= 1'b0;
      end else begin
        if (abort || barrier) begin
          live_r <= 1'b0;
        end
        if (reading && !abort) begin
          rd_left_r <= rd_left_r - 1'b1;
        end else if (abort) begin
          rd_left_r <= '0;
        end
        if (out_fire && !abort) begin
          out_left_r <= out_left_r - 1'b1;
        end
        if (i_siso_done[0]) begin
          siso_done_r <= 1'b1;
        end
      end

      inflight_r <= inflight_r + INFLIGHT_W'(o_llr_rd_valid) - INFLIGHT_W'(i_llr_rd_valid);

      // A stopping verdict empties the sweep queue of the stopping unit
      if (verdict_ends) begin
        pending_r <= '0;
      end else begin
        pending_r <= pending_r + PENDING_W'(o_stop_hi_done) - PENDING_W'(verdict_valid_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      job_r  <= i_job;
      info_r <= i_info;
    end
  end

  // Lengths and limits that sequence the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_len_r        <= '0;
      limit_h_r        <= '0;
      hi_estimate_r    <= '0;
      sweep_estimate_r <= '0;
    end else if (take) begin
      seg_len_r <= SEG_W'(i_job.k >> LANE_SHIFT);
      limit_h_r <= {i_job.iter_limit, 1'b0};
      hi_estimate_r <= HI_EST_W'(i_job.k >> LANE_SHIFT) + HI_EST_W'(HI_OVERHEAD);
      sweep_estimate_r <= (i_job.crc_len == '0) ? K_W'(SWEEP_OVERHEAD) :
          (i_job.k >> SWEEP_RATE_SHIFT) + K_W'(SWEEP_OVERHEAD);
    end
  end

  // VERDICTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= 1'b0;
      verdict_h_r     <= '0;
      verdict_buf_r   <= 1'b0;
      verdict_stop_r  <= STOP_NONE;
      verdict_crc_r   <= CRC_NOT_CHECKED;
    end else begin
      verdict_valid_r <= i_stop_verdict_valid;
      if (i_stop_verdict_valid) begin
        verdict_h_r    <= i_stop_verdict_h;
        verdict_buf_r  <= i_stop_verdict_buf;
        verdict_stop_r <= i_stop_verdict_stop;
        verdict_crc_r  <= i_stop_verdict_crc;
      end
    end
  end

  // RESULT
  // The stopping verdict names the output buffer. A fault keeps any buffer that a verdict has
  // already claimed, so that the output stage can release it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) begin
      result_status_r  <= STATUS_OK;
      result_has_buf_r <= 1'b0;
    end else begin
      if (verdict_ends && !result_has_buf_r) begin
        result_has_buf_r <= 1'b1;
      end
      if ((fault || fault_r) && state_r != DEC_IDLE && state_r != DEC_HANDOFF) begin
        result_status_r <= STATUS_COLLISION;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_buf_r  <= 1'b0;
      result_stop_r <= STOP_NONE;
      result_crc_r  <= CRC_NOT_CHECKED;
      result_h_r    <= '0;
    end else if (verdict_ends && !result_has_buf_r) begin
      result_buf_r  <= verdict_buf_r;
      result_stop_r <= verdict_stop_r;
      result_crc_r  <= verdict_crc_r;
      result_h_r    <= verdict_h_r;
    end
  end

  // LOAD ESTIMATE
  // Cycles until the verdict of the last half-iteration, anchored at each half-iteration
  assign halves_left  = (state_r == DEC_START) ? limit_h_r - h_r + 1'b1 : limit_h_r;
  assign left_product = LEFT_W'(halves_left) * LEFT_W'(hi_estimate_r) + LEFT_W'(sweep_estimate_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (state_r == DEC_SETUP || state_r == DEC_START) begin
      left_r <= left_product;
    end else if (left_r != '0) begin
      left_r <= left_r - 1'b1;
    end
  end

  assign o_busy = (state_r == DEC_SETUP) || (state_r == DEC_ALLOC) || (state_r == DEC_START) ||
      (state_r == DEC_RUN) || (state_r == DEC_WAIT);
  assign o_left = left_r;
  assign o_set = set_r;
  assign o_job_ready = i_rst_n && (state_r == DEC_IDLE);

  // QPP GENERATOR
  assign o_qpp_setup = setup_pulse_r;
  assign o_qpp_k = job_r.k;
  assign o_qpp_f1 = job_r.f1;
  assign o_qpp_f2 = job_r.f2;
  assign o_qpp_interleave = dec;
  assign o_qpp_fwd_start = start;
  assign o_qpp_fwd_step = reading && !abort && (rd_left_r != LAST_LEFT);
  assign o_qpp_bwd_start = start;
  assign o_qpp_bwd_step = out_fire && !abort && (out_left_r != LAST_LEFT);

  // LLR READS
  assign o_llr_dec_set = set_r;
  assign o_llr_rd_valid = reading && !abort;
  assign o_llr_rd_interleave = dec;
  assign o_llr_rd_row = i_qpp_fwd_row;
  assign o_llr_rd_row_nat = i_qpp_fwd_row_nat;
  assign o_llr_rd_bank = i_qpp_fwd_bank;

  // SISO ENGINES
  // Data of reads issued before an abort is dropped here
  assign o_siso_clk_en = clk_en_r || !i_rst_n;
  assign o_siso_mode = job_r.mode;
  assign o_siso_scale = job_r.ext_scale;
  assign o_siso_seg_len = seg_len_r;
  assign o_siso_start = start;
  assign o_siso_dec = dec;
  assign o_siso_first_job = (h_r == FIRST_HALF);
  assign o_siso_first_dec = (h_r <= FIRST_DEC_HALVES);

  // Decisions from h = 2S - 1 on, decided-state reads from h = 2S + 1 on
  logic [HALF_W:0] esd_h;
  logic [HALF_W:0] esd_twice_start;

  assign esd_h = (HALF_W + 1)'(h_r);
  assign esd_twice_start = (HALF_W + 1)'({job_r.esd_start, 1'b0});
  assign o_siso_esd_thresh = job_r.esd_threshold;
  assign o_siso_esd_decide = job_r.esd_en && (esd_h + 1'b1 >= esd_twice_start);
  assign o_siso_esd_read = job_r.esd_en && (esd_h >= esd_twice_start + 1'b1);
  assign o_siso_abort = abort;
  assign o_siso_in_valid = live_r && i_llr_rd_valid;

  // WRITE STAGE
  // Extrinsic and hard decision of one backward stage leave one cycle after the engines, at
  // the address the backward lanes give in the cycle of the output. The barrier takes the idle
  // flag of stn_llrmem from a register, with no write since, because straight from the port it
  // would make a path through this unit to o_stop_hi_done that leaves no room for the delay
  // cells of that output's hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      wr_drained_r <= 1'b0;
    end else begin
      wr_valid_r   <= out_fire && !abort;
      wr_drained_r <= i_llr_wr_idle && !wr_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_fire) begin
      wr_row_r  <= i_qpp_bwd_row;
      wr_bank_r <= i_qpp_bwd_bank;
      wr_out_r  <= i_siso_out;
    end
  end

  assign wr_go = wr_valid_r && !abort;
  assign o_llr_wr_valid = wr_go;
  assign o_llr_wr_row = wr_row_r;
  assign o_llr_wr_bank = wr_bank_r;
  assign o_stop_hd_valid = wr_go;
  assign o_stop_hd_buf = buf_r;
  assign o_stop_hd_row = wr_row_r;
  assign o_stop_hd_bank = wr_bank_r;

  for (genvar t = 0; t < LANES; t++) begin : g_lane
    assign o_llr_wr_data[t].decided = wr_out_r[t].decided;
    assign o_llr_wr_data[t].hard = wr_out_r[t].hard;
    assign o_llr_wr_data[t].extrinsic = wr_out_r[t].extrinsic;
    assign o_stop_hd_bit[t] = wr_out_r[t].hard;
    assign o_stop_hd_changed[t] = wr_out_r[t].changed;
  end

  // STOPPING UNIT
  assign o_stop_alloc = alloc;
  assign o_stop_alloc_buf = buf_pick;
  assign o_stop_abort_done = abort || abort_start;
  assign o_stop_abort_buf = buf_r;
  assign o_stop_hi_done = barrier && !ending;
  assign o_stop_hi_buf = buf_r;
  assign o_stop_hi_h = h_r;
  assign o_stop_k = job_r.k;
  assign o_stop_f = job_r.f;
  assign o_stop_crc_len = job_r.crc_len;
  assign o_stop_crc_poly = job_r.crc_poly;
  assign o_stop_crc_stop = job_r.crc_stop;
  assign o_stop_sign_count = job_r.sign_count;
  assign o_stop_iter_limit = job_r.iter_limit;

  // OUTPUT STAGE
  assign o_out_valid = (state_r == DEC_HANDOFF);
  assign o_out_job = '{
          k: job_r.k,
          f: job_r.f,
          out_addr: job_r.out_addr,
          status: result_status_r,
          has_buf: result_has_buf_r,
          hd_buf: result_buf_r,
          stop: result_stop_r,
          crc: result_crc_r,
          half_iters: result_h_r
      };
  assign o_out_info = info_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == DEC_IDLE);

  a_lockstep_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_siso_out_valid == '0) || (i_siso_out_valid == '1));

  a_lockstep_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_siso_done == '0) || (i_siso_done == '1));

  a_start_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> i_llr_wr_idle && !wr_valid_r && (inflight_r == '0));

  // The registered idle flag never lets a barrier pass an extrinsic still held in stn_llrmem
  a_barrier_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) barrier |-> i_llr_wr_idle);

  a_outputs_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_fire |-> (state_r == DEC_RUN) && (out_left_r != '0));

  a_stray_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_siso_out_valid[0] |-> live_r);

  // LLR reads are made and returned only for the job in the decode stage
  a_reads_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_llr_rd_valid || inflight_r != '0) |-> state_r inside {DEC_RUN, DEC_DRAIN});

  a_reads_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_rd_valid |-> (inflight_r != '0));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_stop_buf_free[buf_pick]);

  a_half_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> h_r <= limit_h_r);

  a_verdict_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_valid_r |-> (pending_r != '0));

  a_verdict_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict_valid_r |-> (verdict_h_r <= h_r) && (verdict_h_r != '0));

  a_clock_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DEC_START || state_r == DEC_RUN) |-> o_siso_clk_en);

  // The engines are clocked exactly while a half-iteration starts or runs, and only a running
  // half-iteration has live stages or writes
  a_clock_exactly_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_siso_clk_en == (state_r inside {DEC_START, DEC_RUN}));

  a_live_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r || wr_valid_r |-> state_r == DEC_RUN);

  // An output buffer is claimed only on the way out of the stage, and only a collision
  // ends a job without one
  a_result_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_has_buf_r && state_r != DEC_IDLE |-> state_r inside {DEC_DRAIN, DEC_HANDOFF});

  a_result_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> result_status_r == STATUS_COLLISION ||
      (result_status_r == STATUS_OK && result_has_buf_r));

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_idle_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      state_r == DEC_IDLE && !live_r && !clk_en_r && !wr_valid_r && inflight_r == '0 &&
      !i_llr_rd_valid && i_llr_wr_idle && pending_r == '0 && !verdict_valid_r);
`endif

endmodule
