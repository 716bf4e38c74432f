// Descriptor intake and the parameter checks made at dispatch.
module stn_sched_dispatch
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RING
    input  logic               i_desc_valid,
    output logic               o_desc_ready,
    input  desc_t              i_desc,
    input  logic  [SLOT_W-1:0] i_desc_slot,
    input  logic               i_hold,        // take no descriptor in this cycle

    // COLUMN TABLE
    input logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,

    // CHECKED JOB TOWARD THE LOAD STAGE
    output logic               o_job_valid,
    input  logic               i_job_ready,
    output desc_t              o_job,
    output logic  [SLOT_W-1:0] o_job_slot,

    // REPORT OF A REFUSED JOB
    output logic    o_report_valid,
    input  logic    i_report_ready,
    output report_t o_report
);

  localparam int unsigned SUM_W = CB_W + 1;  // E plus the null count
  localparam int unsigned ADDR_LSB_W = 3;  // buffers are 8-byte aligned

  typedef enum logic [2:0] {
    DISP_IDLE,
    DISP_GEOMETRY,
    DISP_RANGE,
    DISP_QPP,
    DISP_PASS,
    DISP_FAIL
  } disp_state_e;

  disp_state_e state_r;
  disp_state_e state_nxt;
  desc_t desc_r;
  logic [SLOT_W-1:0] slot_r;
  status_e status_r;
  status_e status_nxt;
  job_info_t info;
  logic accept;

  // GEOMETRY
  logic [K_W:0] kpi;
  logic [K_W:0] dummies;  // ND
  logic [CB_W-1:0] kpi_r;
  logic [CB_W-1:0] kw_r;
  logic [SUM_W-1:0] nulls_r;  // 3 ND + 2 F

  // CHECKS
  logic param_ok;
  logic qpp_start;
  logic qpp_done;
  logic qpp_valid;

  assign accept = i_desc_valid && o_desc_ready;
  assign o_desc_ready = i_rst_n && (state_r == DISP_IDLE) && !i_hold;

  // GEOMETRY
  assign kpi = kpi_of(desc_r.k);
  assign dummies = kpi - (K_W + 1)'(desc_r.k) - (K_W + 1)'(TAIL_BITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kpi_r   <= '0;
      kw_r    <= '0;
      nulls_r <= '0;
    end else if (state_r == DISP_GEOMETRY) begin
      kpi_r   <= CB_W'(kpi);
      kw_r    <= CB_W'(kpi) + CB_W'({kpi, 1'b0});
      nulls_r <= SUM_W'(dummies) + SUM_W'({dummies, 1'b0}) + SUM_W'({desc_r.f, 1'b0});
    end
  end

  // COLUMN TABLE
  logic [SUBBLOCK_COLS-1:0] perm_seen;
  logic perm_ok_r;

  always_comb begin
    perm_seen = '0;
    for (int unsigned col = 0; col < SUBBLOCK_COLS; col++) begin
      perm_seen[i_perm[col]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perm_ok_r <= 1'b0;
    end else if (state_r == DISP_GEOMETRY) begin
      perm_ok_r <= &perm_seen;
    end
  end

  // ENCODE JOB CHECKS
  logic enc_param_ok;

  always_comb begin
    enc_param_ok = k_is_valid(desc_r.k) && desc_r.f < desc_r.k && perm_ok_r;
    enc_param_ok &= desc_r.f1 != '0 && K_W'(desc_r.f1) < desc_r.k && K_W'(desc_r.f2) < desc_r.k;
    enc_param_ok &= desc_r.ncb >= kpi_r && desc_r.ncb <= kw_r && desc_r.e != '0;
    enc_param_ok &= desc_r.llr_addr[ADDR_LSB_W-1:0] == '0 && desc_r.out_addr[ADDR_LSB_W-1:0] == '0;
  end

  // RANGE CHECKS
  always_comb begin
    param_ok = 1'b1;
    if (desc_r.job_type == JOB_DECODE && desc_r.esd_en && desc_r.esd_start == '0) begin
      param_ok = 1'b0;
    end
    if (!k_is_valid(desc_r.k) || desc_r.f >= desc_r.k) begin
      param_ok = 1'b0;
    end
    if (desc_r.f1 == '0 || K_W'(desc_r.f1) >= desc_r.k || K_W'(desc_r.f2) >= desc_r.k) begin
      param_ok = 1'b0;
    end
    if (desc_r.iter_limit == '0 || desc_r.iter_limit > ITER_W'(ITER_MAX)) begin
      param_ok = 1'b0;
    end
    if (desc_r.crc_len > CRC_LEN_W'(CRC_MAX)) begin
      param_ok = 1'b0;
    end
    if (desc_r.ext_scale == '0 || desc_r.ext_scale > SCALE_W'(SCALE_MAX)) begin
      param_ok = 1'b0;
    end
    if (desc_r.ncb < kpi_r || desc_r.ncb > kw_r) begin
      param_ok = 1'b0;
    end
    // Only a job that writes its soft buffer can repeat the walk, because it reads back SB_OUT
    if (desc_r.e == '0 ||
        (!desc_r.sb_write && SUM_W'(desc_r.e) + nulls_r > SUM_W'(desc_r.ncb))) begin
      param_ok = 1'b0;
    end
    if (desc_r.llr_addr[ADDR_LSB_W-1:0] != '0 || desc_r.out_addr[ADDR_LSB_W-1:0] != '0) begin
      param_ok = 1'b0;
    end
    if (desc_r.sb_write && desc_r.sb_out_addr[ADDR_LSB_W-1:0] != '0) begin
      param_ok = 1'b0;
    end
    if (desc_r.harq && desc_r.sb_in_addr[ADDR_LSB_W-1:0] != '0) begin
      param_ok = 1'b0;
    end
    if (!perm_ok_r) begin
      param_ok = 1'b0;
    end

    // An encode job is checked on its own fields only
    if (desc_r.job_type == JOB_ENCODE) begin
      param_ok = enc_param_ok;
    end
  end

  // PERMUTATION CHECK
  assign qpp_start = (state_r == DISP_RANGE) && param_ok;

  stn_qpp_check u_qpp_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(qpp_start),
      .i_k    (desc_r.k),
      .i_f1   (desc_r.f1),
      .i_f2   (desc_r.f2),
      .o_done (qpp_done),
      .o_valid(qpp_valid)
  );

  // CONTROL
  always_comb begin
    state_nxt  = state_r;
    status_nxt = status_r;
    unique case (state_r)
      DISP_IDLE: begin
        if (accept) begin
          state_nxt = DISP_GEOMETRY;
        end
      end
      DISP_GEOMETRY: state_nxt = DISP_RANGE;
      DISP_RANGE: begin
        if (param_ok) begin
          state_nxt = DISP_QPP;
        end else begin
          state_nxt  = DISP_FAIL;
          status_nxt = STATUS_PARAM;
        end
      end
      DISP_QPP: begin
        if (qpp_done) begin
          if (qpp_valid) begin
            state_nxt = DISP_PASS;
          end else begin
            state_nxt  = DISP_FAIL;
            status_nxt = STATUS_QPP;
          end
        end
      end
      DISP_PASS: begin
        if (i_job_ready) begin
          state_nxt = DISP_IDLE;
        end
      end
      DISP_FAIL: begin
        if (i_report_ready) begin
          state_nxt = DISP_IDLE;
        end
      end
      default: state_nxt = DISP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= DISP_IDLE;
      status_r <= STATUS_OK;
    end else begin
      state_r  <= state_nxt;
      status_r <= status_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r <= i_desc;
      slot_r <= i_desc_slot;
    end
  end

  // OUTPUTS
  assign info = '{slot: slot_r, tag: desc_r.tag, irq: desc_r.irq, fetched: 1'b0, start: '0};

  assign o_job_valid = (state_r == DISP_PASS);
  assign o_job = desc_r;
  assign o_job_slot = slot_r;
  assign o_report_valid = (state_r == DISP_FAIL);
  assign o_report = error_report(info, status_r, desc_r.sb_write && desc_r.job_type == JOB_DECODE);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> state_r == DISP_IDLE);

  logic job_wait;
  logic [$bits({o_job, o_job_slot})-1:0] job_fields;

  assign job_wait   = o_job_valid && !i_job_ready;
  assign job_fields = {o_job, o_job_slot};

  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_wait |=> o_job_valid);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_wait |=> $stable(job_fields));

  logic report_wait;

  assign report_wait = o_report_valid && !i_report_ready;

  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_wait |=> o_report_valid);

  a_report_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_wait |=> $stable(o_report));

  a_report_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> status_r inside {STATUS_PARAM, STATUS_QPP});

  a_qpp_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qpp_done |-> state_r == DISP_QPP);

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_idle_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |-> state_r == DISP_IDLE);
`endif

endmodule
