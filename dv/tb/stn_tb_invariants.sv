// Invariants across stn_csr, stn_sched, stn_stop and the units they start, bound into stn_top.
module stn_tb_invariants
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DESCRIPTOR HANDSHAKE AND SLOT STATE OF THE RING
    input logic                     i_desc_accept,
    input desc_t                    i_desc,
    input logic    [    SLOT_W-1:0] i_desc_slot,
    input logic    [RING_SLOTS-1:0] i_dispatched,    // dispatched, not yet reported
    input logic    [      SLOT_W:0] i_post_index,    // CQ_PI
    input logic    [      SLOT_W:0] i_dispatch_index,

    // JOBS IN THE SCHEDULER STAGES
    input logic                     i_dispatch_holds,
    input logic        [SLOT_W-1:0] i_dispatch_slot,
    input desc_t                    i_dispatch_desc,
    input logic                     i_load_holds,
    input logic        [SLOT_W-1:0] i_load_slot,
    input desc_t                    i_load_desc,
    input logic                     i_encode_holds,
    input logic        [SLOT_W-1:0] i_encode_slot,
    input desc_t                    i_encode_desc,
    input logic                     i_decode_holds,
    input job_info_t                i_decode_info,
    input logic                     i_output_holds,
    input job_info_t                i_output_info,
    input logic                     i_report_holds,
    input job_info_t                i_report_info,

    // DECODE STAGE
    input logic                  i_hi_running,       // a half-iteration starts or runs
    input logic                  i_hi_buf,
    input logic                  i_verdict_valid,
    input logic                  i_verdict_stops,
    input logic                  i_verdict_buf,
    input logic                  i_result_has_buf,
    input logic                  i_result_buf,
    input logic [ PENDING_W-1:0] i_pending,
    input logic                  i_decode_sweeps,    // a state in which sweeps may be queued
    input logic [           2:0] i_reads_in_flight,

    // OUTPUT STAGE
    input logic i_output_running,
    input logic i_output_start,
    input logic i_cmd_pending,
    input logic i_read_pending,
    input logic i_write_pending,
    input logic i_output_buf,

    // OWNERS SEEN FROM THE STOPPING-UNIT PORTS OF STN_SCHED
    input logic [1:0] i_port_sweep_valid,
    input logic [1:0] i_port_sweep_buf,
    input logic [1:0] i_port_claimed,

    // HARD-DECISION BUFFERS OF STN_STOP
    input logic [1:0] i_buf_write,
    input logic [1:0] i_buf_output,
    input logic [1:0] i_queue_valid,
    input logic [1:0] i_queue_buf,
    input logic       i_out_active,
    input logic       i_out_buf,

    // UNITS STARTED BY THE STAGES
    input logic i_llr_reads,        // LLR read in the first cycle of the memory pipeline
    input logic i_llr_returns,      // read data returned to the decode stage
    input logic i_load_running,
    input logic i_load_start,
    input logic i_ratedm_busy,
    input logic i_ratedm_done,
    input logic i_encode_running,
    input logic i_encode_start,
    input logic i_enc_busy,
    input logic i_enc_done,
    input logic i_dec_stream_open,  // command taken, done not yet given
    input logic i_dec_stream_owed,  // beats of the command not yet taken
    input logic i_check_stage,      // dispatch waits for the permutation check
    input logic i_check_running,
    input logic i_check_done
);

  localparam int unsigned HOLDERS = 6;
  localparam int unsigned DISPATCH = 0;
  localparam int unsigned LOAD = 1;
  localparam int unsigned ENCODE = 2;
  localparam int unsigned DECODE = 3;
  localparam int unsigned OUTPUT = 4;
  localparam int unsigned REPORT = 5;

  // ---------------------------------------------------------------
  // JOB SHADOW
  // Tag, interrupt bit and kind of the job taken for each slot
  logic [RING_SLOTS-1:0][31:0] tag_r;
  logic [RING_SLOTS-1:0] irq_r;
  logic [RING_SLOTS-1:0] encode_r;

  always_ff @(posedge i_clk) begin
    if (i_desc_accept) begin
      tag_r[i_desc_slot]    <= i_desc.tag;
      irq_r[i_desc_slot]    <= i_desc.irq;
      encode_r[i_desc_slot] <= i_desc.job_type == JOB_ENCODE;
    end
  end

  // STAGE CONTENTS
  logic [HOLDERS-1:0] holds;
  logic [HOLDERS-1:0][SLOT_W-1:0] held_slot;
  logic [HOLDERS-1:0][31:0] held_tag;
  logic [HOLDERS-1:0] held_irq;
  logic [HOLDERS-1:0] held_encode;
  logic [HOLDERS-1:0] kind_known;  // the report register keeps no job kind

  assign holds = {
    i_report_holds,
    i_output_holds,
    i_decode_holds,
    i_encode_holds,
    i_load_holds,
    i_dispatch_holds
  };
  assign held_slot = {
    i_report_info.slot,
    i_output_info.slot,
    i_decode_info.slot,
    i_encode_slot,
    i_load_slot,
    i_dispatch_slot
  };
  assign held_tag = {
    i_report_info.tag,
    i_output_info.tag,
    i_decode_info.tag,
    i_encode_desc.tag,
    i_load_desc.tag,
    i_dispatch_desc.tag
  };
  assign held_irq = {
    i_report_info.irq,
    i_output_info.irq,
    i_decode_info.irq,
    i_encode_desc.irq,
    i_load_desc.irq,
    i_dispatch_desc.irq
  };
  assign held_encode = {1'b0, 1'b0, 1'b0, 1'b1, 1'b0, i_dispatch_desc.job_type == JOB_ENCODE};
  assign kind_known = 6'b011111;

  // Every dispatched job that is not yet reported sits in exactly one stage
  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
    logic [HOLDERS-1:0] here;

    for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
      assign here[h] = holds[h] && held_slot[h] == SLOT_W'(s);
    end

    a_job_in_one_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dispatched[s] ? $onehot(here) : here == '0);
  end

  // with the fields of that job
  for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
    a_stage_job_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        holds[h] |-> held_tag[h] == tag_r[held_slot[h]] && held_irq[h] == irq_r[held_slot[h]] &&
        (!kind_known[h] || held_encode[h] == encode_r[held_slot[h]]));
  end

  // Stage a holds an older job than stage b where AHEAD[a][b]. Age is the distance from the
  // oldest unposted slot.
  `include "stn_stage_ahead.svh"

  logic [HOLDERS-1:0][SLOT_W-1:0] held_age;

  for (genvar h = 0; h < HOLDERS; h++) begin : g_age
    assign held_age[h] = held_slot[h] - i_post_index[SLOT_W-1:0];
  end

  for (genvar a = 0; a < HOLDERS - 1; a++) begin : g_ahead
    for (genvar b = 0; b < HOLDERS - 1; b++) begin : g_behind
      if (AHEAD[a][b]) begin : g_pair
        a_stage_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            holds[a] && holds[b] |-> held_age[a] < held_age[b]);
      end
    end
  end

  // The job in dispatch is the newest one
  a_dispatch_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_holds |-> i_dispatch_slot == SLOT_W'(i_dispatch_index - 1'b1));

  // ---------------------------------------------------------------
  // HARD-DECISION BUFFERS
  // Owners read from the stage registers: the running half-iteration, the two sweep queue
  // entries, a stopping verdict on its way to the job's result, the output buffer of the
  // decoded job and its read-out
  localparam int unsigned OWNERS = 6;

  logic stopping_verdict;
  logic [1:0][OWNERS-1:0] owner;

  assign stopping_verdict = i_verdict_valid && i_verdict_stops;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    assign owner[b][0] = i_hi_running && i_hi_buf == 1'(b);
    assign owner[b][1] = i_queue_valid[0] && i_queue_buf[0] == 1'(b);
    assign owner[b][2] = i_queue_valid[1] && i_queue_buf[1] == 1'(b);
    assign owner[b][3] = i_decode_holds && stopping_verdict && !i_result_has_buf &&
        i_verdict_buf == 1'(b);
    assign owner[b][4] = i_decode_holds && i_result_has_buf && i_result_buf == 1'(b);
    assign owner[b][5] = i_output_running && i_read_pending && i_output_buf == 1'(b);

    // The buffer state of stn_stop names the owner that the stages hold
    a_write_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_write[b] == owner[b][0]);

    a_output_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_buf_output[b] == (owner[b][3] || owner[b][4] || owner[b][5]));

    a_one_stage_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(owner[b]));

    // The port view of stn_sched keeps the same output owner
    a_port_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_port_claimed[b] == (owner[b][3] || owner[b][4] || owner[b][5]));
  end

  // The port view of the sweep queue matches the queue of stn_stop
  a_port_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_sweep_valid == i_queue_valid &&
      (!i_queue_valid[0] || i_port_sweep_buf[0] == i_queue_buf[0]) &&
      (!i_queue_valid[1] || i_port_sweep_buf[1] == i_queue_buf[1]));

  // Half-iterations waiting for a verdict, counted by both units. A stopping verdict empties
  // the queue.
  a_pending_sweeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stopping_verdict ? i_queue_valid == '0 :
      int'(i_pending) == $countones(i_queue_valid) + int'(i_verdict_valid));

  a_result_queue_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decode_holds && i_result_has_buf |-> i_queue_valid == '0 && !stopping_verdict);

  a_queue_of_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_valid != '0 |-> i_decode_sweeps);

  // Cycles in which the rules above see a second sweep entry (c_queue_full of stn_stop)
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_queue_valid[1]) begin
      stn_tb_pkg::stn_tb_cover::hit("stop_queue_full");
    end
  end

  // The read-out runs exactly while the output stage waits for it, from its own buffer
  a_readout_of_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_active == (i_output_running && i_read_pending && !i_output_start));

  a_readout_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_active |-> i_out_buf == i_output_buf);

  // ---------------------------------------------------------------
  // UNITS STARTED BY THE STAGES
  // LLR reads in the memory pipeline are the ones the decode stage counts
  a_reads_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_reads_in_flight) == int'(i_llr_reads) + int'(i_llr_returns));

  // Rate recovery and the encoder run only for the stage that started them, and a running
  // stage has started its unit
  logic ratedm_active;
  logic enc_active;

  assign ratedm_active = i_ratedm_busy || i_ratedm_done;
  assign enc_active = i_enc_busy || i_enc_done;

  a_ratedm_for_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ratedm_active || i_load_start |-> i_load_running);

  a_load_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_running |-> i_load_start != ratedm_active);

  a_enc_for_encode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enc_active || i_encode_start |-> i_encode_running);

  a_encode_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_encode_running |-> i_encode_start != enc_active);

  // The decoded-bit stream is open exactly while the output stage waits for its end, and it
  // has all its beats once the read-out has ended
  a_dec_stream_of_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_stream_open == (i_output_running && i_write_pending && !i_cmd_pending));

  a_dec_stream_fed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_output_running && i_write_pending && !i_read_pending && !i_output_start |->
      !i_cmd_pending && !i_dec_stream_owed);

  // The permutation check runs exactly while dispatch waits for it
  a_check_of_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_check_running || i_check_done) == i_check_stage && !(i_check_running && i_check_done));

endmodule

bind stn_top stn_tb_invariants u_invariants (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_desc_accept     (desc_valid && desc_ready),
    .i_desc            (desc),
    .i_desc_slot       (desc_slot),
    .i_dispatched      (u_csr.dispatched_r),
    .i_post_index      (u_csr.cq_pi_r),
    .i_dispatch_index  (u_csr.dispatch_idx_r),
    .i_dispatch_holds  (u_sched.u_dispatch.state_r != u_sched.u_dispatch.DISP_IDLE),
    .i_dispatch_slot   (u_sched.u_dispatch.slot_r),
    .i_dispatch_desc   (u_sched.u_dispatch.desc_r),
    .i_load_holds      (u_sched.u_load.state_r != u_sched.u_load.LOAD_EMPTY),
    .i_load_slot       (u_sched.u_load.slot_r),
    .i_load_desc       (u_sched.u_load.desc_r),
    .i_encode_holds    (u_sched.u_encode.state_r != u_sched.u_encode.ENCODE_EMPTY),
    .i_encode_slot     (u_sched.u_encode.slot_r),
    .i_encode_desc     (u_sched.u_encode.desc_r),
    .i_decode_holds    (u_sched.u_decode.state_r != u_sched.u_decode.DEC_IDLE),
    .i_decode_info     (u_sched.u_decode.info_r),
    .i_output_holds    (u_sched.u_output.state_r != u_sched.u_output.OUT_IDLE),
    .i_output_info     (u_sched.u_output.info_r),
    .i_report_holds    (u_sched.report_valid_r),
    .i_report_info     (u_sched.report_r.info),
    .i_hi_running      (u_sched.u_decode.state_r inside {u_sched.u_decode.DEC_START,
                                                          u_sched.u_decode.DEC_RUN}),
    .i_hi_buf          (u_sched.u_decode.buf_r),
    .i_verdict_valid   (u_sched.u_decode.verdict_valid_r),
    .i_verdict_stops   (u_sched.u_decode.verdict_stop_r != STOP_NONE),
    .i_verdict_buf     (u_sched.u_decode.verdict_buf_r),
    .i_result_has_buf  (u_sched.u_decode.result_has_buf_r),
    .i_result_buf      (u_sched.u_decode.result_buf_r),
    .i_pending         (u_sched.u_decode.pending_r),
    .i_decode_sweeps   (u_sched.u_decode.state_r inside {u_sched.u_decode.DEC_ALLOC,
                                                         u_sched.u_decode.DEC_START,
                                                         u_sched.u_decode.DEC_RUN,
                                                         u_sched.u_decode.DEC_WAIT,
                                                         u_sched.u_decode.DEC_DRAIN}),
    .i_reads_in_flight (u_sched.u_decode.inflight_r),
    .i_output_running  (u_sched.u_output.state_r == u_sched.u_output.OUT_RUN),
    .i_output_start    (u_sched.u_output.start_r),
    .i_cmd_pending     (u_sched.u_output.cmd_pending_r),
    .i_read_pending    (u_sched.u_output.read_pending_r),
    .i_write_pending   (u_sched.u_output.write_pending_r),
    .i_output_buf      (u_sched.u_output.job_r.hd_buf),
    .i_port_sweep_valid(u_sched.sweep_valid_r),
    .i_port_sweep_buf  (u_sched.sweep_buf_r),
    .i_port_claimed    (u_sched.claimed_r),
    .i_buf_write       ({u_stop.buf_state_r[1] == u_stop.BUF_WRITE,
                         u_stop.buf_state_r[0] == u_stop.BUF_WRITE}),
    .i_buf_output      ({u_stop.buf_state_r[1] == u_stop.BUF_OUTPUT,
                         u_stop.buf_state_r[0] == u_stop.BUF_OUTPUT}),
    .i_queue_valid     (u_stop.queue_valid_r),
    .i_queue_buf       ({u_stop.queue_r[1].buffer, u_stop.queue_r[0].buffer}),
    .i_out_active      (u_stop.out_active_r),
    .i_out_buf         (u_stop.out_buf_r),
    .i_llr_reads       (u_llrmem.read_valid_r),
    .i_llr_returns     (llr_rd_data_valid),
    .i_load_running    (u_sched.u_load.state_r == u_sched.u_load.LOAD_RUN),
    .i_load_start      (load_start),
    .i_ratedm_busy     (load_busy),
    .i_ratedm_done     (load_done),
    .i_encode_running  (u_sched.u_encode.state_r == u_sched.u_encode.ENCODE_RUN),
    .i_encode_start    (enc_start),
    .i_enc_busy        (enc_busy),
    .i_enc_done        (enc_done),
    .i_dec_stream_open ((u_dma.g_wr_stream[WR_DEC].u_wr_stream.held_r != '0) || wr_done[WR_DEC]),
    .i_dec_stream_owed (u_dma.g_wr_stream[WR_DEC].u_wr_stream.accept_left_r != '0),
    .i_check_stage     (u_sched.u_dispatch.state_r == u_sched.u_dispatch.DISP_QPP),
    .i_check_running   (u_sched.u_dispatch.u_qpp_check.state_r !=
                        u_sched.u_dispatch.u_qpp_check.CHECK_IDLE),
    .i_check_done      (u_sched.u_dispatch.u_qpp_check.done_r)
);
