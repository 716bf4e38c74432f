// Formal harness for job order: stn_csr and stn_sched with a free host and free stage timing.
module stn_order_formal
  import stn_pkg::*;
  import stn_sched_pkg::*;
#(
    parameter int unsigned SLOTS       = 4,
    parameter bit          CHECK_ORDER = 1'b1,
    parameter bit          CHECK_HEAD  = 1'b1,
    parameter bit          CHECK_AGE   = 1'b1,
    parameter bit          ASSUME_HEAD = 1'b0,  // take the head bound as proved by its own task
    parameter bit          COVER       = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,  // free after the first cycle

    // HOST CHOICES
    input logic                     i_aw_new,
    input logic [  AXIL_ADDR_W-1:0] i_aw_addr,
    input logic                     i_w_new,
    input logic [  AXIL_DATA_W-1:0] i_w_data,
    input logic [AXIL_DATA_W/8-1:0] i_w_strb,
    input logic                     i_b_ready,
    input logic                     i_ar_new,
    input logic [  AXIL_ADDR_W-1:0] i_ar_addr,
    input logic                     i_r_ready,

    // ENVIRONMENT CHOICES
    input logic       i_load_finish,
    input logic [1:0] i_load_error,
    input logic       i_load_fetch,
    input logic       i_enc_finish,
    input logic [1:0] i_enc_error,
    input logic       i_enc_fetch,
    input logic       i_beat_new,
    input logic       i_beat_last,
    input logic       i_cmd_ready,
    input logic       i_dec_ready,
    input logic       i_write_finish,
    input logic       i_write_error,

    // QPP ADDRESSES
    input logic [ROW_W-1:0]             i_qpp_fwd_row,
    input logic [ROW_W-1:0]             i_qpp_fwd_row_nat,
    input logic [LANES-1:0][BANK_W-1:0] i_qpp_fwd_bank,
    input logic [ROW_W-1:0]             i_qpp_bwd_row,
    input logic [LANES-1:0][BANK_W-1:0] i_qpp_bwd_bank
);

  localparam int unsigned RING_SLOT_W = $clog2(SLOTS);
  localparam int unsigned RING_IDX_W = RING_SLOT_W + 1;
  localparam int unsigned AGE_W = 9;
  localparam int unsigned POSTS_W = RING_IDX_W;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned UNIT_MAX = 4;  // cycles a rate-recovery or encoder run may take
  localparam int unsigned HANDSHAKE_MAX = 2;  // cycles a read-out beat, READY or done may wait

  // Initial values are allowed here because the harness is never synthesized
  logic [1:0] cycle_r = '0;
  logic rst_n;
  logic in_reset_r = 1'b1;  // the previous cycle was a reset cycle
  logic after_reset;

  // Reset in the first cycle, then whenever the reset input asks for it
  assign rst_n = (cycle_r != '0) && i_rst_n;
  assign after_reset = rst_n && in_reset_r;

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
    in_reset_r <= !rst_n;
  end

  // ---------------------------------------------------------------
  // HOST
  // Each channel holds its request until the handshake, then takes any new one. While the
  // block is in reset no READY is high, so the host may drop a request or present a new one,
  // as a host reset with the block or apart from it would.
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;

  logic aw_valid_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W/8-1:0] w_strb_r;
  logic ar_valid_r;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !aw_valid_r || axil_awready) begin
      aw_valid_r <= i_aw_new;
      aw_addr_r  <= i_aw_addr;
    end
    if (!rst_n || !w_valid_r || axil_wready) begin
      w_valid_r <= i_w_new;
      w_data_r  <= i_w_data;
      w_strb_r  <= i_w_strb;
    end
    if (!rst_n || !ar_valid_r || axil_arready) begin
      ar_valid_r <= i_ar_new;
      ar_addr_r  <= i_ar_addr;
    end
  end

  // ---------------------------------------------------------------
  // UNITS UNDER PROOF
  logic desc_valid;
  logic desc_ready;
  desc_t desc;
  logic [SLOT_W-1:0] desc_slot;
  logic cmpl_valid;
  logic cmpl_ready;
  cmpl_t cmpl;
  logic [SLOT_W-1:0] cmpl_slot;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm;

  stn_csr #(
      .SLOTS(SLOTS)
  ) u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(aw_valid_r),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (aw_addr_r),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (w_valid_r),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (w_data_r),
      .i_axil_wstrb  (w_strb_r),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (i_b_ready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(ar_valid_r),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (ar_addr_r),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (i_r_ready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq),
      .o_desc_valid  (desc_valid),
      .i_desc_ready  (desc_ready),
      .o_desc        (desc),
      .o_desc_slot   (desc_slot),
      .i_cmpl_valid  (cmpl_valid),
      .o_cmpl_ready  (cmpl_ready),
      .i_cmpl        (cmpl),
      .i_cmpl_slot   (cmpl_slot),
      .o_perm        (perm)
  );

  // Decoded-bit read-out
  logic stop_out_start;
  logic stop_out_valid;
  logic stop_out_ready;
  logic stop_out_last;
  logic stop_out_done;

  // The decode stage is free in this harness, so its memory, engine and stopping-unit inputs
  // are tied off
  stn_sched_env #(
      .UNIT_MAX     (UNIT_MAX),
      .HANDSHAKE_MAX(HANDSHAKE_MAX)
  ) u_env (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_load_finish       (i_load_finish),
      .i_load_error        (i_load_error),
      .i_load_fetch        (i_load_fetch),
      .i_enc_finish        (i_enc_finish),
      .i_enc_error         (i_enc_error),
      .i_enc_fetch         (i_enc_fetch),
      .i_cmd_ready         (i_cmd_ready),
      .i_dec_ready         (i_dec_ready),
      .i_write_finish      (i_write_finish),
      .i_write_error       (i_write_error),
      .i_desc_valid        (desc_valid),
      .o_desc_ready        (desc_ready),
      .i_desc              (desc),
      .i_desc_slot         (desc_slot),
      .o_cmpl_valid        (cmpl_valid),
      .i_cmpl_ready        (cmpl_ready),
      .o_cmpl              (cmpl),
      .o_cmpl_slot         (cmpl_slot),
      .i_perm              (perm),
      .o_qpp_setup         (),
      .o_qpp_k             (),
      .o_qpp_f1            (),
      .o_qpp_f2            (),
      .i_qpp_setup_done    (1'b0),
      .o_qpp_interleave    (),
      .o_qpp_fwd_start     (),
      .o_qpp_fwd_step      (),
      .o_qpp_bwd_start     (),
      .o_qpp_bwd_step      (),
      .i_qpp_fwd_row       (i_qpp_fwd_row),
      .i_qpp_fwd_row_nat   (i_qpp_fwd_row_nat),
      .i_qpp_fwd_bank      (i_qpp_fwd_bank),
      .i_qpp_bwd_row       (i_qpp_bwd_row),
      .i_qpp_bwd_bank      (i_qpp_bwd_bank),
      .i_qpp_collision     (1'b0),
      .o_llr_load_set      (),
      .o_llr_dec_set       (),
      .o_llr_rd_valid      (),
      .o_llr_rd_interleave (),
      .o_llr_rd_row        (),
      .o_llr_rd_row_nat    (),
      .o_llr_rd_bank       (),
      .i_llr_rd_valid      (1'b0),
      .o_llr_wr_valid      (),
      .o_llr_wr_row        (),
      .o_llr_wr_bank       (),
      .o_llr_wr_data       (),
      .i_llr_wr_idle       (1'b1),
      .i_llr_hold_overflow (1'b0),
      .o_siso_clk_en       (),
      .o_siso_mode         (),
      .o_siso_scale        (),
      .o_siso_seg_len      (),
      .o_siso_start        (),
      .o_siso_dec          (),
      .o_siso_first_job    (),
      .o_siso_first_dec    (),
      .o_siso_abort        (),
      .o_siso_in_valid     (),
      .i_siso_out_valid    ('0),
      .i_siso_out          ('0),
      .i_siso_done         ('0),
      .o_siso_esd_thresh   (),
      .o_siso_esd_decide   (),
      .o_siso_esd_read     (),
      .o_stop_hd_valid     (),
      .o_stop_hd_buf       (),
      .o_stop_hd_row       (),
      .o_stop_hd_bank      (),
      .o_stop_hd_bit       (),
      .o_stop_hd_changed   (),
      .i_stop_buf_free     (2'b11),
      .o_stop_alloc        (),
      .o_stop_alloc_buf    (),
      .o_stop_abort_done   (),
      .o_stop_abort_buf    (),
      .o_stop_hi_done      (),
      .o_stop_hi_buf       (),
      .o_stop_hi_h         (),
      .o_stop_k            (),
      .o_stop_f            (),
      .o_stop_crc_len      (),
      .o_stop_crc_poly     (),
      .o_stop_crc_stop     (),
      .o_stop_sign_count   (),
      .o_stop_iter_limit   (),
      .i_stop_verdict_valid(1'b0),
      .i_stop_verdict_h    ('0),
      .i_stop_verdict_buf  (1'b0),
      .i_stop_verdict_stop (STOP_NONE),
      .i_stop_verdict_crc  (CRC_NOT_CHECKED),
      .i_stop_sign_due     (1'b0),
      .o_stop_out_start    (stop_out_start),
      .o_stop_out_buf      (),
      .o_stop_out_k        (),
      .o_stop_out_f        (),
      .i_stop_out_valid    (stop_out_valid),
      .o_stop_out_ready    (stop_out_ready),
      .i_stop_out_data     ('0),
      .i_stop_out_last     (stop_out_last),
      .i_stop_out_done     (stop_out_done)
  );

  // ---------------------------------------------------------------
  // DECODED-BIT PATH
  // Read-out of one or two beats, each offered within HANDSHAKE_MAX cycles and held until taken
  logic out_active_r;
  logic beat_valid_r;
  logic beat_last_r;
  logic beat_second_r;
  logic [WAIT_W-1:0] beat_wait_r = '0;
  logic beat_new;
  logic beat_taken;

  assign beat_new = out_active_r && !beat_valid_r &&
      (i_beat_new || beat_wait_r == WAIT_W'(HANDSHAKE_MAX));
  assign beat_taken = beat_valid_r && stop_out_ready;
  assign stop_out_valid = beat_valid_r;
  assign stop_out_last = beat_last_r;
  assign stop_out_done = beat_taken && beat_last_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_active_r <= 1'b0;
      beat_valid_r <= 1'b0;
    end else begin
      if (stop_out_start) begin
        out_active_r  <= 1'b1;
        beat_second_r <= 1'b0;
      end else if (stop_out_done) begin
        out_active_r <= 1'b0;
      end
      if (beat_new) begin
        beat_valid_r <= 1'b1;
        beat_last_r  <= i_beat_last || beat_second_r;
      end else if (beat_taken) begin
        beat_valid_r  <= 1'b0;
        beat_second_r <= 1'b1;
      end
    end
    beat_wait_r <= (beat_valid_r || beat_new || !out_active_r) ? '0 : beat_wait_r + 1'b1;
  end

  // ---------------------------------------------------------------
  // JOB SHADOW
  // Every job is followed from its descriptor handshake to its posted completion, by ring
  // index, with one tag bit, its interrupt bit and its type to tell jobs apart.
  logic desc_accept;
  logic post;
  logic [RING_IDX_W-1:0] post_index;
  logic [RING_SLOT_W-1:0] report_slot;
  logic [RING_SLOT_W-1:0] accept_slot;
  logic [RING_SLOT_W-1:0] post_slot;
  logic resume;
  logic halting_report;

  logic [RING_IDX_W-1:0] next_index_r;
  logic [SLOTS-1:0] running_r;  // dispatched, not yet reported
  logic [SLOTS-1:0] reported_r;  // reported, not yet posted
  logic [SLOTS-1:0] tag_r;
  logic [SLOTS-1:0] irq_r;
  logic [SLOTS-1:0] encode_r;
  logic [SLOTS-1:0] ok_r;  // reported with STATUS_OK
  logic [SLOTS-1:0][AGE_W-1:0] age_r;
  logic halt_r;
  logic resumed_r;  // a halt was released

  assign desc_accept = desc_valid && desc_ready;
  assign accept_slot = desc_slot[RING_SLOT_W-1:0];
  assign report_slot = cmpl_slot[RING_SLOT_W-1:0];
  assign post = u_csr.post;
  assign post_index = u_csr.cq_pi_r;
  assign post_slot = post_index[RING_SLOT_W-1:0];
  assign resume = u_csr.resume;
  assign halting_report = cmpl_valid && cmpl.halt;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      next_index_r <= '0;
      running_r <= '0;
      reported_r <= '0;
      halt_r <= 1'b0;
      resumed_r <= 1'b0;
    end else begin
      if (desc_accept) begin
        next_index_r <= next_index_r + 1'b1;
        running_r[accept_slot] <= 1'b1;
        tag_r[accept_slot] <= desc.tag[0];
        irq_r[accept_slot] <= desc.irq;
        encode_r[accept_slot] <= desc.job_type == JOB_ENCODE;
      end
      if (cmpl_valid) begin
        running_r[report_slot]  <= 1'b0;
        reported_r[report_slot] <= 1'b1;
        ok_r[report_slot]       <= cmpl.status == STATUS_OK;
      end
      if (post) begin
        reported_r[post_slot] <= 1'b0;
      end
      if (halting_report) begin
        halt_r <= 1'b1;
      end else if (resume) begin
        halt_r <= 1'b0;
      end
      if (resume && halt_r) begin
        resumed_r <= 1'b1;
      end
    end
  end

  // Cycles the oldest unposted job has waited at the head of the queue, and for every job
  // its age and the posts seen since its dispatch
  logic [AGE_W-1:0] head_wait_r;
  logic [SLOTS-1:0][POSTS_W-1:0] posts_since_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || post) begin
      head_wait_r <= '0;
    end else if ((running_r[post_slot] || reported_r[post_slot]) && head_wait_r != '1) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_age
    always_ff @(posedge i_clk) begin
      if (desc_accept && accept_slot == RING_SLOT_W'(s)) begin
        age_r[s] <= '0;
        posts_since_r[s] <= '0;
      end else if (running_r[s] || reported_r[s]) begin
        if (age_r[s] != '1) begin
          age_r[s] <= age_r[s] + 1'b1;
        end
        if (post && posts_since_r[s] != '1) begin
          posts_since_r[s] <= posts_since_r[s] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // STAGE CONTENTS
  // Where each in-flight job sits, read from the stage registers. The invariants below tie
  // them to the shadow so that the proof is inductive.
  localparam int unsigned HOLDERS = 6;

  logic [HOLDERS-1:0] holds;
  logic [HOLDERS-1:0][RING_SLOT_W-1:0] held_slot;
  logic [HOLDERS-1:0] held_tag;
  logic [HOLDERS-1:0] held_irq;
  logic [HOLDERS-1:0] held_encode;
  logic [HOLDERS-1:0] type_known;
  logic [SLOTS-1:0] in_window;
  logic [RING_IDX_W-1:0] unposted;

  always_comb begin
    holds[0] = u_env.u_sched.u_dispatch.state_r != '0;
    held_slot[0] = u_env.u_sched.u_dispatch.slot_r[RING_SLOT_W-1:0];
    held_tag[0] = u_env.u_sched.u_dispatch.desc_r.tag[0];
    held_irq[0] = u_env.u_sched.u_dispatch.desc_r.irq;
    held_encode[0] = u_env.u_sched.u_dispatch.desc_r.job_type == JOB_ENCODE;
    type_known[0] = 1'b1;

    holds[1] = u_env.u_sched.u_load.state_r != '0;
    held_slot[1] = u_env.u_sched.u_load.slot_r[RING_SLOT_W-1:0];
    held_tag[1] = u_env.u_sched.u_load.desc_r.tag[0];
    held_irq[1] = u_env.u_sched.u_load.desc_r.irq;
    held_encode[1] = 1'b0;
    type_known[1] = 1'b1;

    holds[2] = u_env.u_sched.u_encode.state_r != '0;
    held_slot[2] = u_env.u_sched.u_encode.slot_r[RING_SLOT_W-1:0];
    held_tag[2] = u_env.u_sched.u_encode.desc_r.tag[0];
    held_irq[2] = u_env.u_sched.u_encode.desc_r.irq;
    held_encode[2] = 1'b1;
    type_known[2] = 1'b1;

    holds[3] = u_env.u_sched.u_decode.state_r != '0;
    held_slot[3] = u_env.u_sched.u_decode.info_r.slot[RING_SLOT_W-1:0];
    held_tag[3] = u_env.u_sched.u_decode.info_r.tag[0];
    held_irq[3] = u_env.u_sched.u_decode.info_r.irq;
    held_encode[3] = 1'b0;
    type_known[3] = 1'b1;

    holds[4] = u_env.u_sched.u_output.state_r != '0;
    held_slot[4] = u_env.u_sched.u_output.info_r.slot[RING_SLOT_W-1:0];
    held_tag[4] = u_env.u_sched.u_output.info_r.tag[0];
    held_irq[4] = u_env.u_sched.u_output.info_r.irq;
    held_encode[4] = 1'b0;
    type_known[4] = 1'b1;

    holds[5] = u_env.u_sched.report_valid_r;
    held_slot[5] = u_env.u_sched.report_r.info.slot[RING_SLOT_W-1:0];
    held_tag[5] = u_env.u_sched.report_r.info.tag[0];
    held_irq[5] = u_env.u_sched.report_r.info.irq;
    held_encode[5] = 1'b0;
    type_known[5] = 1'b0;
  end

  assign unposted = next_index_r - post_index;

  // Stage a holds an older job than stage b where AHEAD[a][b]
  `include "stn_stage_ahead.svh"

  for (genvar s = 0; s < SLOTS; s++) begin : g_window
    assign in_window[s] = RING_IDX_W'(RING_SLOT_W'(RING_SLOT_W'(s) - post_slot)) < unposted;
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && CHECK_ORDER) begin
      // Every running job sits in exactly one stage, with its own fields
      for (int unsigned s = 0; s < SLOTS; s++) begin
        automatic int unsigned count = 0;
        for (int unsigned h = 0; h < HOLDERS; h++) begin
          if (holds[h] && held_slot[h] == RING_SLOT_W'(s)) begin
            count++;
          end
        end
        assert (count == (running_r[s] ? 1 : 0));
      end
      for (int unsigned h = 0; h < HOLDERS; h++) begin
        if (holds[h]) begin
          assert (held_tag[h] == tag_r[held_slot[h]]);
          assert (held_irq[h] == irq_r[held_slot[h]]);
          assert (!type_known[h] || held_encode[h] == encode_r[held_slot[h]]);
        end
      end
      assert (!holds[0] || u_env.u_sched.u_dispatch.slot_r[SLOT_W-1:RING_SLOT_W] == '0);
      assert (!holds[1] || u_env.u_sched.u_load.slot_r[SLOT_W-1:RING_SLOT_W] == '0);
      assert (!holds[2] || u_env.u_sched.u_encode.slot_r[SLOT_W-1:RING_SLOT_W] == '0);
      assert (!holds[3] || u_env.u_sched.u_decode.info_r.slot[SLOT_W-1:RING_SLOT_W] == '0);
      assert (!holds[4] || u_env.u_sched.u_output.info_r.slot[SLOT_W-1:RING_SLOT_W] == '0);
      assert (!holds[5] || u_env.u_sched.report_r.info.slot[SLOT_W-1:RING_SLOT_W] == '0);

      // The free units run only for the stage that started them
      if (u_env.load_running_r || u_env.u_sched.u_load.start_r) begin
        assert (u_env.u_sched.u_load.state_r == 3'd2);
      end
      if (u_env.enc_running_r || u_env.u_sched.u_encode.start_r) begin
        assert (u_env.u_sched.u_encode.state_r == 2'd1);
      end
      if (out_active_r || u_env.u_sched.u_output.start_r) begin
        assert (u_env.u_sched.u_output.state_r == 2'd1);
      end
      if (out_active_r) begin
        assert (u_env.u_sched.u_output.read_pending_r && !u_env.u_sched.u_output.start_r);
      end
      if (u_env.u_sched.u_output.start_r) begin
        assert (!out_active_r && !beat_valid_r);
        assert (u_env.u_sched.u_output.read_pending_r == u_env.u_sched.u_output.job_r.has_buf);
        assert (u_env.u_sched.u_output.cmd_pending_r == u_env.u_sched.u_output.write_pending_r);
      end
      if (u_env.u_sched.u_output.state_r == 2'd1 && !u_env.u_sched.u_output.start_r) begin
        assert (u_env.u_sched.u_output.read_pending_r == out_active_r);
      end
      if (beat_valid_r) begin
        assert (out_active_r);
      end
      if (u_env.stream_open_r) begin
        assert (u_env.u_sched.u_output.state_r == 2'd1);
        assert (u_env.u_sched.u_output.write_pending_r && !u_env.u_sched.u_output.cmd_pending_r);
      end
      if (u_env.u_sched.u_output.state_r == 2'd1 && !u_env.u_sched.u_output.cmd_pending_r) begin
        assert (u_env.u_sched.u_output.write_pending_r == u_env.stream_open_r);
      end
      if (u_env.u_sched.u_output.cmd_pending_r) begin
        assert (u_env.u_sched.u_output.state_r == 2'd1 && !u_env.stream_open_r);
        assert (u_env.u_sched.u_output.write_pending_r);
      end
      if (u_env.u_sched.u_output.write_pending_r || u_env.u_sched.u_output.read_pending_r) begin
        assert (u_env.u_sched.u_output.state_r == 2'd1);
      end
      if (u_env.data_done_r) begin
        assert (!out_active_r);
        assert (u_env.u_sched.u_output.state_r == 2'd1 && u_env.u_sched.u_output.write_pending_r);
      end
      if (u_env.u_sched.u_output.state_r == 2'd1 && u_env.u_sched.u_output.write_pending_r &&
          !u_env.u_sched.u_output.read_pending_r && !u_env.u_sched.u_output.start_r) begin
        assert (u_env.data_done_r);
      end

      // Waits of the free units stay within their bounds
      assert (!u_env.load_running_r || int'(u_env.load_count_r) < UNIT_MAX);
      assert (!u_env.enc_running_r || int'(u_env.enc_count_r) < UNIT_MAX);
      assert (int'(beat_wait_r) <= HANDSHAKE_MAX);
      assert (int'(u_env.cmd_wait_r) <= HANDSHAKE_MAX);
      assert (int'(u_env.data_wait_r) <= HANDSHAKE_MAX);
      assert (int'(u_env.done_wait_r) <= HANDSHAKE_MAX);
      assert (u_env.u_sched.u_decode.state_r != 2'd1 ||
              int'(u_env.u_sched.u_decode.count_r) < u_env.u_sched.u_decode.RUN_MAX);
      assert (!u_env.u_sched.u_dispatch.u_qpp_check.busy_r ||
              int'(u_env.u_sched.u_dispatch.u_qpp_check.count_r) <=
              u_env.u_sched.u_dispatch.u_qpp_check.LATENCY - 2);

      // The permutation check runs exactly while the job is in its check state
      assert ((u_env.u_sched.u_dispatch.u_qpp_check.busy_r ||
               u_env.u_sched.u_dispatch.u_qpp_check.done_r) ==
              (u_env.u_sched.u_dispatch.state_r == 3'd3));
      assert (!(u_env.u_sched.u_dispatch.u_qpp_check.busy_r &&
                u_env.u_sched.u_dispatch.u_qpp_check.done_r));

      // A running stage has started its unit
      if (u_env.u_sched.u_load.state_r == 3'd2) begin
        assert (u_env.u_sched.u_load.start_r != u_env.load_running_r);
      end
      if (u_env.u_sched.u_encode.state_r == 2'd1) begin
        assert (u_env.u_sched.u_encode.start_r != u_env.enc_running_r);
      end

      // Statuses on the way to the report register
      if (u_env.u_sched.u_dispatch.o_report_valid) begin
        assert (u_env.u_sched.u_dispatch.status_r inside {STATUS_PARAM, STATUS_QPP});
      end
      if (u_env.u_sched.u_load.o_report_valid) begin
        assert (u_env.u_sched.u_load.status_r inside {STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD,
                                                      STATUS_AXI_SB_WR});
      end
      if (u_env.u_sched.u_encode.o_report_valid) begin
        assert (u_env.u_sched.u_encode.status_r inside {STATUS_OK, STATUS_AXI_ENC_RD,
                                                        STATUS_AXI_ENC_WR});
      end
      if (u_env.u_sched.u_decode.o_out_valid) begin
        assert (u_env.u_sched.u_decode.result_r.status inside {STATUS_OK, STATUS_COLLISION});
        assert (u_env.u_sched.u_decode.result_r.status != STATUS_OK ||
                u_env.u_sched.u_decode.result_r.has_buf);
      end
      if (holds[4]) begin
        assert (u_env.u_sched.u_output.job_r.status inside {STATUS_OK, STATUS_COLLISION});
        assert (u_env.u_sched.u_output.job_r.status != STATUS_OK ||
                u_env.u_sched.u_output.job_r.has_buf);
      end

      // Older jobs are further down the pipeline, in the order of AHEAD
      for (int unsigned a = 0; a < HOLDERS - 1; a++) begin
        for (int unsigned b = 0; b < HOLDERS - 1; b++) begin
          if (holds[a] && holds[b] && AHEAD[a][b]) begin
            assert (RING_SLOT_W'(held_slot[a] - post_slot) < RING_SLOT_W'(held_slot[b] - post_slot));
          end
        end
      end

      // A job that can still halt dispatch is the newest
      if (holds[0]) begin
        assert (held_slot[0] == RING_SLOT_W'(next_index_r - 1'b1));
      end
      if (u_env.u_sched.u_load.o_halt_risk) begin
        assert (holds[1] && held_slot[1] == RING_SLOT_W'(next_index_r - 1'b1));
      end
      if (u_env.u_sched.report_valid_r && u_env.u_sched.report_r.halt) begin
        assert (held_slot[5] == RING_SLOT_W'(next_index_r - 1'b1));
      end

      // Slot state of the completion queue
      assert (u_csr.dispatched_r == running_r);
      assert (u_csr.reported_r == reported_r);
      assert ((running_r & reported_r) == '0);
      assert ((running_r | reported_r) == in_window);
      assert (unposted <= RING_IDX_W'(SLOTS));
      assert (u_csr.halted_r == halt_r);
      assert (RING_IDX_W'(u_csr.ring_pi_r - u_csr.cq_ci_r) <= RING_IDX_W'(SLOTS));
      assert (RING_IDX_W'(next_index_r - u_csr.cq_ci_r) <= RING_IDX_W'(u_csr.ring_pi_r - u_csr.cq_ci_r));
      assert (RING_IDX_W'(post_index - u_csr.cq_ci_r) <= RING_IDX_W'(next_index_r - u_csr.cq_ci_r));
      if (u_csr.fetch_state_r != '0) begin
        assert (u_csr.ring_pi_r != next_index_r);
      end
    end
  end

  // ---------------------------------------------------------------
  // OLDEST JOB
  // The stage of the oldest job (0 dispatch, 1 load, 2 encode, 3 decode, 4 output, 5 report
  // register, 6 reported), the cycles it has spent there since it entered the stage or became
  // the oldest, and the stay limits of the stages it has left. The stay limits follow from the
  // bounds of the free units, and a stage ahead of the oldest job is always empty.
  localparam int unsigned STAGES = 7;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned STAY_W = 6;
  localparam int unsigned STAY_MAX[STAGES] = '{16, 10, 12, 6, 20, 4, 2};
  localparam int unsigned BEFORE_OUTPUT = STAY_MAX[0] + STAY_MAX[1] + STAY_MAX[3];
  localparam int unsigned BEFORE_REPORT = BEFORE_OUTPUT + STAY_MAX[4];
  localparam int unsigned BEFORE_MAX[STAGES] = '{
      0,
      STAY_MAX[0],
      STAY_MAX[0],
      STAY_MAX[0] + STAY_MAX[1],
      BEFORE_OUTPUT,
      BEFORE_REPORT,
      BEFORE_REPORT + STAY_MAX[5]
  };
  localparam int unsigned HEAD_BOUND = BEFORE_MAX[6] + STAY_MAX[6];

  logic head_valid;
  logic [STAGE_W-1:0] head_stage;
  logic [AGE_W-1:0] head_stay;
  logic [AGE_W-1:0] head_budget;
  logic same_head_r;
  logic [STAGE_W-1:0] last_stage_r;
  logic [AGE_W-1:0] last_stay_r;
  logic [AGE_W-1:0] last_budget_r;

  assign head_valid = running_r[post_slot] || reported_r[post_slot];

  always_comb begin
    head_stage = STAGE_W'(6);
    for (int unsigned h = 0; h < HOLDERS; h++) begin
      if (holds[h] && held_slot[h] == post_slot && running_r[post_slot]) begin
        head_stage = STAGE_W'(h);
      end
    end
    if (same_head_r && head_stage == last_stage_r) begin
      head_stay   = last_stay_r + 1'b1;
      head_budget = last_budget_r;
    end else if (same_head_r) begin
      head_stay   = AGE_W'(1);
      head_budget = last_budget_r + AGE_W'(STAY_MAX[last_stage_r]);
    end else begin
      head_stay   = AGE_W'(1);
      head_budget = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    same_head_r   <= rst_n && head_valid && !post;
    last_stage_r  <= head_stage;
    last_stay_r   <= head_stay;
    last_budget_r <= head_budget;
  end

  // ---------------------------------------------------------------
  // PROPERTIES
  logic report_status_ok;

  always_comb begin
    if (encode_r[report_slot]) begin
      report_status_ok = cmpl.status inside {STATUS_OK, STATUS_PARAM, STATUS_QPP,
                                             STATUS_AXI_ENC_RD, STATUS_AXI_ENC_WR};
    end else begin
      report_status_ok = !(cmpl.status inside {STATUS_AXI_ENC_RD, STATUS_AXI_ENC_WR});
    end
  end

  // A reset after the first cycle that found jobs in flight, for the cover of the first
  // completion after it
  logic reset_in_flight_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (cycle_r != '0 && !rst_n && (running_r | reported_r) != '0) begin
      reset_in_flight_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    // Nothing is handed over in reset, whatever the registers held before it
    if (!rst_n && CHECK_ORDER) begin
      assert (!axil_awready && !axil_wready && !axil_bvalid);
      assert (!axil_arready && !axil_rvalid && !irq);
      assert (!desc_accept && !(cmpl_valid && cmpl_ready));
    end

    // After a reset the ring is empty, every stage is idle, and the first access is taken.
    // The shadow is cleared with the block, so the rules below also fail on any report, post
    // or job of the time before the reset.
    if (after_reset && CHECK_ORDER) begin
      assert (u_csr.ring_pi_r == '0 && u_csr.dispatch_idx_r == '0);
      assert (u_csr.cq_pi_r == '0 && u_csr.cq_ci_r == '0);
      assert (u_csr.dispatched_r == '0 && u_csr.reported_r == '0 && !u_csr.halted_r);
      assert (u_csr.fetch_state_r == '0 && !irq);
      assert (holds == '0 && !cmpl_valid);
      assert (axil_awready && axil_wready && axil_arready);
    end

    if (rst_n && CHECK_ORDER) begin
      // Dispatch in ring order, each index once
      if (desc_accept) begin
        assert (desc_slot == SLOT_W'(accept_slot));
        assert (accept_slot == next_index_r[RING_SLOT_W-1:0]);
        assert (!running_r[accept_slot] && !reported_r[accept_slot]);
      end
      assert (u_csr.dispatch_idx_r == next_index_r);

      // Exactly one report for each dispatched job, carrying that job's fields
      if (cmpl_valid) begin
        assert (cmpl_slot == SLOT_W'(report_slot));
        assert (running_r[report_slot]);
        assert (cmpl.tag[0] == tag_r[report_slot]);
        assert (cmpl.irq == irq_r[report_slot]);
        assert (report_status_ok);
        assert (cmpl_ready);
      end

      // Posting in ring order, each report once
      if (post) begin
        assert (reported_r[post_slot]);
      end
      assert (RING_IDX_W'(next_index_r - post_index) <= RING_IDX_W'(SLOTS));

      // A halting job is the newest job, and nothing is dispatched until RESUME
      if (halting_report) begin
        assert (!desc_accept);
        assert (report_slot == RING_SLOT_W'(next_index_r - 1'b1));
      end
      if (desc_accept) begin
        assert (!halt_r);
      end
    end

    // Cases the proofs must reach
    if (rst_n && COVER) begin
      cover (cmpl_valid && cmpl.status inside {STATUS_PARAM, STATUS_QPP});
      cover (cmpl_valid && cmpl.status == STATUS_AXI_LLR_RD);
      cover (cmpl_valid && cmpl.status == STATUS_AXI_DEC_WR);
      cover (cmpl_valid && cmpl.status == STATUS_COLLISION);
      cover (cmpl_valid && encode_r[report_slot] && (running_r & ~(SLOTS'(1) << report_slot)) != '0);
      cover (halting_report);
      cover (desc_accept && resumed_r);

      // First completions after reset, and the first after a reset that cut jobs off
      cover (post);
      cover (post && !encode_r[post_slot] && ok_r[post_slot]);
      cover (post && reset_in_flight_r);
    end

    // Progress of the oldest job, through the stay in each stage
    if (rst_n && CHECK_HEAD && head_valid) begin
      assert (int'(head_stay) <= STAY_MAX[head_stage]);
      assert (int'(head_budget) <= BEFORE_MAX[head_stage]);
      assert (int'(head_wait_r) < int'(head_budget) + int'(head_stay));
    end
    if (rst_n && CHECK_HEAD) begin
      assert (int'(head_wait_r) < HEAD_BOUND);
    end
    if (rst_n && ASSUME_HEAD) begin
      assume (int'(head_wait_r) < HEAD_BOUND);
    end
    if (rst_n && (CHECK_AGE || CHECK_HEAD) && (running_r | reported_r) == '0) begin
      assert (head_wait_r == '0);
    end

    // Progress of every job: at most SLOTS - 1 jobs are ahead of it, each posted within
    // HEAD_BOUND cycles of reaching the head
    if (rst_n && CHECK_AGE) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (running_r[s] || reported_r[s]) begin
          assert (int'(age_r[s]) <= int'(posts_since_r[s]) * HEAD_BOUND + int'(head_wait_r));
          assert (int'(posts_since_r[s]) + int'(RING_SLOT_W'(RING_SLOT_W'(s) - post_slot)) < SLOTS);
          assert (int'(age_r[s]) < SLOTS * HEAD_BOUND);
        end
      end
    end
  end

endmodule
