// Encode stage: runs one encode job at a time in stn_enc and reports it.
module stn_sched_encode
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CHECKED ENCODE JOB FROM DISPATCH
    input  logic                i_job_valid,
    output logic                o_job_ready,
    input  desc_t               i_job,
    input  logic  [ SLOT_W-1:0] i_job_slot,
    input  logic  [CYCLE_W-1:0] i_now,

    // ENCODER
    output logic    o_start,
    output desc_t   o_desc,
    input  logic    i_done,
    input  status_e i_status,
    input  logic    i_ar_start,  // a burst of the encoder read stream is first on ARVALID
    input  logic    i_busy,
    output logic    o_clk_en,

    // REPORT
    output logic    o_report_valid,
    input  logic    i_report_ready,
    output report_t o_report
);

  typedef enum logic [1:0] {
    ENCODE_EMPTY,
    ENCODE_RUN,
    ENCODE_REPORT
  } encode_state_e;

  encode_state_e state_r;
  encode_state_e state_nxt;
  desc_t desc_r;
  logic [SLOT_W-1:0] slot_r;
  logic start_r;
  logic clk_en_r;
  logic fetched_r;
  logic [CYCLE_W-1:0] stamp_r;
  status_e status_r;
  job_info_t info;
  logic take;

  assign take = i_job_valid && o_job_ready;

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ENCODE_EMPTY: begin
        if (take) begin
          state_nxt = ENCODE_RUN;
        end
      end
      ENCODE_RUN: begin
        if (i_done) begin
          state_nxt = ENCODE_REPORT;
        end
      end
      ENCODE_REPORT: begin
        if (i_report_ready) begin
          state_nxt = ENCODE_EMPTY;
        end
      end
      default: state_nxt = ENCODE_EMPTY;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ENCODE_EMPTY;
      start_r   <= 1'b0;
      clk_en_r  <= 1'b0;
      fetched_r <= 1'b0;
      stamp_r   <= '0;
      status_r  <= STATUS_OK;
    end else begin
      state_r  <= state_nxt;
      start_r  <= take;
      clk_en_r <= (state_nxt == ENCODE_RUN);
      if (take) begin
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

  always_ff @(posedge i_clk) begin
    if (take) begin
      desc_r <= i_job;
      slot_r <= i_job_slot;
    end
  end

  // ENCODER
  // The clock runs from the start pulse through the done pulse, and in reset so that the
  // encoder sees its reset.
  assign o_start = start_r;
  assign o_desc = desc_r;
  assign o_clk_en = clk_en_r || !i_rst_n;

  // REPORT
  // An encode job never damages a soft buffer, so it never halts dispatch
  assign info = '{
          slot: slot_r,
          tag: desc_r.tag,
          irq: desc_r.irq,
          fetched: fetched_r,
          start: stamp_r
      };

  assign o_job_ready = i_rst_n && (state_r == ENCODE_EMPTY);
  assign o_report_valid = (state_r == ENCODE_REPORT);
  assign o_report = error_report(info, status_r, 1'b0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == ENCODE_EMPTY);

  a_take_encode_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_job.job_type == JOB_ENCODE);

  a_done_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> state_r == ENCODE_RUN);

  // The encoder takes its read done before its own done, so no burst of an earlier job is left
  a_ar_start_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_start |-> state_r == ENCODE_RUN);

  a_encode_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> i_status inside {STATUS_OK, STATUS_AXI_ENC_RD, STATUS_AXI_ENC_WR});

  a_report_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> status_r inside {STATUS_OK, STATUS_AXI_ENC_RD, STATUS_AXI_ENC_WR});

  a_start_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> state_r == ENCODE_RUN);

  a_clock_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ENCODE_RUN || i_busy) |-> o_clk_en);

  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid && $stable(
      o_report
  ));

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_empty_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      state_r == ENCODE_EMPTY && !start_r && !clk_en_r && !i_busy);
`endif

endmodule
