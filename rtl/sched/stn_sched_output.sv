// Output stage: decoded-bit write from the output buffer and the job's final report.
module stn_sched_output
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DECODED JOB
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  out_job_t  i_job,
    input  job_info_t i_info,

    // READ-OUT OF THE STOPPING UNIT
    output logic                  o_stop_out_start,
    output logic                  o_stop_out_buf,
    output logic [       K_W-1:0] o_stop_out_k,
    output logic [       K_W-1:0] o_stop_out_f,
    input  logic                  i_stop_out_valid,
    output logic                  o_stop_out_ready,
    input  logic [AXI_DATA_W-1:0] i_stop_out_data,
    input  logic                  i_stop_out_last,
    input  logic                  i_stop_out_done,

    // DECODED-BIT WRITE STREAM
    output logic                   o_dec_cmd_valid,
    input  logic                   i_dec_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_dec_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_dec_cmd_bytes,
    output logic                   o_dec_valid,
    input  logic                   i_dec_ready,
    output logic [ AXI_DATA_W-1:0] o_dec_data,
    input  logic                   i_dec_done,
    input  logic                   i_dec_err,

    // FINAL REPORT
    output logic    o_report_valid,
    input  logic    i_report_ready,
    output report_t o_report
);

  localparam int unsigned BYTE_SHIFT = 3;
  localparam int unsigned BYTE_BITS = 1 << BYTE_SHIFT;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_RUN,
    OUT_REPORT
  } out_state_e;

  out_state_e state_r;
  out_state_e state_nxt;
  out_job_t job_r;
  job_info_t info_r;
  logic start_r;
  logic cmd_pending_r;  // command not yet taken by the stream
  logic read_pending_r;  // beats left in the output buffer
  logic write_pending_r;  // stream not yet done
  logic write_err_r;
  logic forward;
  logic take;
  logic [K_W-1:0] bits;

  assign take = i_job_valid && o_job_ready;

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      OUT_IDLE: begin
        if (take) begin
          state_nxt = OUT_RUN;
        end
      end
      OUT_RUN: begin
        if (!start_r && !cmd_pending_r && !read_pending_r && !write_pending_r) begin
          state_nxt = OUT_REPORT;
        end
      end
      OUT_REPORT: begin
        if (i_report_ready) begin
          state_nxt = OUT_IDLE;
        end
      end
      default: state_nxt = OUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= OUT_IDLE;
      start_r         <= 1'b0;
      cmd_pending_r   <= 1'b0;
      read_pending_r  <= 1'b0;
      write_pending_r <= 1'b0;
      write_err_r     <= 1'b0;
    end else begin
      state_r <= state_nxt;
      start_r <= take;
      if (take) begin
        cmd_pending_r   <= (i_job.status == STATUS_OK);
        write_pending_r <= (i_job.status == STATUS_OK);
        read_pending_r  <= i_job.has_buf;
        write_err_r     <= 1'b0;
      end else begin
        if (o_dec_cmd_valid && i_dec_cmd_ready) begin
          cmd_pending_r <= 1'b0;
        end
        if (i_stop_out_done) begin
          read_pending_r <= 1'b0;
        end
        if (i_dec_done) begin
          write_pending_r <= 1'b0;
          write_err_r     <= i_dec_err;
        end
      end
    end
  end

  // The job record holds the result status and buffer flag, so it is reset like the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else if (take) begin
      job_r <= i_job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      info_r <= i_info;
    end
  end

  // READ-OUT
  // After a write error the stream stops taking data, so the rest of the buffer is read out
  // and dropped here to release it.
  assign bits = job_r.k - job_r.f;
  assign forward = write_pending_r;

  assign o_stop_out_start = start_r && job_r.has_buf;
  assign o_stop_out_buf = job_r.hd_buf;
  assign o_stop_out_k = job_r.k;
  assign o_stop_out_f = job_r.f;
  assign o_stop_out_ready = forward ? i_dec_ready : 1'b1;

  assign o_dec_cmd_valid = cmd_pending_r;
  assign o_dec_cmd_addr = job_r.out_addr;
  assign o_dec_cmd_bytes = (DMA_BYTES_W'(bits) + DMA_BYTES_W'(BYTE_BITS - 1)) >> BYTE_SHIFT;
  assign o_dec_valid = forward && i_stop_out_valid;
  assign o_dec_data = i_stop_out_data;

  // REPORT
  // A job that ends by error reports no decoder result
  always_comb begin
    o_report.info = info_r;
    o_report.status = write_err_r ? STATUS_AXI_DEC_WR : job_r.status;
    o_report.sb_invalid = 1'b0;
    o_report.halt = 1'b0;
    if (write_err_r || job_r.status != STATUS_OK) begin
      o_report.stop       = STOP_NONE;
      o_report.crc        = CRC_NOT_CHECKED;
      o_report.half_iters = '0;
    end else begin
      o_report.stop       = job_r.stop;
      o_report.crc        = job_r.crc;
      o_report.half_iters = job_r.half_iters;
    end
  end

  assign o_job_ready = i_rst_n && (state_r == OUT_IDLE);
  assign o_report_valid = (state_r == OUT_REPORT);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == OUT_IDLE);

  a_decoded_has_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_job.status == STATUS_OK |-> i_job.has_buf);

  a_job_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != OUT_IDLE |-> job_r.status == STATUS_COLLISION ||
      (job_r.status == STATUS_OK && job_r.has_buf));

  // Work is pending only in the run state, the command before the stream's end, and a job
  // starts with exactly the work its result asks for
  a_pending_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_pending_r || read_pending_r || write_pending_r |-> state_r == OUT_RUN);

  a_command_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_pending_r |-> write_pending_r);

  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_r |-> state_r == OUT_RUN && read_pending_r == job_r.has_buf &&
      cmd_pending_r == write_pending_r);

  a_out_done_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_out_done |-> i_stop_out_valid && o_stop_out_ready && i_stop_out_last);

  a_out_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_out_valid |-> (state_r == OUT_RUN) && read_pending_r);

  a_write_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_done |-> (state_r == OUT_RUN) && write_pending_r && !cmd_pending_r);

  logic cmd_wait;
  logic [$bits({o_dec_cmd_addr, o_dec_cmd_bytes})-1:0] cmd_fields;

  assign cmd_wait   = o_dec_cmd_valid && !i_dec_cmd_ready;
  assign cmd_fields = {o_dec_cmd_addr, o_dec_cmd_bytes};

  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wait |=> o_dec_cmd_valid);

  a_command_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wait |=> $stable(cmd_fields));

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_idle_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      state_r == OUT_IDLE && !start_r && !cmd_pending_r && !read_pending_r && !write_pending_r);
`endif

endmodule
