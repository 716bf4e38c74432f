// Radix-2 sliding-window SISO engine for one segment of a constituent decoder.
module stn_siso
  import stn_pkg::*;
  import stn_siso_pkg::*;
#(
    parameter bit FIRST = 1'b0,  // engine 0, alpha starts at state 0
    parameter bit LAST  = 1'b0   // engine 3, beta starts from the tail
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // PER JOB
    input  dec_mode_e                                i_mode,
    input  logic        [     SCALE_W-1:0]           i_scale,
    input  logic        [       SEG_W-1:0]           i_seg_len,
    // Only engine 3 reads the tail
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ TAIL_VALUES-1:0][CH_W-1:0] i_tail,
    /* verilator lint_on UNUSEDSIGNAL */
    // PER HALF-ITERATION
    input  logic                                     i_start,
    input  logic                                     i_dec,
    input  logic                                     i_first_job,
    input  logic                                     i_first_dec,
    input  logic        [ESD_THRESH_W-1:0]           i_esd_thresh,
    input  logic                                     i_esd_decide,
    input  logic                                     i_esd_read,
    input  logic                                     i_abort,
    // STAGES
    input  logic                                     i_in_valid,
    input  siso_in_t                                 i_in,
    output logic                                     o_out_valid,
    output siso_out_t                                o_out,
    output logic                                     o_done,
    // SEGMENT EXCHANGE
    output logic                                     o_seg_alpha_valid,
    output metric_vec_t                              o_seg_alpha,
    output logic                                     o_seg_beta_valid,
    output metric_vec_t                              o_seg_beta,
    // Engines 0 and 3 have no sender on one side
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     i_seg_alpha_valid,  // from engine t - 1
    input  metric_vec_t                              i_seg_alpha,
    input  logic                                     i_seg_beta_valid,   // from engine t + 1
    input  metric_vec_t                              i_seg_beta,
    /* verilator lint_on UNUSEDSIGNAL */
    // ACCESS STROBES, one per wrapper enable
    output logic                                     o_acc_metric_rd,
    output logic                                     o_acc_metric_wr,
    output logic                                     o_acc_decided_rd,
    output logic                                     o_acc_decided_wr,
    output logic                                     o_acc_boundary_rd,
    output logic                                     o_acc_boundary_wr
);

  typedef enum logic {
    ST_IDLE,
    ST_RUN
  } state_e;

  localparam metric_t IMPOSSIBLE = MET_W'(MET_FLOOR);
  localparam metric_vec_t ORIGIN_ALPHA = {{(STATES - 1) {IMPOSSIBLE}}, metric_t'(0)};
  localparam int unsigned READ_DELAY = 3;  // address register, RAM, read data register

  function automatic logic [BOUNDARY_ADDR_W-1:0] boundary_addr(input logic dec,
                                                               input logic [WIN_IDX_W-1:0] window);
    return dec ? BOUNDARY_ADDR_W'(WIN_MAX) + BOUNDARY_ADDR_W'(window) : BOUNDARY_ADDR_W'(window);
  endfunction

  // HALF-ITERATION CONTROL
  state_e state_r;
  logic start;
  logic run;
  logic finish;
  logic dec_r;
  logic first_job_r;
  logic first_dec_r;
  logic log_map_r;
  logic [SCALE_W-1:0] scale_r;
  logic [SEG_W-1:0] seg_len_r;

  assign start = i_start && (state_r == ST_IDLE);
  assign run   = (state_r == ST_RUN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
    end else if (start) begin
      state_r <= ST_RUN;
    end else if (finish) begin
      state_r <= ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      dec_r       <= i_dec;
      first_job_r <= i_first_job;
      first_dec_r <= i_first_dec;
      log_map_r   <= (i_mode == MODE_LOG_MAP);
      scale_r     <= i_scale;
      seg_len_r   <= i_seg_len;
    end
  end

  // INPUT COUNT
  logic [SEG_W-1:0] in_count_r;
  logic in_accept;
  logic in_last;

  assign in_accept = i_in_valid && run && (in_count_r != seg_len_r);
  assign in_last   = run && (in_count_r == seg_len_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      in_count_r <= '0;
    end else if (in_accept) begin
      in_count_r <= in_count_r + 1'b1;
    end
  end

  // FORWARD START VECTOR
  metric_vec_t start_alpha;

  if (FIRST) begin : g_origin
    assign start_alpha = ORIGIN_ALPHA;
  end else begin : g_exchange_alpha
    // Engine t - 1 sends its segment-end alpha long after this engine took
    // its own start vector, so the store is written directly.
    metric_vec_t seg_alpha_store[2];

    always_ff @(posedge i_clk) begin
      if (run && i_seg_alpha_valid) begin
        seg_alpha_store[dec_r] <= i_seg_alpha;
      end
    end

    assign start_alpha = i_first_dec ? '0 : seg_alpha_store[i_dec];
  end

  // FORWARD UNIT
  logic rec_valid;
  metric_vec_t rec_alpha;
  metric_t rec_norm;
  stage_t rec_stage;
  logic fwd_end_valid;
  metric_vec_t fwd_end_alpha;

  stn_siso_fwd u_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_abort),
      .i_log_map    (log_map_r),
      .i_first_job  (first_job_r),
      .i_load       (start),
      .i_start_alpha(start_alpha),
      .i_in_valid   (in_accept),
      .i_in_last    (in_last),
      .i_in         (i_in),
      .o_rec_valid  (rec_valid),
      .o_rec_alpha  (rec_alpha),
      .o_rec_norm   (rec_norm),
      .o_rec_stage  (rec_stage),
      .o_end_valid  (fwd_end_valid),
      .o_end_alpha  (fwd_end_alpha)
  );

  assign o_seg_alpha_valid = fwd_end_valid;
  assign o_seg_alpha = fwd_end_alpha;

  // RECORD WRITES
  // The backward unit starts in the cycle after the last stage of window 0
  // is written.
  logic [SEG_W-1:0] rec_index_r;
  logic [SEG_W-1:0] seg_last_stage;
  logic [SEG_W-1:0] window0_last_stage;
  logic [BUF_ADDR_W-1:0] rec_addr;
  logic bwd_go;

  assign seg_last_stage = seg_len_r - 1'b1;
  assign window0_last_stage = (seg_last_stage[SEG_W-1:POS_W] == '0) ? seg_last_stage :
      SEG_W'(WIN_LEN - 1);
  assign rec_addr = rec_index_r[BUF_ADDR_W-1:0];
  assign bwd_go = rec_valid && (rec_index_r == window0_last_stage);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      rec_index_r <= '0;
    end else if (rec_valid) begin
      rec_index_r <= rec_index_r + 1'b1;
    end
  end

  // EARLY STATE DECISION
  logic bwd_rd;
  logic [BUF_ADDR_W-1:0] bwd_addr;
  logic [BUF_ADDR_W-1:0] bwd_addr_r;
  logic esd_write;
  logic esd_decided;
  logic esd_accept;
  logic [STATE_W-1:0] esd_state;
  metric_vec_t esd_alpha;
  logic esd_bwd_decided;
  logic esd_decided_rd;
  logic esd_decided_wr;
  logic [STATE_W-1:0] esd_bwd_state;
  logic esd_bit_valid;
  logic esd_bit;

  stn_esd u_esd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_abort),
      .i_start         (start),
      .i_dec           (i_dec),
      .i_seg_len       (i_seg_len),
      .i_thresh        (i_esd_thresh),
      .i_decide        (i_esd_decide),
      .i_read          (i_esd_read),
      .i_origin        (FIRST),
      .i_fwd_valid     (rec_valid),
      .i_fwd_alpha     (rec_alpha),
      .o_fwd_write     (esd_write),
      .o_fwd_alpha     (esd_alpha),
      .o_fwd_decided   (esd_decided),
      .o_fwd_accept    (esd_accept),
      .o_fwd_state     (esd_state),
      .i_bwd_addr      (bwd_addr),
      .o_bwd_decided   (esd_bwd_decided),
      .o_bwd_state     (esd_bwd_state),
      .i_bit_addr      (bwd_addr_r),
      .o_bit_valid     (esd_bit_valid),
      .o_bit           (esd_bit),
      .o_acc_decided_rd(esd_decided_rd),
      .o_acc_decided_wr(esd_decided_wr)
  );

  // STAGE ARRAYS
  // A decided stage skips the alpha array in both directions, and the
  // implied vector replaces its read data.
  logic array_wr;
  logic array_rd;
  logic alpha_wr;
  logic alpha_rd;

  assign array_wr = rec_valid;
  assign array_rd = bwd_rd;
  assign alpha_wr = esd_write;
  assign alpha_rd = bwd_rd && !esd_bwd_decided;

  // RAM PORT REGISTERS
  // Each array has its own registers on every input, so they can sit beside
  // its macros. The copies are kept apart on purpose (keep), because synthesis
  // would merge them into one flop that drives every array.
  logic alpha_wr_r;
  logic alpha_rd_r;
  logic [BUF_ADDR_W-1:0] alpha_waddr_r;
  logic [BUF_ADDR_W-1:0] alpha_raddr_r;
  metric_vec_t alpha_wdata_r;
  logic norm_wr_r;
  logic norm_rd_r;
  logic [BUF_ADDR_W-1:0] norm_waddr_r;
  logic [BUF_ADDR_W-1:0] norm_raddr_r;
  metric_t norm_wdata_r;
  logic stage_wr_r;
  logic stage_rd_r;
  logic [BUF_ADDR_W-1:0] stage_waddr_r;
  logic [BUF_ADDR_W-1:0] stage_raddr_r;
  stage_t stage_wdata_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      alpha_wr_r <= 1'b0;
      alpha_rd_r <= 1'b0;
    end else begin
      alpha_wr_r <= alpha_wr;
      alpha_rd_r <= alpha_rd;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    alpha_waddr_r <= rec_addr;
    alpha_raddr_r <= bwd_addr;
    alpha_wdata_r <= esd_alpha;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      norm_wr_r <= 1'b0;
      norm_rd_r <= 1'b0;
    end else begin
      norm_wr_r <= array_wr;
      norm_rd_r <= array_rd;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    norm_waddr_r <= rec_addr;
    norm_raddr_r <= bwd_addr;
    norm_wdata_r <= rec_norm;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stage_wr_r <= 1'b0;
      stage_rd_r <= 1'b0;
    end else begin
      stage_wr_r <= array_wr;
      stage_rd_r <= array_rd;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    stage_waddr_r <= rec_addr;
    stage_raddr_r <= bwd_addr;
    stage_wdata_r <= rec_stage;
  end

  // ARRAYS
  logic alpha_wr_en;
  logic alpha_rd_en;
  logic norm_wr_en;
  logic norm_rd_en;
  logic stage_wr_en;
  logic stage_rd_en;
  metric_vec_t ram_alpha;
  metric_vec_t ram_alpha_r;
  metric_t rd_norm;
  stage_t rd_stage;

  // The port registers are unknown until the first edge in reset
  assign alpha_wr_en = i_rst_n && alpha_wr_r;
  assign alpha_rd_en = i_rst_n && alpha_rd_r;
  assign norm_wr_en  = i_rst_n && norm_wr_r;
  assign norm_rd_en  = i_rst_n && norm_rd_r;
  assign stage_wr_en = i_rst_n && stage_wr_r;
  assign stage_rd_en = i_rst_n && stage_rd_r;

  stn_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(METRIC_VEC_W)
  ) u_alpha_ram (
      .i_clk  (i_clk),
      .i_wr   (alpha_wr_en),
      .i_waddr(alpha_waddr_r),
      .i_wdata(alpha_wdata_r),
      .i_wmask({METRIC_VEC_W{1'b1}}),
      .i_rd   (alpha_rd_en),
      .i_raddr(alpha_raddr_r),
      .o_rdata(ram_alpha)
  );

  // The macro outputs load this register alone
  always_ff @(posedge i_clk) begin
    ram_alpha_r <= ram_alpha;
  end

  stn_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(MET_W)
  ) u_norm_ram (
      .i_clk  (i_clk),
      .i_wr   (norm_wr_en),
      .i_waddr(norm_waddr_r),
      .i_wdata(norm_wdata_r),
      .i_wmask({MET_W{1'b1}}),
      .i_rd   (norm_rd_en),
      .i_raddr(norm_raddr_r),
      .o_rdata(rd_norm)
  );

  stn_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(STAGE_W)
  ) u_stage_ram (
      .i_clk  (i_clk),
      .i_wr   (stage_wr_en),
      .i_waddr(stage_waddr_r),
      .i_wdata(stage_wdata_r),
      .i_wmask({STAGE_W{1'b1}}),
      .i_rd   (stage_rd_en),
      .i_raddr(stage_raddr_r),
      .o_rdata(rd_stage)
  );

  // IMPLIED VECTOR AND DECIDED BIT
  // The record of stn_esd is read with the backward request and the decided
  // bit a cycle later, while the entry still holds this stage. Both wait here
  // for the registered alpha read data.
  logic [READ_DELAY-1:0] implied_r;
  logic [READ_DELAY-1:0][STATE_W-1:0] implied_state_r;
  logic [READ_DELAY-2:0] bit_valid_r;
  logic [READ_DELAY-2:0] bit_r;
  metric_vec_t implied_alpha;
  metric_vec_t rd_alpha;

  always_ff @(posedge i_clk) begin
    bwd_addr_r      <= bwd_addr;
    implied_r       <= {implied_r[READ_DELAY-2:0], esd_bwd_decided};
    implied_state_r <= {implied_state_r[READ_DELAY-2:0], esd_bwd_state};
    bit_valid_r     <= {bit_valid_r[READ_DELAY-3:0], esd_bit_valid};
    bit_r           <= {bit_r[READ_DELAY-3:0], esd_bit};
  end

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      implied_alpha[s] = (implied_state_r[READ_DELAY-1] == STATE_W'(s)) ? '0 : IMPOSSIBLE;
    end
  end

  assign rd_alpha = implied_r[READ_DELAY-1] ? implied_alpha : ram_alpha_r;

  // BACKWARD UNIT
  logic win_next;
  logic [WIN_IDX_W-1:0] win_next_index;
  logic win_next_last;
  metric_vec_t start_beta;
  logic bwd_end_valid;
  logic [WIN_IDX_W-1:0] bwd_end_window;
  metric_vec_t bwd_end_beta;
  logic ext_in_valid;
  logic ext_in_last;
  metric_vec_t ext_in_beta;
  stage_t ext_in_stage;

  stn_siso_bwd u_bwd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_abort),
      .i_log_map       (log_map_r),
      .i_seg_len       (seg_len_r),
      .i_go            (bwd_go),
      .o_rd            (bwd_rd),
      .o_rd_addr       (bwd_addr),
      .i_rd_norm       (rd_norm),
      .i_rd_stage      (rd_stage),
      .o_win_next      (win_next),
      .o_win_next_index(win_next_index),
      .o_win_next_last (win_next_last),
      .i_start_beta    (start_beta),
      .o_end_valid     (bwd_end_valid),
      .o_end_window    (bwd_end_window),
      .o_end_beta      (bwd_end_beta),
      .o_ext_valid     (ext_in_valid),
      .o_ext_last      (ext_in_last),
      .o_ext_beta      (ext_in_beta),
      .o_ext_stage     (ext_in_stage)
  );

  assign o_seg_beta_valid = bwd_end_valid && (bwd_end_window == '0);
  assign o_seg_beta = bwd_end_beta;

  // BOUNDARY MEMORY
  // Window w starts from the vector window w + 1 ended with in the previous
  // half-iteration of the decoder. The read is requested a cycle before the
  // window's first array request, because its data is registered too. Writes
  // come four cycles after that read, so the two never meet.
  logic boundary_rd;
  logic boundary_wr;
  logic [BOUNDARY_ADDR_W-1:0] boundary_waddr;
  logic [BOUNDARY_ADDR_W-1:0] boundary_raddr;
  logic boundary_rd_r;
  logic boundary_wr_r;
  logic [BOUNDARY_ADDR_W-1:0] boundary_addr_r;
  metric_vec_t boundary_wdata_r;
  logic boundary_rd_en;
  logic boundary_wr_en;
  metric_vec_t boundary_rdata;
  metric_vec_t boundary_rdata_r;

  assign boundary_rd = win_next && !win_next_last && !first_dec_r;
  assign boundary_wr = bwd_end_valid && (bwd_end_window != '0);
  assign boundary_waddr = boundary_addr(dec_r, bwd_end_window);
  assign boundary_raddr = boundary_addr(dec_r, win_next_index + 1'b1);

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      boundary_rd_r <= 1'b0;
      boundary_wr_r <= 1'b0;
    end else begin
      boundary_rd_r <= boundary_rd;
      boundary_wr_r <= boundary_wr;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    boundary_addr_r  <= boundary_wr ? boundary_waddr : boundary_raddr;
    boundary_wdata_r <= bwd_end_beta;
  end

  assign boundary_rd_en = i_rst_n && boundary_rd_r;
  assign boundary_wr_en = i_rst_n && boundary_wr_r;

  stn_ram_1p #(
      .DEPTH(BOUNDARY_DEPTH),
      .WIDTH(METRIC_VEC_W)
  ) u_boundary_ram (
      .i_clk  (i_clk),
      .i_rd   (boundary_rd_en),
      .i_wr   (boundary_wr_en),
      .i_addr (boundary_addr_r),
      .i_wdata(boundary_wdata_r),
      .i_wmask({METRIC_VEC_W{1'b1}}),
      .o_rdata(boundary_rdata)
  );

  // The macro outputs load this register alone
  always_ff @(posedge i_clk) begin
    boundary_rdata_r <= boundary_rdata;
  end

  // BACKWARD START VECTOR
  logic start_from_segment_r;
  metric_vec_t segment_end_beta;
  metric_vec_t window_end_beta;

  always_ff @(posedge i_clk) begin
    if (win_next) begin
      start_from_segment_r <= win_next_last;
    end
  end

  if (LAST) begin : g_tail
    logic tail_valid;

    stn_siso_tail u_tail (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_load (start),
        .i_dec  (i_dec),
        .i_tail (i_tail),
        .o_valid(tail_valid),
        .o_beta (segment_end_beta)
    );
  end else begin : g_exchange_beta
    // Engine t + 1 sends its segment-start beta early in the half-iteration,
    // before this engine's last window has used the old one, so it waits in
    // a holding register until the half-iteration ends.
    // The engines run in lockstep, so the beta always arrives before this
    // engine finishes (a_seg_beta_before_finish).
    metric_vec_t seg_beta_store  [2];
    metric_vec_t seg_beta_hold_r;

    always_ff @(posedge i_clk) begin
      if (run && i_seg_beta_valid) begin
        seg_beta_hold_r <= i_seg_beta;
      end
      if (finish) begin
        seg_beta_store[dec_r] <= seg_beta_hold_r;
      end
    end

    assign segment_end_beta = first_dec_r ? '0 : seg_beta_store[dec_r];
  end

  assign window_end_beta = first_dec_r ? '0 : boundary_rdata_r;
  assign start_beta = start_from_segment_r ? segment_end_beta : window_end_beta;

  // EXTRINSIC UNIT
  logic ext_valid;

  logic ext_last;
  siso_out_t ext_out;
  logic done_r;

  stn_siso_ext u_ext (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_abort),
      .i_log_map  (log_map_r),
      .i_scale    (scale_r),
      .i_first_job(first_job_r),
      .i_valid    (ext_in_valid),
      .i_last     (ext_in_last),
      .i_alpha    (rd_alpha),
      .i_beta     (ext_in_beta),
      .i_stage    (ext_in_stage),
      .i_bit_valid(bit_valid_r[READ_DELAY-2]),
      .i_bit      (bit_r[READ_DELAY-2]),
      .o_valid    (ext_valid),
      .o_last     (ext_last),
      .o_out      (ext_out)
  );

  assign finish = ext_valid && ext_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
    end
  end

  assign o_out_valid = ext_valid;
  assign o_out = ext_out;
  assign o_done = done_r;

  // ACCESS STROBES
  // A strobe is high in the cycle after its RAM enable. The alpha and boundary
  // strobes follow kept copies of the enable registers, so the macro enable
  // nets carry no extra load.
  logic metric_rd_copy_r;
  logic metric_wr_copy_r;
  logic boundary_rd_copy_r;
  logic boundary_wr_copy_r;
  logic acc_metric_rd_r;
  logic acc_metric_wr_r;
  logic acc_decided_rd_r;
  logic acc_decided_wr_r;
  logic acc_boundary_rd_r;
  logic acc_boundary_wr_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      metric_rd_copy_r   <= 1'b0;
      metric_wr_copy_r   <= 1'b0;
      boundary_rd_copy_r <= 1'b0;
      boundary_wr_copy_r <= 1'b0;
    end else begin
      metric_rd_copy_r   <= alpha_rd;
      metric_wr_copy_r   <= alpha_wr;
      boundary_rd_copy_r <= boundary_rd;
      boundary_wr_copy_r <= boundary_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_metric_rd_r   <= 1'b0;
      acc_metric_wr_r   <= 1'b0;
      acc_decided_rd_r  <= 1'b0;
      acc_decided_wr_r  <= 1'b0;
      acc_boundary_rd_r <= 1'b0;
      acc_boundary_wr_r <= 1'b0;
    end else begin
      acc_metric_rd_r   <= metric_rd_copy_r;
      acc_metric_wr_r   <= metric_wr_copy_r;
      acc_decided_rd_r  <= esd_decided_rd;
      acc_decided_wr_r  <= esd_decided_wr;
      acc_boundary_rd_r <= boundary_rd_copy_r;
      acc_boundary_wr_r <= boundary_wr_copy_r;
    end
  end

  assign o_acc_metric_rd   = acc_metric_rd_r;
  assign o_acc_metric_wr   = acc_metric_wr_r;
  assign o_acc_decided_rd  = acc_decided_rd_r;
  assign o_acc_decided_wr  = acc_decided_wr_r;
  assign o_acc_boundary_rd = acc_boundary_rd_r;
  assign o_acc_boundary_wr = acc_boundary_wr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SEG_W-1:0] out_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      out_count_r <= '0;
    end else if (o_out_valid) begin
      out_count_r <= out_count_r + 1'b1;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start && i_mode == MODE_MAX_LOG) |-> (int'(i_scale) >= 1) && (int'(i_scale) <= 16));

  a_in_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid |-> run && (in_count_r != seg_len_r));

  a_in_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (run && in_count_r != '0 && in_count_r != seg_len_r) |-> i_in_valid);

  a_out_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> run);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> out_count_r == seg_len_r);

  a_metric_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage_wr_r && stage_rd_r && (stage_waddr_r == stage_raddr_r)));

  // Every stored alpha read back as signed 10 bits lies in [-511, 0]
  logic alpha_read_ok;

  assign alpha_read_ok = alpha_in_range(rd_alpha);

  a_alpha_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ext_in_valid |-> alpha_read_ok);

  // The register copies hold the same values
  a_port_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (norm_wr_r == stage_wr_r) && (norm_rd_r == stage_rd_r) &&
      (alpha_waddr_r == norm_waddr_r) && (norm_waddr_r == stage_waddr_r) &&
      (alpha_raddr_r == norm_raddr_r) && (norm_raddr_r == stage_raddr_r) &&
      (metric_rd_copy_r == alpha_rd_r) && (metric_wr_copy_r == alpha_wr_r) &&
      (boundary_rd_copy_r == boundary_rd_r) && (boundary_wr_copy_r == boundary_wr_r));

  // Decided stages as the forward side saw them, against the read gating
  logic [BUF_DEPTH-1:0] decided_shadow_r;

  always_ff @(posedge i_clk) begin
    if (rec_valid) begin
      decided_shadow_r[rec_addr] <= esd_decided;
    end
  end

  a_decided_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      array_rd |-> (alpha_rd == !decided_shadow_r[bwd_addr]));

  a_decided_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esd_decided |-> !alpha_wr);

  a_accepted_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      esd_accept |-> esd_decided && (rec_alpha[esd_state] == '0));

  a_boundary_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(boundary_rd_r && boundary_wr_r));

  if (LAST) begin : g_tail_check
    a_tail_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (win_next && win_next_last) |-> g_tail.tail_valid);
  end else begin : g_seg_beta_check
    logic seg_beta_seen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || start) begin
        seg_beta_seen_r <= 1'b0;
      end else if (run && i_seg_beta_valid) begin
        seg_beta_seen_r <= 1'b1;
      end
    end

    a_seg_beta_in_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_beta_valid |-> run);

    a_seg_beta_before_finish :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> seg_beta_seen_r);
  end

  if (!FIRST) begin : g_seg_alpha_check
    a_seg_alpha_in_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_alpha_valid |-> run);
  end
`endif

endmodule
