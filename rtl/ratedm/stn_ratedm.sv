// Rate recovery with HARQ combining into an LLR set, with soft-buffer write-back.
module stn_ratedm
  import stn_pkg::*;
  import stn_ratedm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOB
    input  logic                                    i_start,
    // verilator lint_off UNUSEDSIGNAL
    // Decoder fields of the descriptor belong to other units
    input  desc_t                                   i_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,
    output logic                                    o_busy,
    output logic                                    o_done,
    output status_e                                 o_status,
    output logic                                    o_sb_write_issued,

    // LLR READ STREAM
    output logic                   o_llr_cmd_valid,
    input  logic                   i_llr_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_llr_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_llr_cmd_bytes,
    input  logic                   i_llr_valid,
    output logic                   o_llr_ready,
    input  logic [ AXI_DATA_W-1:0] i_llr_data,
    input  logic                   i_llr_last,
    input  logic                   i_llr_done,
    input  logic                   i_llr_err,
    output logic                   o_llr_abort,

    // SOFT-BUFFER READ STREAM
    output logic                   o_sb_rd_cmd_valid,
    input  logic                   i_sb_rd_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_sb_rd_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_sb_rd_cmd_bytes,
    input  logic                   i_sb_rd_valid,
    output logic                   o_sb_rd_ready,
    input  logic [ AXI_DATA_W-1:0] i_sb_rd_data,
    input  logic                   i_sb_rd_done,
    input  logic                   i_sb_rd_err,
    output logic                   o_sb_rd_abort,

    // SOFT-BUFFER WRITE STREAM
    output logic                   o_sb_cmd_valid,
    input  logic                   i_sb_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_sb_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_sb_cmd_bytes,
    output logic                   o_sb_valid,
    input  logic                   i_sb_ready,
    output logic [ AXI_DATA_W-1:0] o_sb_data,
    input  logic                   i_sb_done,
    input  logic                   i_sb_err,
    output logic                   o_sb_abort,

    // LOAD PORTS TOWARD STN_LLRMEM
    output logic       [     LANES-1:0]            o_ld1_valid,
    output llr_field_e [     LANES-1:0]            o_ld1_field,
    output logic       [     LANES-1:0][ROW_W-1:0] o_ld1_row,
    output llr_t       [     LANES-1:0]            o_ld1_value,
    output logic       [     LANES-1:0]            o_ld2_valid,
    output logic       [     LANES-1:0][ROW_W-1:0] o_ld2_row,
    output llr_t       [     LANES-1:0]            o_ld2_value,
    output logic                                   o_tail_valid,
    output logic       [TAIL_IDX_W-1:0]            o_tail_index,
    output llr_t                                   o_tail_value
);

  localparam int unsigned THRESHOLD_W = K_W + 1;
  localparam int unsigned STEP_COUNT_W = 4;  // ceil(Ncb / 8R) is at most 12
  localparam int unsigned STEP_SHIFT = 3;  // k0 steps of 8R

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEOM,
    ST_K0,
    ST_INIT,
    ST_RUN,
    ST_STOP
  } state_e;

  state_e state_r;

  // JOB
  logic [K_W-1:0] k_r;
  logic [K_W-1:0] f_r;
  logic [CB_W-1:0] e_r;
  logic [CB_W-1:0] ncb_r;
  logic [1:0] rv_r;
  logic sb_write_r;
  logic [AXI_ADDR_W-1:0] llr_addr_r;
  logic [AXI_ADDR_W-1:0] sb_addr_r;
  logic [AXI_ADDR_W-1:0] sb_in_addr_r;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm_r;

  // GEOMETRY
  logic [ROWS_W-1:0] rows;
  logic [K_W-1:0] kpi;
  logic [COL_OFFSET_W-1:0] dummies;
  logic [THRESHOLDS-1:0][THRESHOLD_W-1:0] threshold;
  logic [THRESHOLD_W-1:0] filler_threshold;
  job_geom_t job_geom;
  logic [ROWS_W-1:0] rows_r;
  job_geom_t job_geom_r;

  // START POSITION
  logic [CB_W-1:0] k0_step_r;  // 8R
  logic [CB_W-1:0] k0_sum_r;  // 8R ceil(Ncb / 8R) once the loop ends
  logic [STEP_COUNT_W-1:0] k0_count_r;
  logic [CB_W-1:0] k0_quarter;
  logic [CB_W-1:0] k0;
  logic [WALK_COL_W-1:0] half_col;
  logic [WALK_COL_W-1:0] start_col;
  logic [CB_W-1:0] k0_r;
  logic [WALK_COL_W-1:0] start_col_r;

  // STREAMS
  logic llr_cmd_valid_r;
  logic llr_live_r;
  logic llr_done_r;
  logic llr_abort_sent_r;
  logic sb_cmd_valid_r;
  logic sb_command_r;  // the command offered is the second one
  logic [AXI_ADDR_W-1:0] sb_cmd_addr_r;
  logic [DMA_BYTES_W-1:0] sb_cmd_bytes_r;
  logic [1:0] sb_held_r;  // commands accepted and not yet done
  logic sb_second_r;  // the stream takes the beats of the second command
  logic sb_first_done_r;  // the first command ended without error
  logic sb_live;
  logic sb_complete_r;
  logic sb_abort_sent_r;
  logic sb_issued_r;
  logic [AXI_ADDR_W-1:0] sb_rd_base;
  logic sb_rd_complete;
  logic sb_rd_idle;
  logic first_walk_r;
  logic sb_read_r;  // this walk combines with a stored soft buffer
  logic stop_r;
  status_e error_r;
  logic done_r;
  status_e status_r;

  logic llr_accept;
  logic sb_accept;
  logic llr_error;
  logic sb_rd_error;
  logic sb_error;
  logic stream_error;
  logic walk_complete;
  logic next_walk;
  logic complete_ok;
  logic complete_error;

  // UNIT CONNECTIONS
  logic walk_init;
  logic walk_finished;
  logic [CB_W-1:0] ring_avail;
  logic [CB_W-1:0] ring_left;
  logic [RING_PTR_W-1:0] ring_read_ptr;
  logic ring_consume;
  logic [LANE_COUNT_W-1:0] ring_consume_count;
  logic [RING_PTR_W-1:0] gather_ptr;
  logic [GROUP_LANES-1:0][LANE_IDX_W-1:0] gather_rank;
  llr_t [GROUP_LANES-1:0] gather_bytes;
  logic [LANE_COUNT_W-1:0] issue_count;
  logic issue_ok;
  logic issue_end;
  logic issue;
  logic sb_bytes_valid;
  logic [LANE_COUNT_W-1:0] sb_bytes_count;
  llr_t [GROUP_LANES-1:0] sb_bytes;
  logic sb_bytes_end;
  logic sb_empty;
  logic [RING_PTR_W:0] stored_avail;
  logic [RING_PTR_W-1:0] stored_read_ptr;
  logic stored_consume;
  logic [LANE_COUNT_W-1:0] stored_consume_count;
  logic [RING_PTR_W-1:0] stored_gather_ptr;
  llr_t [GROUP_LANES-1:0] stored_bytes;
  logic [COL_BUFFERS-1:0] buf_free;
  logic claim;
  logic claim_buffer;
  logic claim_parity;
  stream_geom_t claim_a;
  stream_geom_t claim_b;
  logic [CB_RAMS-1:0] cb_wr;
  logic [CB_RAMS-1:0][CB_ADDR_W-1:0] cb_addr;
  llr_t [CB_RAMS-1:0] cb_data;
  logic filled;
  logic filled_buffer;
  logic colbuf_idle;
  logic [1:0] tail_wr;
  logic [1:0][TAIL_IDX_W-1:0] tail_idx;
  llr_t [1:0] tail_value;
  logic tail_idle;

  // JOB GEOMETRY
  // R = ceil((K + 4) / 32), and the thresholds ND + b W and ND + K split into row and column
  assign rows = ROWS_W'(((K_W + 1)'(k_r) + (K_W + 1)'(TAIL_BITS + SUBBLOCK_COLS - 1)) >>
      COL_OFFSET_W);
  assign kpi = {rows[ROWS_W-1:0], COL_OFFSET_W'(0)};
  assign dummies = COL_OFFSET_W'(kpi - k_r - K_W'(TAIL_BITS));
  assign threshold[0] = THRESHOLD_W'(dummies);
  assign threshold[1] = THRESHOLD_W'(dummies) + THRESHOLD_W'(k_r >> 2);
  assign threshold[2] = THRESHOLD_W'(dummies) + THRESHOLD_W'(k_r >> 1);
  assign threshold[3] = threshold[1] + THRESHOLD_W'(k_r >> 1);
  assign threshold[4] = THRESHOLD_W'(dummies) + THRESHOLD_W'(k_r);
  assign filler_threshold = THRESHOLD_W'(dummies) + THRESHOLD_W'(f_r);

  always_comb begin
    for (int unsigned j = 0; j < THRESHOLDS; j++) begin
      job_geom.quotient[j]  = ROWS_W'(threshold[j] >> COL_OFFSET_W);
      job_geom.remainder[j] = threshold[j][COL_OFFSET_W-1:0];
    end
    job_geom.filler_quotient  = ROWS_W'(filler_threshold >> COL_OFFSET_W);
    job_geom.filler_remainder = filler_threshold[COL_OFFSET_W-1:0];
  end

  // START POSITION
  // k0 = R (2 ceil(Ncb / 8R) rv + 2). The loop adds 8R until it reaches Ncb, then
  // 2R ceil(Ncb / 8R) is a quarter of the sum and the rest is shifts and adds. With rv 0
  // the walk starts at column 2 and the loop is skipped.
  assign k0_quarter = k0_sum_r >> 2;
  assign k0 = CB_W'({rows_r, 1'b0}) + (rv_r[0] ? k0_quarter : '0) +
      (rv_r[1] ? {k0_quarter[CB_W-2:0], 1'b0} : '0);
  assign half_col = WALK_COL_W'(1) + (rv_r[0] ? WALK_COL_W'(k0_count_r) : '0) +
      (rv_r[1] ? WALK_COL_W'({k0_count_r, 1'b0}) : '0);
  assign start_col = (half_col < WALK_COL_W'(SUBBLOCK_COLS / 2)) ?
      {half_col[WALK_COL_W-2:0], 1'b0} : half_col + WALK_COL_W'(SUBBLOCK_COLS / 2);

  // CONTROL
  assign llr_accept = o_llr_cmd_valid && i_llr_cmd_ready;
  assign sb_accept = o_sb_cmd_valid && i_sb_cmd_ready;
  assign llr_error = i_llr_done && i_llr_err;
  assign sb_rd_error = i_sb_rd_done && i_sb_rd_err;
  assign sb_error = i_sb_done && i_sb_err;
  assign stream_error = llr_error || sb_rd_error || sb_error;
  assign walk_init = state_r == ST_INIT;

  // A walk ends when its set values, its stored bytes and its write responses are all in. Channel
  // bytes left over start the next walk, which reads back what this one wrote.
  assign walk_complete = (state_r == ST_RUN) && walk_finished && colbuf_idle && tail_idle &&
      (!sb_write_r || sb_complete_r) && sb_empty && (!sb_read_r || sb_rd_complete);
  assign next_walk = walk_complete && (ring_left != '0);
  assign complete_ok = walk_complete && (ring_left == '0) && llr_done_r;
  assign complete_error = (state_r == ST_STOP) && llr_done_r && !llr_cmd_valid_r &&
      !sb_cmd_valid_r && !sb_live && sb_empty && sb_rd_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      k0_count_r <= '0;
      done_r     <= 1'b0;
      status_r   <= STATUS_OK;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_GEOM;
          end
        end
        ST_GEOM: begin
          k0_count_r <= STEP_COUNT_W'(1);
          state_r    <= (rv_r == '0) ? ST_INIT : ST_K0;
        end
        ST_K0: begin
          if (k0_sum_r < ncb_r) begin
            k0_count_r <= k0_count_r + 1'b1;
          end else begin
            state_r <= ST_INIT;
          end
        end
        ST_INIT: begin
          state_r <= ST_RUN;
        end
        ST_RUN: begin
          if (complete_ok) begin
            state_r  <= ST_IDLE;
            done_r   <= 1'b1;
            status_r <= STATUS_OK;
          end else if (next_walk) begin
            state_r <= ST_INIT;
          end
        end
        ST_STOP: begin
          if (complete_error) begin
            state_r  <= ST_IDLE;
            done_r   <= 1'b1;
            status_r <= error_r;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
      // An error ends the walk wherever it is
      if (!stop_r && stream_error && (state_r != ST_IDLE)) begin
        state_r <= ST_STOP;
      end
    end
  end

  // JOB REGISTERS
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_start) begin
      k_r          <= i_desc.k;
      f_r          <= i_desc.f;
      e_r          <= i_desc.e;
      ncb_r        <= i_desc.ncb;
      rv_r         <= i_desc.rv;
      sb_write_r   <= i_desc.sb_write;
      llr_addr_r   <= i_desc.llr_addr;
      sb_addr_r    <= i_desc.sb_out_addr;
      sb_in_addr_r <= i_desc.sb_in_addr;
      perm_r       <= i_perm;
    end
    if (state_r == ST_GEOM) begin
      rows_r      <= rows;
      job_geom_r  <= job_geom;
      k0_step_r   <= CB_W'({rows, STEP_SHIFT'(0)});
      k0_r        <= CB_W'({rows, 1'b0});
      start_col_r <= WALK_COL_W'(2);
    end
    if ((state_r == ST_K0) && (k0_sum_r >= ncb_r)) begin
      k0_r        <= k0;
      start_col_r <= start_col;
    end
  end

  // The start-position sum steers ST_K0, so it is reset like the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k0_sum_r <= '0;
    end else if (state_r == ST_GEOM) begin
      k0_sum_r <= CB_W'({rows, STEP_SHIFT'(0)});
    end else if ((state_r == ST_K0) && (k0_sum_r < ncb_r)) begin
      k0_sum_r <= k0_sum_r + k0_step_r;
    end
  end

  // LLR READ STREAM
  // One command of E bytes, issued at once so the first beats arrive during set-up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_cmd_valid_r  <= 1'b0;
      llr_live_r       <= 1'b0;
      llr_done_r       <= 1'b0;
      llr_abort_sent_r <= 1'b0;
    end else if ((state_r == ST_IDLE) && i_start) begin
      llr_cmd_valid_r  <= 1'b1;
      llr_live_r       <= 1'b0;
      llr_done_r       <= 1'b0;
      llr_abort_sent_r <= 1'b0;
    end else begin
      if (llr_accept) begin
        llr_cmd_valid_r <= 1'b0;
        llr_live_r      <= 1'b1;
      end
      if (i_llr_done) begin
        llr_live_r <= 1'b0;
        llr_done_r <= 1'b1;
      end
      if (o_llr_abort) begin
        llr_abort_sent_r <= 1'b1;
      end
    end
  end

  // After an error the other stream's command is aborted once it is running
  assign o_llr_cmd_valid = i_rst_n && llr_cmd_valid_r;
  assign o_llr_cmd_addr = llr_addr_r;
  assign o_llr_cmd_bytes = DMA_BYTES_W'(e_r);
  assign o_llr_abort = i_rst_n && stop_r && llr_live_r && !llr_abort_sent_r && !i_llr_done;

  // SOFT-BUFFER WRITE STREAM
  // Part [k0, Ncb) goes first, then [0, k0), each as one command. The second command is
  // offered once the first is accepted, so the stream issues it behind the first one's bursts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_cmd_valid_r  <= 1'b0;
      sb_command_r    <= 1'b0;
      sb_held_r       <= '0;
      sb_second_r     <= 1'b0;
      sb_first_done_r <= 1'b0;
      sb_complete_r   <= 1'b0;
      sb_abort_sent_r <= 1'b0;
      sb_issued_r     <= 1'b0;
    end else if ((state_r == ST_IDLE) && i_start) begin
      sb_cmd_valid_r  <= 1'b0;
      sb_command_r    <= 1'b0;
      sb_held_r       <= '0;
      sb_second_r     <= 1'b0;
      sb_first_done_r <= 1'b0;
      sb_complete_r   <= 1'b0;
      sb_abort_sent_r <= 1'b0;
      sb_issued_r     <= 1'b0;
    end else begin
      if (walk_init && sb_write_r && !stop_r && !stream_error) begin
        sb_cmd_valid_r  <= 1'b1;
        sb_command_r    <= 1'b0;
        sb_second_r     <= 1'b0;
        sb_first_done_r <= 1'b0;
        sb_complete_r   <= 1'b0;
      end
      sb_held_r <= sb_held_r + 2'(sb_accept) - 2'(i_sb_done);
      if (o_sb_abort) begin
        sb_abort_sent_r <= 1'b1;
      end

      // A command accepted with the abort still needs one of its own
      if (sb_accept) begin
        sb_issued_r     <= 1'b1;
        sb_abort_sent_r <= 1'b0;
        if (!sb_command_r && !stop_r && !stream_error) begin
          sb_command_r <= 1'b1;
        end else begin
          sb_cmd_valid_r <= 1'b0;
        end
        if (sb_command_r) begin
          sb_second_r <= 1'b1;
        end
      end

      if (i_sb_done && !i_sb_err && !stop_r && !stream_error) begin
        if (sb_first_done_r) begin
          sb_complete_r <= 1'b1;
        end else begin
          sb_first_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_init) begin
      sb_cmd_addr_r  <= sb_addr_r + AXI_ADDR_W'(k0_r);
      sb_cmd_bytes_r <= DMA_BYTES_W'(ncb_r - k0_r);
    end else if (sb_accept && !sb_command_r) begin
      sb_cmd_addr_r  <= sb_addr_r;
      sb_cmd_bytes_r <= DMA_BYTES_W'(k0_r);
    end
  end

  assign sb_live = sb_held_r != '0;
  assign o_sb_cmd_valid = i_rst_n && sb_cmd_valid_r;
  assign o_sb_cmd_addr = sb_cmd_addr_r;
  assign o_sb_cmd_bytes = sb_cmd_bytes_r;
  assign o_sb_abort = i_rst_n && stop_r && sb_live && !sb_abort_sent_r && !i_sb_done;
  assign o_sb_write_issued = sb_issued_r;

  // WALKS
  // The first walk of a HARQ job reads SB_IN, and every later walk reads back SB_OUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_walk_r <= 1'b1;
      sb_read_r    <= 1'b0;
    end else if ((state_r == ST_IDLE) && i_start) begin
      first_walk_r <= 1'b1;
      sb_read_r    <= i_desc.harq;
    end else if (next_walk) begin
      first_walk_r <= 1'b0;
      sb_read_r    <= 1'b1;
    end
  end

  assign sb_rd_base = first_walk_r ? sb_in_addr_r : sb_addr_r;

  // ERRORS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r  <= 1'b0;
      error_r <= STATUS_OK;
    end else if ((state_r == ST_IDLE) && i_start) begin
      stop_r  <= 1'b0;
      error_r <= STATUS_OK;
    end else if (!stop_r && (state_r != ST_IDLE)) begin
      if (llr_error) begin
        stop_r  <= 1'b1;
        error_r <= STATUS_AXI_LLR_RD;
      end else if (sb_rd_error) begin
        stop_r  <= 1'b1;
        error_r <= STATUS_AXI_SB_RD;
      end else if (sb_error) begin
        stop_r  <= 1'b1;
        error_r <= STATUS_AXI_SB_WR;
      end
    end
  end

  assign o_busy   = state_r != ST_IDLE;
  assign o_done   = i_rst_n && done_r;
  assign o_status = status_r;

  // CHANNEL BYTES
  stn_ratedm_ring u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        ((state_r == ST_IDLE) && i_start),
      .i_offset       (i_desc.llr_addr[WORD_OFFSET_W-1:0]),
      .i_total        (i_desc.e),
      .i_active       (o_busy),
      .i_discard      (stop_r || ((state_r == ST_RUN) && walk_finished && (ring_left == '0))),
      .i_beat_valid   (i_llr_valid),
      .o_beat_ready   (o_llr_ready),
      .i_beat_data    (i_llr_data),
      .i_beat_last    (i_llr_last),
      .o_avail        (ring_avail),
      .o_left         (ring_left),
      .o_read_ptr     (ring_read_ptr),
      .i_consume      (ring_consume),
      .i_consume_count(ring_consume_count),
      .i_gather_ptr   (gather_ptr),
      .i_gather_rank  (gather_rank),
      .o_gather       (gather_bytes)
  );

  // STORED SOFT-BUFFER BYTES
  stn_ratedm_sbread u_sbread (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        ((state_r == ST_IDLE) && i_start),
      .i_setup        (walk_init),
      .i_enable       (sb_read_r),
      .i_base         (sb_rd_base),
      .i_k0           (k0_r),
      .i_ncb          (ncb_r),
      .i_active       (o_busy),
      .i_stop         (stop_r),
      .i_hold         (stream_error),
      .o_complete     (sb_rd_complete),
      .o_idle         (sb_rd_idle),
      .o_cmd_valid    (o_sb_rd_cmd_valid),
      .i_cmd_ready    (i_sb_rd_cmd_ready),
      .o_cmd_addr     (o_sb_rd_cmd_addr),
      .o_cmd_bytes    (o_sb_rd_cmd_bytes),
      .i_beat_valid   (i_sb_rd_valid),
      .o_beat_ready   (o_sb_rd_ready),
      .i_beat_data    (i_sb_rd_data),
      .i_done         (i_sb_rd_done),
      .i_err          (i_sb_rd_err),
      .o_abort        (o_sb_rd_abort),
      .o_avail        (stored_avail),
      .o_read_ptr     (stored_read_ptr),
      .i_consume      (stored_consume),
      .i_consume_count(stored_consume_count),
      .i_gather_ptr   (stored_gather_ptr),
      .o_gather       (stored_bytes)
  );

  // WALK
  stn_ratedm_walk u_walk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           ((state_r == ST_IDLE) && i_start),
      .i_init            (walk_init),
      .i_start_col       (start_col_r),
      .i_first_left      (ncb_r - k0_r),
      .i_ncb             (ncb_r),
      .i_rows            (rows_r),
      .i_job             (job_geom_r),
      .i_perm            (perm_r),
      .i_stop            (stop_r),
      .o_finished        (walk_finished),
      .i_avail           (ring_avail),
      .i_left            (ring_left),
      .i_read_ptr        (ring_read_ptr),
      .o_consume         (ring_consume),
      .o_consume_count   (ring_consume_count),
      .o_gather_ptr      (gather_ptr),
      .o_gather_rank     (gather_rank),
      .i_gather          (gather_bytes),
      .i_sb_read         (sb_read_r),
      .i_sb_avail        (stored_avail),
      .i_sb_read_ptr     (stored_read_ptr),
      .o_sb_consume      (stored_consume),
      .o_sb_consume_count(stored_consume_count),
      .o_sb_gather_ptr   (stored_gather_ptr),
      .i_sb_gather       (stored_bytes),
      .o_issue_count     (issue_count),
      .i_issue_ok        (issue_ok),
      .i_issue_end       (issue_end),
      .o_issue           (issue),
      .o_sb_valid        (sb_bytes_valid),
      .o_sb_count        (sb_bytes_count),
      .o_sb_bytes        (sb_bytes),
      .o_sb_end          (sb_bytes_end),
      .i_buf_free        (buf_free),
      .o_claim           (claim),
      .o_claim_buffer    (claim_buffer),
      .o_claim_parity    (claim_parity),
      .o_claim_a         (claim_a),
      .o_claim_b         (claim_b),
      .o_cb_wr           (cb_wr),
      .o_cb_addr         (cb_addr),
      .o_cb_data         (cb_data),
      .o_filled          (filled),
      .o_filled_buffer   (filled_buffer),
      .o_tail_wr         (tail_wr),
      .o_tail_idx        (tail_idx),
      .o_tail_value      (tail_value)
  );

  // SOFT-BUFFER BEATS
  stn_ratedm_sbpack u_sbpack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (walk_init),
      .i_enable     (sb_write_r),
      .i_tail_lane  (sb_addr_r[WORD_OFFSET_W-1:0] + k0_r[WORD_OFFSET_W-1:0]),
      .i_tail_bytes (ncb_r - k0_r),
      .i_head_lane  (sb_addr_r[WORD_OFFSET_W-1:0]),
      .i_head_bytes (k0_r),
      .i_issue_count(issue_count),
      .o_issue_ok   (issue_ok),
      .o_issue_end  (issue_end),
      .i_issue      (issue),
      .i_valid      (sb_bytes_valid),
      .i_count      (sb_bytes_count),
      .i_bytes      (sb_bytes),
      .i_end        (sb_bytes_end),
      .i_live       (sb_live),
      .i_command    (sb_second_r),
      .i_discard    (stop_r && !sb_live),
      .o_valid      (o_sb_valid),
      .i_ready      (i_sb_ready),
      .o_data       (o_sb_data),
      .o_empty      (sb_empty)
  );

  // COLUMN BUFFERS AND LOAD PORTS
  stn_ratedm_colbuf u_colbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (walk_init || stop_r),
      .o_buf_free     (buf_free),
      .o_idle         (colbuf_idle),
      .i_claim        (claim),
      .i_claim_buffer (claim_buffer),
      .i_claim_parity (claim_parity),
      .i_claim_a      (claim_a),
      .i_claim_b      (claim_b),
      .i_cb_wr        (cb_wr),
      .i_cb_addr      (cb_addr),
      .i_cb_data      (cb_data),
      .i_filled       (filled),
      .i_filled_buffer(filled_buffer),
      .o_ld1_valid    (o_ld1_valid),
      .o_ld1_field    (o_ld1_field),
      .o_ld1_row      (o_ld1_row),
      .o_ld1_value    (o_ld1_value),
      .o_ld2_valid    (o_ld2_valid),
      .o_ld2_row      (o_ld2_row),
      .o_ld2_value    (o_ld2_value)
  );

  stn_ratedm_tail u_tail (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (walk_init || stop_r),
      .o_idle      (tail_idle),
      .i_wr        (tail_wr),
      .i_idx       (tail_idx),
      .i_value     (tail_value),
      .o_tail_valid(o_tail_valid),
      .o_tail_index(o_tail_index),
      .o_tail_value(o_tail_value)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start || !o_busy);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_llr_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_cmd_valid && !i_llr_cmd_ready |=> o_llr_cmd_valid && $stable(
      o_llr_cmd_addr
  ) && $stable(
      o_llr_cmd_bytes
  ));

  a_sb_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_cmd_valid && !i_sb_cmd_ready |=> o_sb_cmd_valid && $stable(
      o_sb_cmd_addr
  ) && $stable(
      o_sb_cmd_bytes
  ));

  // Data is held until taken, unless the command has ended
  a_sb_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_valid && !i_sb_ready && !i_sb_done |=> o_sb_valid && $stable(
      o_sb_data
  ));

  // At most the two commands of a walk are held, and the second follows the first
  a_sb_cmd_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sb_held_r <= 2'd2) && !(o_sb_cmd_valid && (sb_held_r == 2'd2)) &&
      !(i_sb_done && (sb_held_r == '0)) && !(sb_second_r && !sb_command_r));

  a_abort_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_llr_abort || llr_live_r) && (!o_sb_abort || sb_live));

  // A repeated walk reads back the soft-buffer output, so it needs one
  a_repeat_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !next_walk || sb_write_r);

  // The read-back of a walk starts after every write response of the walk before
  a_read_back_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !next_walk || sb_complete_r);

  a_k0_below_ncb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_init || (k0_r < ncb_r));

  // Every walk writes each position of the set exactly once and gives the soft buffer Ncb bytes
  logic [2:0][K_MAX-1:0] written_r;
  logic [TAIL_VALUES-1:0] tail_written_r;
  logic [CB_W:0] sb_bytes_sent_r;
  logic [K_W-1:0] segment;

  assign segment = k_r >> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ((state_r == ST_IDLE) && i_start) || walk_init) begin
      // The 18,432-bit check map is wider than the replication limit of lint
      // verilator lint_off WIDTHCONCAT
      written_r       <= '0;
      // verilator lint_on WIDTHCONCAT
      tail_written_r  <= '0;
      sb_bytes_sent_r <= '0;
    end else begin
      for (int unsigned b = 0; b < LANES; b++) begin
        if (o_ld1_valid[b]) begin
          a_ld1_row : assert (o_ld1_row[b] < ROW_W'(segment));
          a_ld1_field : assert (o_ld1_field[b] != LLR_FIELD_PAR2);
          a_ld1_once :
          assert (!written_r[o_ld1_field[b]==LLR_FIELD_PAR1][b*int'(segment)+int'(o_ld1_row[b])]);
          written_r[o_ld1_field[b]==LLR_FIELD_PAR1][b*int'(segment)+int'(o_ld1_row[b])] <= 1'b1;
        end
        if (o_ld2_valid[b]) begin
          a_ld2_row : assert (o_ld2_row[b] < ROW_W'(segment));
          a_ld2_once : assert (!written_r[2][b*int'(segment)+int'(o_ld2_row[b])]);
          written_r[2][b*int'(segment)+int'(o_ld2_row[b])] <= 1'b1;
        end
      end
      if (o_tail_valid) begin
        a_tail_once : assert (!tail_written_r[o_tail_index]);
        tail_written_r[o_tail_index] <= 1'b1;
      end
      if (sb_bytes_valid) begin
        sb_bytes_sent_r <= sb_bytes_sent_r + (CB_W + 1)'(sb_bytes_count);
      end
      if (done_r && (status_r == STATUS_OK)) begin
        for (int unsigned s = 0; s < 3; s++) begin
          for (int unsigned n = 0; n < K_MAX; n++) begin
            a_set_complete : assert ((n >= 32'(k_r)) || written_r[s][n]);
          end
        end
        a_tails_complete : assert (&tail_written_r);
        a_sb_bytes : assert (!sb_write_r || (sb_bytes_sent_r == (CB_W + 1)'(ncb_r)));
      end
    end
  end
`endif

endmodule
