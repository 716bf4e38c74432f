// Decode stage with the ports of stn_sched_decode that holds each job for a free time.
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
    output logic                                     o_stop_hd_valid,
    output logic                                     o_stop_hd_buf,
    output logic         [    ROW_W-1:0]             o_stop_hd_row,
    output logic         [    LANES-1:0][BANK_W-1:0] o_stop_hd_bank,
    output logic         [    LANES-1:0]             o_stop_hd_bit,
    output logic         [    LANES-1:0]             o_stop_hd_changed,
    input  logic         [          1:0]             i_stop_buf_free,
    output logic                                     o_stop_alloc,
    output logic                                     o_stop_alloc_buf,
    output logic                                     o_stop_abort_done,
    output logic                                     o_stop_abort_buf,
    output logic                                     o_stop_hi_done,
    output logic                                     o_stop_hi_buf,
    output logic         [   HALF_W-1:0]             o_stop_hi_h,
    output logic         [      K_W-1:0]             o_stop_k,
    output logic         [      K_W-1:0]             o_stop_f,
    output logic         [CRC_LEN_W-1:0]             o_stop_crc_len,
    output logic         [  CRC_MAX-1:0]             o_stop_crc_poly,
    output logic                                     o_stop_crc_stop,
    output logic         [   SIGN_W-1:0]             o_stop_sign_count,
    output logic         [   ITER_W-1:0]             o_stop_iter_limit,
    input  logic                                     i_stop_verdict_valid,
    input  logic         [   HALF_W-1:0]             i_stop_verdict_h,
    input  logic                                     i_stop_verdict_buf,
    input  stop_reason_e                             i_stop_verdict_stop,
    input  crc_result_e                              i_stop_verdict_crc,
    input  logic                                     i_stop_sign_due,

    // DECODED JOB TOWARD THE OUTPUT STAGE
    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_job_t  o_out_job,
    output job_info_t o_out_info
);

  // A taken job runs for 1 to RUN_MAX cycles, in which the busy flag and the
  // cycles left are free, and then waits for the output stage with a free
  // result. A job that ends with STATUS_OK always owns an output buffer.
  localparam int unsigned RUN_MAX = 4;
  localparam int unsigned COUNT_W = 3;

  typedef enum logic [1:0] {
    FREE_IDLE,
    FREE_RUN,
    FREE_HANDOFF
  } free_state_e;

  (* anyseq *) logic finish_choice;
  (* anyseq *) logic busy_choice;
  (* anyseq *) logic [LEFT_W-1:0] left_choice;
  (* anyseq *) logic fault_choice;
  (* anyseq *) out_job_t result_choice;

  free_state_e state_r;
  logic [COUNT_W-1:0] count_r;
  logic set_r;
  dec_job_t job_r;
  job_info_t info_r;
  out_job_t result_r;
  logic take;
  logic finish;

  assign take   = i_job_valid && o_job_ready;
  assign finish = (state_r == FREE_RUN) && (finish_choice || count_r == COUNT_W'(RUN_MAX - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FREE_IDLE;
      set_r   <= 1'b0;
    end else begin
      unique case (state_r)
        FREE_IDLE: begin
          if (take) begin
            state_r <= FREE_RUN;
            set_r   <= i_set;
          end
        end
        FREE_RUN: begin
          if (finish) begin
            state_r <= FREE_HANDOFF;
          end
        end
        FREE_HANDOFF: begin
          if (i_out_ready) begin
            state_r <= FREE_IDLE;
          end
        end
        default: state_r <= FREE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      count_r <= '0;
      job_r   <= i_job;
      info_r  <= i_info;
    end else if (state_r == FREE_RUN) begin
      count_r <= count_r + 1'b1;
    end
    if (finish) begin
      result_r          <= result_choice;
      result_r.k        <= job_r.k;
      result_r.f        <= job_r.f;
      result_r.out_addr <= job_r.out_addr;
      result_r.status   <= fault_choice ? STATUS_COLLISION : STATUS_OK;
      result_r.has_buf  <= fault_choice ? result_choice.has_buf : 1'b1;
    end
  end

  // PROGRESS TOWARD THE LOAD STAGE
  assign o_busy = (state_r == FREE_RUN) && busy_choice;
  assign o_left = left_choice;
  assign o_set = set_r;
  assign o_job_ready = i_rst_n && (state_r == FREE_IDLE);

  // OUTPUT STAGE
  assign o_out_valid = (state_r == FREE_HANDOFF);
  assign o_out_job = result_r;
  assign o_out_info = info_r;

  // UNITS OF THE DECODE STAGE, IDLE
  assign o_qpp_setup = 1'b0;
  assign o_qpp_k = '0;
  assign o_qpp_f1 = '0;
  assign o_qpp_f2 = '0;
  assign o_qpp_interleave = 1'b0;
  assign o_qpp_fwd_start = 1'b0;
  assign o_qpp_fwd_step = 1'b0;
  assign o_qpp_bwd_start = 1'b0;
  assign o_qpp_bwd_step = 1'b0;
  assign o_llr_dec_set = set_r;
  assign o_llr_rd_valid = 1'b0;
  assign o_llr_rd_interleave = 1'b0;
  assign o_llr_rd_row = '0;
  assign o_llr_rd_row_nat = '0;
  assign o_llr_rd_bank = '0;
  assign o_llr_wr_valid = 1'b0;
  assign o_llr_wr_row = '0;
  assign o_llr_wr_bank = '0;
  assign o_llr_wr_data = '0;
  assign o_siso_clk_en = 1'b0;
  assign o_siso_mode = dec_mode_e'(1'b0);
  assign o_siso_scale = '0;
  assign o_siso_seg_len = '0;
  assign o_siso_start = 1'b0;
  assign o_siso_dec = 1'b0;
  assign o_siso_first_job = 1'b0;
  assign o_siso_first_dec = 1'b0;
  assign o_siso_abort = 1'b0;
  assign o_siso_in_valid = 1'b0;
  assign o_siso_esd_thresh = '0;
  assign o_siso_esd_decide = 1'b0;
  assign o_siso_esd_read = 1'b0;
  assign o_stop_hd_valid = 1'b0;
  assign o_stop_hd_buf = 1'b0;
  assign o_stop_hd_row = '0;
  assign o_stop_hd_bank = '0;
  assign o_stop_hd_bit = '0;
  assign o_stop_hd_changed = '0;
  assign o_stop_alloc = 1'b0;
  assign o_stop_alloc_buf = 1'b0;
  assign o_stop_abort_done = 1'b0;
  assign o_stop_abort_buf = 1'b0;
  assign o_stop_hi_done = 1'b0;
  assign o_stop_hi_buf = 1'b0;
  assign o_stop_hi_h = '0;
  assign o_stop_k = '0;
  assign o_stop_f = '0;
  assign o_stop_crc_len = '0;
  assign o_stop_crc_poly = '0;
  assign o_stop_crc_stop = 1'b0;
  assign o_stop_sign_count = '0;
  assign o_stop_iter_limit = '0;

endmodule
