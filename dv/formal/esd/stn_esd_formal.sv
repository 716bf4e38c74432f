// Formal harness that drives one stn_esd through any legal sequence of passes at a small W.
module stn_esd_formal
  import stn_pkg::*;
#(
    parameter  int unsigned SEG           = 10,  // W of every pass
    parameter  bit          CHECK_DECIDE  = 1'b1,
    parameter  bit          CHECK_VECTOR  = 1'b1,
    parameter  bit          CHECK_RECORD  = 1'b1,
    localparam int unsigned RECORD_ADDR_W = $clog2(2 * WIN_LEN),
    localparam int unsigned COUNT_W       = 8
) (
    input logic                     i_clk,
    input logic                     i_reset_request,  // reset in any later cycle
    input logic                     i_flush_request,
    input logic                     i_start_request,
    input logic                     i_stream_request,  // first stage of the stream, once allowed
    input logic                     i_dec,
    input logic [ ESD_THRESH_W-1:0] i_thresh,
    input logic                     i_decide,
    input logic                     i_read,
    input metric_vec_t              i_alpha,
    input logic [RECORD_ADDR_W-1:0] i_bwd_addr,
    input logic [RECORD_ADDR_W-1:0] i_bit_addr
);

  // Initial values are allowed here because the harness is never synthesized
  logic [COUNT_W-1:0] cycle_r = '0;
  logic               rst_n;
  logic               flush;
  logic               start;
  logic               read;
  logic               fwd_valid;
  logic               pending_r = 1'b0;  // started, stream not finished
  logic               streaming_r = 1'b0;
  logic [COUNT_W-1:0] since_start_r = '0;
  logic [  SEG_W-1:0] stage_r = '0;
  logic               write_pending_r = 1'b0;
  logic [        1:0] first_pass_r = '0;  // decoder had its first decision pass in this job
  logic               legal_alpha;

  logic               fwd_write;
  metric_vec_t        fwd_alpha;
  logic               fwd_decided;
  logic               fwd_accept;
  logic [STATE_W-1:0] fwd_state;
  logic               bwd_decided;
  logic [STATE_W-1:0] bwd_state;
  logic               bit_valid;
  logic               bit_value;
  logic               acc_rd;
  logic               acc_wr;

  // SEQUENCE
  // Reset in cycle 0 and whenever requested. A pass starts only when no
  // stream or word write is pending, and reads the memory only after the
  // decoder's first decision pass of the job.
  assign rst_n = cycle_r != '0 && !i_reset_request;
  assign flush = rst_n && i_flush_request;
  assign read = i_read && i_decide && first_pass_r[i_dec];
  assign start = rst_n && !flush && i_start_request && !pending_r && !write_pending_r;
  assign fwd_valid = rst_n && !flush && pending_r &&
      (streaming_r || (since_start_r >= COUNT_W'(3) && i_stream_request));

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
    write_pending_r <= fwd_valid && stage_r == SEG_W'(SEG - 1);
    if (!rst_n || flush) begin
      pending_r <= 1'b0;
      streaming_r <= 1'b0;
      first_pass_r <= '0;
      write_pending_r <= 1'b0;
    end else if (start) begin
      pending_r <= 1'b1;
      streaming_r <= 1'b0;
      since_start_r <= '0;
      stage_r <= '0;
      if (i_decide && !read) begin
        first_pass_r[i_dec] <= 1'b1;
      end
    end else if (pending_r) begin
      if (since_start_r != '1) begin
        since_start_r <= since_start_r + 1'b1;
      end
      if (fwd_valid) begin
        streaming_r <= 1'b1;
        stage_r <= stage_r + 1'b1;
        if (stage_r == SEG_W'(SEG - 1)) begin
          pending_r <= 1'b0;
          streaming_r <= 1'b0;
        end
      end
    end
  end

  // Stored-alpha rule: every state in [-511, 0] and at least one zero
  always_comb begin
    logic any_zero;
    legal_alpha = 1'b1;
    any_zero = 1'b0;
    for (int s = 0; s < STATES; s++) begin
      if (i_alpha[s] == '0) begin
        any_zero = 1'b1;
      end else if (!i_alpha[s][MET_W-1] || i_alpha[s] == {1'b1, {(MET_W - 1) {1'b0}}}) begin
        legal_alpha = 1'b0;
      end
    end
    legal_alpha = legal_alpha && any_zero;
  end

  // Record reads stay within the stages a pass writes, plus two never written
  always_comb begin
    if (fwd_valid) begin
      assume (legal_alpha);
    end
    assume (int'(i_bwd_addr) < SEG + 2 && int'(i_bit_addr) < SEG + 2);
  end

  // UNIT UNDER PROOF
  stn_esd u_esd (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_start         (start),
      .i_dec           (i_dec),
      .i_seg_len       (SEG_W'(SEG)),
      .i_thresh        (i_thresh),
      .i_decide        (i_decide),
      .i_read          (read),
      .i_fwd_valid     (fwd_valid),
      .i_fwd_alpha     (i_alpha),
      .o_fwd_write     (fwd_write),
      .o_fwd_alpha     (fwd_alpha),
      .o_fwd_decided   (fwd_decided),
      .o_fwd_accept    (fwd_accept),
      .o_fwd_state     (fwd_state),
      .i_bwd_addr      (i_bwd_addr),
      .o_bwd_decided   (bwd_decided),
      .o_bwd_state     (bwd_state),
      .i_bit_addr      (i_bit_addr),
      .o_bit_valid     (bit_valid),
      .o_bit           (bit_value),
      .o_acc_decided_rd(acc_rd),
      .o_acc_decided_wr(acc_wr)
  );

  // PROPERTIES
  stn_esd_props #(
      .SEG_CAP     (SEG),
      .CHECK_DECIDE(CHECK_DECIDE),
      .CHECK_VECTOR(CHECK_VECTOR),
      .CHECK_RECORD(CHECK_RECORD)
  ) u_props (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_start         (start),
      .i_dec           (i_dec),
      .i_seg_len       (SEG_W'(SEG)),
      .i_thresh        (i_thresh),
      .i_decide        (i_decide),
      .i_read          (read),
      .i_fwd_valid     (fwd_valid),
      .i_fwd_alpha     (i_alpha),
      .o_fwd_write     (fwd_write),
      .o_fwd_alpha     (fwd_alpha),
      .o_fwd_decided   (fwd_decided),
      .o_fwd_accept    (fwd_accept),
      .o_fwd_state     (fwd_state),
      .i_bwd_addr      (i_bwd_addr),
      .o_bwd_decided   (bwd_decided),
      .o_bwd_state     (bwd_state),
      .i_bit_addr      (i_bit_addr),
      .o_bit_valid     (bit_valid),
      .o_bit           (bit_value),
      .o_acc_decided_rd(acc_rd),
      .o_acc_decided_wr(acc_wr)
  );

  // COVER
  // A later pass accepts a stage right after one decided in an earlier pass,
  // and a decided bit is read back from the record
  logic               read_pass_r = 1'b0;
  logic               old_neighbour_r = 1'b0;
  logic               later_accept_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (start) begin
      read_pass_r <= read;
    end
    old_neighbour_r <= rst_n && fwd_valid && fwd_decided && !fwd_accept && read_pass_r;
    if (!rst_n || flush) begin
      later_accept_r <= 1'b0;
    end else if (fwd_valid && fwd_accept && old_neighbour_r) begin
      later_accept_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (later_accept_r && bit_valid);
    end
  end

endmodule
