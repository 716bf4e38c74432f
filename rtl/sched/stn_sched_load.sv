// Load stage: times and runs rate recovery of the next job into the free LLR set.
module stn_sched_load
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CHECKED JOB FROM DISPATCH
    input  logic               i_job_valid,
    output logic               o_job_ready,
    input  desc_t              i_job,
    input  logic  [SLOT_W-1:0] i_job_slot,

    // DECODE PROGRESS
    input logic               i_decode_busy,
    input logic [ LEFT_W-1:0] i_decode_left,
    input logic               i_decode_set,
    input logic [CYCLE_W-1:0] i_now,

    // RATE RECOVERY
    output logic    o_start,
    output desc_t   o_desc,
    output logic    o_set,
    input  logic    i_done,
    input  status_e i_status,
    input  logic    i_ar_start,  // a burst of the LLR read stream is first on ARVALID
    input  logic    i_busy,
    output logic    o_clk_en,

    // LOADED JOB TOWARD THE DECODE STAGE
    output logic      o_loaded_valid,
    input  logic      i_loaded_ready,
    output dec_job_t  o_loaded_job,
    output job_info_t o_loaded_info,
    output logic      o_loaded_set,

    // REPORT OF A FAILED LOAD
    output logic    o_report_valid,
    input  logic    i_report_ready,
    output report_t o_report,

    output logic o_halt_risk  // the job may still end with a halting report
);

  typedef enum logic [2:0] {
    LOAD_EMPTY,
    LOAD_WAIT,
    LOAD_RUN,
    LOAD_READY,
    LOAD_FAIL
  } load_state_e;

  load_state_e state_r;
  load_state_e state_nxt;
  desc_t desc_r;
  logic [SLOT_W-1:0] slot_r;
  logic [LEFT_W-1:0] base_r;  // from the job's sizes at full bus speed
  logic [LEFT_W-1:0] estimate_r;  // with the learned margin
  logic [LEFT_W-1:0] margin;
  logic [LEFT_W-1:0] run_cycles_r;
  logic [MARGIN_W-1:0] margin_r;
  logic estimate_valid_r;
  logic set_r;
  logic start_r;
  logic clk_en_r;
  logic fetched_r;
  logic [CYCLE_W-1:0] stamp_r;
  status_e status_r;
  job_info_t info;
  logic take;
  logic go;

  assign take = i_job_valid && o_job_ready;

  // Start when the current decode is no longer than this load from its limit, or at once when
  // nothing is decoding toward a limit.
  assign go = (state_r == LOAD_WAIT) && estimate_valid_r &&
      (!i_decode_busy || (i_decode_left <= estimate_r));

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LOAD_EMPTY: begin
        if (take) begin
          state_nxt = LOAD_WAIT;
        end
      end
      LOAD_WAIT: begin
        if (go) begin
          state_nxt = LOAD_RUN;
        end
      end
      LOAD_RUN: begin
        if (i_done) begin
          state_nxt = (i_status == STATUS_OK) ? LOAD_READY : LOAD_FAIL;
        end
      end
      LOAD_READY: begin
        if (i_loaded_ready) begin
          state_nxt = LOAD_EMPTY;
        end
      end
      LOAD_FAIL: begin
        if (i_report_ready) begin
          state_nxt = LOAD_EMPTY;
        end
      end
      default: state_nxt = LOAD_EMPTY;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= LOAD_EMPTY;
      estimate_valid_r <= 1'b0;
      set_r            <= 1'b0;
      start_r          <= 1'b0;
      clk_en_r         <= 1'b0;
      fetched_r        <= 1'b0;
      stamp_r          <= '0;
      status_r         <= STATUS_OK;
    end else begin
      state_r <= state_nxt;
      estimate_valid_r <= (state_r == LOAD_WAIT);
      start_r <= go;
      clk_en_r <= (state_nxt == LOAD_RUN);
      if (go) begin
        set_r     <= !i_decode_set;
        fetched_r <= 1'b0;
      end else if (i_ar_start && !fetched_r) begin
        fetched_r <= 1'b1;
        stamp_r   <= i_now;
      end
      if (i_done) begin
        status_r <= i_status;
      end
    end
  end

  // LOAD ESTIMATE
  // The memory may be slower than the estimate assumes, so a margin of up to 7/16 is learned
  // from finished loads. It grows by 1/16 after a late load and shrinks after one that ended
  // more than 1/16 early.
  always_comb begin
    margin = '0;
    for (int unsigned bit_index = 0; bit_index < MARGIN_W; bit_index++) begin
      if (margin_r[bit_index]) begin
        margin = margin + (base_r >> (MARGIN_SHIFT - bit_index));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      margin_r <= '0;
    end else if (i_done && i_status == STATUS_OK) begin
      if (run_cycles_r > estimate_r) begin
        margin_r <= (margin_r == '1) ? margin_r : margin_r + 1'b1;
      end else if (run_cycles_r + (base_r >> MARGIN_SHIFT) < estimate_r) begin
        margin_r <= (margin_r == '0) ? margin_r : margin_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_r <= '0;
    end else if (state_r == LOAD_WAIT) begin
      estimate_r <= base_r + margin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || go) begin
      run_cycles_r <= '0;
    end else if (state_r == LOAD_RUN && run_cycles_r != '1) begin
      run_cycles_r <= run_cycles_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      desc_r <= i_job;
      slot_r <= i_job_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
    end else if (take) begin
      base_r <= load_estimate(i_job.k, i_job.e, i_job.ncb, i_job.harq);
    end
  end

  // RATE RECOVERY
  // The clock runs from the start pulse through the done pulse, and in reset so that the
  // unit sees its reset.
  assign o_start = start_r;
  assign o_desc = desc_r;
  assign o_set = set_r;
  assign o_clk_en = clk_en_r || !i_rst_n;

  // OUTPUTS
  assign info = '{
          slot: slot_r,
          tag: desc_r.tag,
          irq: desc_r.irq,
          fetched: fetched_r,
          start: stamp_r
      };

  assign o_job_ready = i_rst_n && (state_r == LOAD_EMPTY);
  assign o_loaded_valid = (state_r == LOAD_READY);
  assign o_loaded_info = info;
  assign o_loaded_set = set_r;
  assign o_report_valid = (state_r == LOAD_FAIL);
  assign o_report = error_report(info, status_r, desc_r.sb_write);
  assign o_halt_risk = desc_r.sb_write &&
      (state_r == LOAD_WAIT || state_r == LOAD_RUN || state_r == LOAD_FAIL);

  always_comb begin
    o_loaded_job.k             = desc_r.k;
    o_loaded_job.f             = desc_r.f;
    o_loaded_job.f1            = desc_r.f1;
    o_loaded_job.f2            = desc_r.f2;
    o_loaded_job.mode          = desc_r.mode;
    o_loaded_job.ext_scale     = desc_r.ext_scale;
    o_loaded_job.crc_stop      = desc_r.crc_stop;
    o_loaded_job.crc_len       = desc_r.crc_len;
    o_loaded_job.crc_poly      = desc_r.crc_poly;
    o_loaded_job.sign_count    = desc_r.sign_count;
    o_loaded_job.iter_limit    = desc_r.iter_limit;
    o_loaded_job.esd_en        = desc_r.esd_en;
    o_loaded_job.esd_start     = desc_r.esd_start;
    o_loaded_job.esd_threshold = desc_r.esd_threshold;
    o_loaded_job.out_addr      = desc_r.out_addr;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == LOAD_EMPTY);

  a_done_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> state_r == LOAD_RUN);

  // Every LLR burst of a job goes out before the stream's done and so before the load's done,
  // which leaves no burst of an earlier job to stamp this one
  a_ar_start_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_start |-> state_r == LOAD_RUN);

  a_load_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> i_status inside {STATUS_OK, STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD,
                                  STATUS_AXI_SB_WR});

  a_report_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> status_r inside {STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD, STATUS_AXI_SB_WR});

  a_start_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> state_r == LOAD_RUN);

  a_clock_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LOAD_RUN || i_busy) |-> o_clk_en);

  logic loaded_wait;
  logic [$bits({o_loaded_job, o_loaded_info, o_loaded_set})-1:0] loaded_fields;

  assign loaded_wait   = o_loaded_valid && !i_loaded_ready;
  assign loaded_fields = {o_loaded_job, o_loaded_info, o_loaded_set};

  a_loaded_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded_wait |=> o_loaded_valid);

  a_loaded_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded_wait |=> $stable(loaded_fields));

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_empty_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      state_r == LOAD_EMPTY && !start_r && !clk_en_r && !i_busy);
`endif

endmodule
