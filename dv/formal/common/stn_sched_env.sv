// Formal environment of stn_sched: free rate recovery, encoder and decoded-bit stream around it.
module stn_sched_env
  import stn_pkg::*;
  import stn_sched_pkg::*;
#(
    parameter int unsigned UNIT_MAX      = 4,  // cycles a rate-recovery or encoder run may take
    parameter int unsigned HANDSHAKE_MAX = 2   // cycles READY or done of the stream may wait
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENVIRONMENT CHOICES
    input logic       i_load_finish,
    input logic [1:0] i_load_error,
    input logic       i_load_fetch,
    input logic       i_enc_finish,
    input logic [1:0] i_enc_error,
    input logic       i_enc_fetch,
    input logic       i_cmd_ready,
    input logic       i_dec_ready,
    input logic       i_write_finish,
    input logic       i_write_error,

    // DESCRIPTORS AND COMPLETIONS
    input  logic                                  i_desc_valid,
    output logic                                  o_desc_ready,
    input  desc_t                                 i_desc,
    input  logic  [       SLOT_W-1:0]             i_desc_slot,
    output logic                                  o_cmpl_valid,
    input  logic                                  i_cmpl_ready,
    output cmpl_t                                 o_cmpl,
    output logic  [       SLOT_W-1:0]             o_cmpl_slot,
    input  logic  [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,

    // QPP GENERATOR
    output logic               o_qpp_setup,
    output logic [    K_W-1:0] o_qpp_k,
    output logic [QPP_F_W-1:0] o_qpp_f1,
    output logic [QPP_F_W-1:0] o_qpp_f2,
    input  logic               i_qpp_setup_done,
    output logic               o_qpp_interleave,
    output logic               o_qpp_fwd_start,
    output logic               o_qpp_fwd_step,
    output logic               o_qpp_bwd_start,
    output logic               o_qpp_bwd_step,
    input  logic [ROW_W-1:0]             i_qpp_fwd_row,
    input  logic [ROW_W-1:0]             i_qpp_fwd_row_nat,
    input  logic [LANES-1:0][BANK_W-1:0] i_qpp_fwd_bank,
    input  logic [ROW_W-1:0]             i_qpp_bwd_row,
    input  logic [LANES-1:0][BANK_W-1:0] i_qpp_bwd_bank,
    input  logic               i_qpp_collision,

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
    output logic                                      o_stop_hd_valid,
    output logic                                      o_stop_hd_buf,
    output logic         [     ROW_W-1:0]             o_stop_hd_row,
    output logic         [     LANES-1:0][BANK_W-1:0] o_stop_hd_bank,
    output logic         [     LANES-1:0]             o_stop_hd_bit,
    output logic         [     LANES-1:0]             o_stop_hd_changed,
    input  logic         [           1:0]             i_stop_buf_free,
    output logic                                      o_stop_alloc,
    output logic                                      o_stop_alloc_buf,
    output logic                                      o_stop_abort_done,
    output logic                                      o_stop_abort_buf,
    output logic                                      o_stop_hi_done,
    output logic                                      o_stop_hi_buf,
    output logic         [    HALF_W-1:0]             o_stop_hi_h,
    output logic         [       K_W-1:0]             o_stop_k,
    output logic         [       K_W-1:0]             o_stop_f,
    output logic         [ CRC_LEN_W-1:0]             o_stop_crc_len,
    output logic         [   CRC_MAX-1:0]             o_stop_crc_poly,
    output logic                                      o_stop_crc_stop,
    output logic         [    SIGN_W-1:0]             o_stop_sign_count,
    output logic         [    ITER_W-1:0]             o_stop_iter_limit,
    input  logic                                      i_stop_verdict_valid,
    input  logic         [    HALF_W-1:0]             i_stop_verdict_h,
    input  logic                                      i_stop_verdict_buf,
    input  stop_reason_e                              i_stop_verdict_stop,
    input  crc_result_e                               i_stop_verdict_crc,
    input  logic                                      i_stop_sign_due,
    output logic                                      o_stop_out_start,
    output logic                                      o_stop_out_buf,
    output logic         [       K_W-1:0]             o_stop_out_k,
    output logic         [       K_W-1:0]             o_stop_out_f,
    input  logic                                      i_stop_out_valid,
    output logic                                      o_stop_out_ready,
    input  logic         [AXI_DATA_W-1:0]             i_stop_out_data,
    input  logic                                      i_stop_out_last,
    input  logic                                      i_stop_out_done
);

  // The wait counters start from initial values instead of a reset, which is allowed because
  // the environment is never synthesized
  localparam int unsigned WAIT_W = 3;

  // Rate recovery
  logic ratedm_clk_en;
  logic load_start;
  desc_t load_desc;
  logic load_done;
  status_e load_status;
  logic load_ar_start;

  // Encoder
  logic enc_clk_en;
  logic enc_start;
  desc_t enc_desc;
  logic enc_done;
  status_e enc_status;
  logic enc_ar_start;

  // Decoded-bit stream
  logic dec_cmd_valid;
  logic dec_cmd_ready;
  logic [AXI_ADDR_W-1:0] dec_cmd_addr;
  logic [DMA_BYTES_W-1:0] dec_cmd_bytes;
  logic dec_valid;
  logic dec_ready;
  logic [AXI_DATA_W-1:0] dec_data;
  logic dec_done;
  logic dec_err;

  // ---------------------------------------------------------------
  // UNIT UNDER PROOF
  stn_sched u_sched (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc_valid        (i_desc_valid),
      .o_desc_ready        (o_desc_ready),
      .i_desc              (i_desc),
      .i_desc_slot         (i_desc_slot),
      .o_cmpl_valid        (o_cmpl_valid),
      .i_cmpl_ready        (i_cmpl_ready),
      .o_cmpl              (o_cmpl),
      .o_cmpl_slot         (o_cmpl_slot),
      .o_ratedm_clk_en     (ratedm_clk_en),
      .o_load_start        (load_start),
      .o_load_desc         (load_desc),
      .i_load_done         (load_done),
      .i_load_status       (load_status),
      .i_load_ar_start     (load_ar_start),
      .i_load_busy         (1'b0),
      .i_perm              (i_perm),
      .o_enc_clk_en        (enc_clk_en),
      .o_enc_start         (enc_start),
      .o_enc_desc          (enc_desc),
      .i_enc_done          (enc_done),
      .i_enc_status        (enc_status),
      .i_enc_ar_start      (enc_ar_start),
      .i_enc_busy          (1'b0),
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
      .o_llr_load_set      (o_llr_load_set),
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
      .o_siso_clk_en       (o_siso_clk_en),
      .o_siso_mode         (o_siso_mode),
      .o_siso_scale        (o_siso_scale),
      .o_siso_seg_len      (o_siso_seg_len),
      .o_siso_start        (o_siso_start),
      .o_siso_dec          (o_siso_dec),
      .o_siso_first_job    (o_siso_first_job),
      .o_siso_first_dec    (o_siso_first_dec),
      .o_siso_abort        (o_siso_abort),
      .o_siso_in_valid     (o_siso_in_valid),
      .i_siso_out_valid    (i_siso_out_valid),
      .i_siso_out          (i_siso_out),
      .i_siso_done         (i_siso_done),
      .o_siso_esd_thresh   (o_siso_esd_thresh),
      .o_siso_esd_decide   (o_siso_esd_decide),
      .o_siso_esd_read     (o_siso_esd_read),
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
      .o_stop_out_start    (o_stop_out_start),
      .o_stop_out_buf      (o_stop_out_buf),
      .o_stop_out_k        (o_stop_out_k),
      .o_stop_out_f        (o_stop_out_f),
      .i_stop_out_valid    (i_stop_out_valid),
      .o_stop_out_ready    (o_stop_out_ready),
      .i_stop_out_data     (i_stop_out_data),
      .i_stop_out_last     (i_stop_out_last),
      .i_stop_out_done     (i_stop_out_done),
      .o_dec_cmd_valid     (dec_cmd_valid),
      .i_dec_cmd_ready     (dec_cmd_ready),
      .o_dec_cmd_addr      (dec_cmd_addr),
      .o_dec_cmd_bytes     (dec_cmd_bytes),
      .o_dec_valid         (dec_valid),
      .i_dec_ready         (dec_ready),
      .o_dec_data          (dec_data),
      .i_dec_done          (dec_done),
      .i_dec_err           (dec_err),
      .i_acc               ('0)
  );

  // ---------------------------------------------------------------
  // RATE RECOVERY AND ENCODER
  // Each run ends 1 to UNIT_MAX cycles after its start pulse, with any status the unit can give
  logic load_running_r;
  logic [WAIT_W-1:0] load_count_r = '0;
  logic enc_running_r;
  logic [WAIT_W-1:0] enc_count_r = '0;

  assign load_done = load_running_r && (i_load_finish || load_count_r == WAIT_W'(UNIT_MAX - 1));
  assign load_ar_start = load_running_r && i_load_fetch;
  assign enc_done = enc_running_r && (i_enc_finish || enc_count_r == WAIT_W'(UNIT_MAX - 1));
  assign enc_ar_start = enc_running_r && i_enc_fetch;

  always_comb begin
    unique case (i_load_error)
      2'd1: load_status = STATUS_AXI_LLR_RD;
      2'd2: load_status = STATUS_AXI_SB_RD;
      2'd3: load_status = STATUS_AXI_SB_WR;
      default: load_status = STATUS_OK;
    endcase
    unique case (i_enc_error)
      2'd1: enc_status = STATUS_AXI_ENC_RD;
      2'd2: enc_status = STATUS_AXI_ENC_WR;
      default: enc_status = STATUS_OK;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_running_r <= 1'b0;
      enc_running_r  <= 1'b0;
    end else begin
      if (load_start) begin
        load_running_r <= 1'b1;
      end else if (load_done) begin
        load_running_r <= 1'b0;
      end
      if (enc_start) begin
        enc_running_r <= 1'b1;
      end else if (enc_done) begin
        enc_running_r <= 1'b0;
      end
    end
    load_count_r <= load_start ? '0 : load_count_r + WAIT_W'(load_running_r);
    enc_count_r  <= enc_start ? '0 : enc_count_r + WAIT_W'(enc_running_r);
  end

  // ---------------------------------------------------------------
  // DECODED-BIT STREAM
  // READY within HANDSHAKE_MAX cycles, done within HANDSHAKE_MAX cycles of the last beat, or at
  // any time with an error
  logic [WAIT_W-1:0] cmd_wait_r = '0;
  logic [WAIT_W-1:0] data_wait_r = '0;
  logic [WAIT_W-1:0] done_wait_r = '0;
  logic stream_open_r;
  logic data_done_r;

  assign dec_cmd_ready = i_cmd_ready || cmd_wait_r == WAIT_W'(HANDSHAKE_MAX);
  assign dec_ready = i_dec_ready || data_wait_r == WAIT_W'(HANDSHAKE_MAX);
  assign dec_err = i_write_error;
  assign dec_done = stream_open_r &&
      (i_write_error || (data_done_r && (i_write_finish || done_wait_r == WAIT_W'(HANDSHAKE_MAX))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_open_r <= 1'b0;
      data_done_r   <= 1'b0;
    end else begin
      if (dec_cmd_valid && dec_cmd_ready) begin
        stream_open_r <= 1'b1;
      end else if (dec_done) begin
        stream_open_r <= 1'b0;
      end
      if (dec_done) begin
        data_done_r <= 1'b0;
      end else if (dec_valid && dec_ready && i_stop_out_last) begin
        data_done_r <= 1'b1;
      end
    end
    cmd_wait_r  <= (dec_cmd_valid && !dec_cmd_ready) ? cmd_wait_r + 1'b1 : '0;
    data_wait_r <= (dec_valid && !dec_ready) ? data_wait_r + 1'b1 : '0;
    done_wait_r <= (stream_open_r && data_done_r && !dec_done) ? done_wait_r + 1'b1 : '0;
  end

  logic unused;
  assign unused = ^{ratedm_clk_en, load_desc, enc_clk_en, enc_desc, dec_cmd_addr, dec_cmd_bytes,
                    dec_data};

endmodule
