// Uplink turbo encoder with trellis termination and circular-buffer rate matching.
module stn_enc
  import stn_pkg::*;
  import stn_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOB
    input  logic                                    i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Decode fields and the soft-buffer addresses are not used by an encode job
    input  desc_t                                   i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,
    output logic                                    o_busy,
    output logic                                    o_done,
    output status_e                                 o_status,

    // INFORMATION-BIT READ STREAM
    output logic                   o_rd_cmd_valid,
    input  logic                   i_rd_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_rd_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_rd_cmd_bytes,
    input  logic                   i_rd_valid,
    output logic                   o_rd_ready,
    input  logic [ AXI_DATA_W-1:0] i_rd_data,
    input  logic                   i_rd_last,
    input  logic                   i_rd_done,
    input  logic                   i_rd_err,

    // RATE-MATCHED BIT WRITE STREAM
    output logic                   o_wr_cmd_valid,
    input  logic                   i_wr_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_wr_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_wr_cmd_bytes,
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output logic [ AXI_DATA_W-1:0] o_wr_data,
    input  logic                   i_wr_done,
    input  logic                   i_wr_err
);

  localparam int unsigned GEOM_STEPS = 3;
  localparam int unsigned NCB_COLS_MIN = 4;  // ceil(Ncb / 8R) for Ncb = KPI
  localparam int unsigned NCB_COLS_MAX = 12;  // for Ncb = KW
  localparam int unsigned NCB_COLS_W = $clog2(NCB_COLS_MAX + 1);
  localparam int unsigned START_COL_W = 7;  // k0 / R, at most 74

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_GEOM,
    ENC_READ,
    ENC_TRELLIS,
    ENC_RATE,
    ENC_DRAIN,
    ENC_END
  } enc_state_e;

  enc_state_e state_r;
  enc_state_e state_nxt;
  enc_job_t job_r;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm_r;
  status_e status_r;
  status_e status_nxt;
  logic [$clog2(GEOM_STEPS)-1:0] geom_step_r;
  logic done_r;

  // STREAM STATE
  logic rd_cmd_valid_r;
  logic rd_finished_r;
  logic rd_error_r;
  logic wr_cmd_valid_r;
  logic qpp_setup_r;
  logic qpp_setup_done;
  logic qpp_ready_r;

  // UNIT LINKS
  logic trellis_start;
  logic trellis_done;
  logic walk_start;
  logic walk_busy;
  logic pack_room;
  logic pack_idle;
  logic pack_drain;
  logic beat_valid;
  logic beat_ready;

  // GEOMETRY
  enc_geom_t geom_r;
  logic [POS_W-1:0] kpi_r;
  logic [NCB_COLS_W-1:0] ncb_cols_r;  // ceil(Ncb / 8R)
  logic [START_COL_W-1:0] start_col_r;  // k0 / R
  logic [CB_W-1:0] start_pos_r;  // k0
  logic [K_W:0] padded;
  logic [POS_W-1:0] null_count;  // ND + F
  logic [NCB_COLS_W-1:0] ncb_cols;
  logic [START_COL_W-1:0] start_col;

  assign padded = (K_W + 1)'(job_r.k) + (K_W + 1)'(TAIL_BITS + SUBBLOCK_COLS - 1);
  assign null_count = POS_W'(geom_r.dummies) + job_r.f;

  always_comb begin
    ncb_cols = NCB_COLS_W'(NCB_COLS_MAX);
    for (int unsigned cols = NCB_COLS_MAX; cols >= NCB_COLS_MIN; cols--) begin
      if ((CB_W + 4)'(geom_r.rows) * (CB_W + 4)'(8 * cols) >= (CB_W + 4)'(job_r.ncb)) begin
        ncb_cols = NCB_COLS_W'(cols);
      end
    end
  end

  assign start_col = START_COL_W'({ncb_cols_r, 1'b0}) * START_COL_W'(job_r.rv) + START_COL_W'(2);

  always_ff @(posedge i_clk) begin
    if (state_r == ENC_GEOM) begin
      unique case (geom_step_r)
        2'd0: begin
          geom_r.rows    <= ROWS_W'(padded >> COL_W);
          kpi_r          <= POS_W'({padded[K_W:COL_W], COL_W'(0)});
          geom_r.dummies <= COL_W'(padded[COL_W-1:0] ^ COL_W'(SUBBLOCK_COLS - 1));
        end
        2'd1: begin
          geom_r.null_quotient  <= ROWS_W'(null_count >> COL_W);
          geom_r.null_remainder <= null_count[COL_W-1:0];
          ncb_cols_r            <= ncb_cols;
        end
        default: begin
          start_col_r <= start_col;
          start_pos_r <= CB_W'(start_col) * CB_W'(geom_r.rows);
        end
      endcase
    end
  end

  // CONTROL
  always_comb begin
    state_nxt  = state_r;
    status_nxt = status_r;
    unique case (state_r)
      ENC_IDLE: begin
        if (i_start) begin
          state_nxt  = ENC_GEOM;
          status_nxt = STATUS_OK;
        end
      end
      ENC_GEOM: begin
        if (geom_step_r == 2'(GEOM_STEPS - 1)) begin
          state_nxt = ENC_READ;
        end
      end
      ENC_READ: begin
        if (rd_finished_r && rd_error_r) begin
          state_nxt  = ENC_END;
          status_nxt = STATUS_AXI_ENC_RD;
        end else if (rd_finished_r && qpp_ready_r) begin
          state_nxt = ENC_TRELLIS;
        end
      end
      ENC_TRELLIS: begin
        if (trellis_done) begin
          state_nxt = ENC_RATE;
        end
      end
      ENC_RATE: begin
        if (i_wr_done) begin
          state_nxt  = ENC_DRAIN;
          status_nxt = i_wr_err ? STATUS_AXI_ENC_WR : STATUS_OK;
        end
      end
      ENC_DRAIN: begin
        if (pack_idle) begin
          state_nxt = ENC_END;
        end
      end
      ENC_END: begin
        if (qpp_ready_r) begin
          state_nxt = ENC_IDLE;
        end
      end
      default: state_nxt = ENC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ENC_IDLE;
      status_r    <= STATUS_OK;
      geom_step_r <= '0;
      done_r      <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      status_r    <= status_nxt;
      geom_step_r <= (state_r == ENC_GEOM) ? geom_step_r + 1'b1 : '0;
      done_r      <= (state_r == ENC_END) && (state_nxt == ENC_IDLE);
    end
  end

  // The job fields are reset although each job loads them, because the first job start after
  // reset reads them in the cycle they are loaded, where only the datapath masks them. Without
  // the reset the netlist from X keeps the output FIFO count of stn_enc_pack at X.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else if (i_start && state_r == ENC_IDLE) begin
      job_r.k        <= i_desc.k;
      job_r.f        <= i_desc.f;
      job_r.f1       <= i_desc.f1;
      job_r.f2       <= i_desc.f2;
      job_r.e        <= i_desc.e;
      job_r.ncb      <= i_desc.ncb;
      job_r.rv       <= i_desc.rv;
      job_r.in_addr  <= i_desc.llr_addr;
      job_r.out_addr <= i_desc.out_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ENC_IDLE) begin
      perm_r <= i_perm;
    end
  end

  assign o_busy   = (state_r != ENC_IDLE);
  assign o_done   = done_r;
  assign o_status = status_r;

  // STREAM COMMANDS
  // The read and the QPP setup start together, the write once the coded bits are stored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_cmd_valid_r <= 1'b0;
      rd_finished_r  <= 1'b0;
      rd_error_r     <= 1'b0;
      wr_cmd_valid_r <= 1'b0;
      qpp_setup_r    <= 1'b0;
      qpp_ready_r    <= 1'b1;
    end else begin
      qpp_setup_r <= i_start && state_r == ENC_IDLE;
      if (i_start && state_r == ENC_IDLE) begin
        rd_cmd_valid_r <= 1'b1;
        rd_finished_r  <= 1'b0;
        rd_error_r     <= 1'b0;
      end else begin
        if (i_rd_cmd_ready) begin
          rd_cmd_valid_r <= 1'b0;
        end
        if (i_rd_done) begin
          rd_finished_r <= 1'b1;
          rd_error_r    <= i_rd_err;
        end
      end
      if (trellis_done) begin
        wr_cmd_valid_r <= 1'b1;
      end else if (i_wr_cmd_ready) begin
        wr_cmd_valid_r <= 1'b0;
      end
      if (qpp_setup_r) begin
        qpp_ready_r <= 1'b0;
      end else if (qpp_setup_done) begin
        qpp_ready_r <= 1'b1;
      end
    end
  end

  assign o_rd_cmd_valid = rd_cmd_valid_r && i_rst_n;
  assign o_rd_cmd_addr  = job_r.in_addr;
  assign o_rd_cmd_bytes = (DMA_BYTES_W'(job_r.k) - DMA_BYTES_W'(job_r.f) + DMA_BYTES_W'(7)) >> 3;
  assign o_wr_cmd_valid = wr_cmd_valid_r && i_rst_n;
  assign o_wr_cmd_addr  = job_r.out_addr;
  assign o_wr_cmd_bytes = DMA_BYTES_W'(((E_W + 1)'(job_r.e) + (E_W + 1)'(7)) >> 3);

  // INFORMATION-BIT BUFFER
  // Every buffer access is held off in reset, when the control registers may still be random
  logic info_wr;
  logic [INFO_ADDR_W-1:0] info_waddr;
  logic [INFO_WORD_W-1:0] info_wdata;
  logic info_rd;
  logic [INFO_ADDR_W-1:0] info_raddr;
  logic [INFO_WORD_W-1:0] info_rdata;

  stn_enc_input u_input (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (qpp_setup_r),
      .i_f         (job_r.f),
      .i_beat_valid(i_rd_valid),
      .o_beat_ready(o_rd_ready),
      .i_beat_data (i_rd_data),
      .i_beat_last (i_rd_last),
      .o_wr        (info_wr),
      .o_waddr     (info_waddr),
      .o_wdata     (info_wdata)
  );

  stn_ram_1p #(
      .DEPTH(INFO_WORDS),
      .WIDTH(INFO_WORD_W)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_rd   (info_rd && i_rst_n),
      .i_wr   (info_wr && i_rst_n),
      .i_addr (info_wr ? info_waddr : info_raddr),
      .i_wdata(info_wdata),
      .i_wmask({INFO_WORD_W{1'b1}}),
      .o_rdata(info_rdata)
  );

  // ONE-LANE QPP
  logic qpp_start;
  logic qpp_step;
  logic [K_W-1:0] qpp_pi;
  /* verilator lint_off UNUSEDSIGNAL */
  // One lane has no banks and no backward pass
  logic [K_W-1:0] qpp_row_nat;
  logic [0:0][0:0] qpp_fwd_bank;
  logic [K_W-1:0] qpp_bwd_row;
  logic [0:0][0:0] qpp_bwd_bank;
  logic qpp_collision;
  /* verilator lint_on UNUSEDSIGNAL */

  stn_qpp #(
      .LANES(1)
  ) u_qpp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (qpp_setup_r),
      .i_k          (job_r.k),
      .i_f1         (job_r.f1),
      .i_f2         (job_r.f2),
      .o_setup_done (qpp_setup_done),
      .i_interleave (1'b1),
      .i_fwd_start  (qpp_start),
      .i_fwd_step   (qpp_step),
      .o_fwd_row    (qpp_pi),
      .o_fwd_row_nat(qpp_row_nat),
      .o_fwd_bank   (qpp_fwd_bank),
      .i_bwd_start  (1'b0),
      .i_bwd_step   (1'b0),
      .o_bwd_row    (qpp_bwd_row),
      .o_bwd_bank   (qpp_bwd_bank),
      .o_collision  (qpp_collision)
  );

  // CONSTITUENT ENCODERS
  logic sp_wr;
  logic [CODED_ADDR_W-1:0] sp_waddr;
  logic [2*CHUNK_ROWS-1:0] sp_wdata;
  logic [2*CHUNK_ROWS-1:0] sp_wmask;
  logic p2_wr;
  logic [CODED_ADDR_W-1:0] p2_waddr;
  logic [CHUNK_ROWS-1:0] p2_wdata;
  logic [CHUNK_ROWS-1:0] p2_wmask;

  assign trellis_start = (state_r == ENC_READ) && (state_nxt == ENC_TRELLIS);

  stn_enc_trellis u_trellis (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (trellis_start),
      .i_k         (job_r.k),
      .i_f         (job_r.f),
      .i_kpi       (kpi_r),
      .i_dummies   (geom_r.dummies),
      .o_done      (trellis_done),
      .o_qpp_start (qpp_start),
      .o_qpp_step  (qpp_step),
      .i_qpp_pi    (qpp_pi),
      .o_info_rd   (info_rd),
      .o_info_addr (info_raddr),
      .i_info_rdata(info_rdata),
      .o_sp_wr     (sp_wr),
      .o_sp_addr   (sp_waddr),
      .o_sp_wdata  (sp_wdata),
      .o_sp_wmask  (sp_wmask),
      .o_p2_wr     (p2_wr),
      .o_p2_addr   (p2_waddr),
      .o_p2_wdata  (p2_wdata),
      .o_p2_wmask  (p2_wmask)
  );

  // CODED-BIT BUFFERS
  // Systematic rows in bits 7:0 and parity-1 rows in bits 15:8 of one word
  logic sp_rd;
  logic [CODED_ADDR_W-1:0] sp_raddr;
  logic [2*CHUNK_ROWS-1:0] sp_rdata;
  logic p2_rd;
  logic [CODED_ADDR_W-1:0] p2_raddr;
  logic [CHUNK_ROWS-1:0] p2_rdata;

  stn_ram_1p #(
      .DEPTH(CODED_WORDS),
      .WIDTH(2 * CHUNK_ROWS)
  ) u_sp_ram (
      .i_clk  (i_clk),
      .i_rd   (sp_rd && i_rst_n),
      .i_wr   (sp_wr && i_rst_n),
      .i_addr (sp_wr ? sp_waddr : sp_raddr),
      .i_wdata(sp_wdata),
      .i_wmask(sp_wmask),
      .o_rdata(sp_rdata)
  );

  stn_ram_1p #(
      .DEPTH(CODED_WORDS),
      .WIDTH(CHUNK_ROWS)
  ) u_p2_ram (
      .i_clk  (i_clk),
      .i_rd   (p2_rd && i_rst_n),
      .i_wr   (p2_wr && i_rst_n),
      .i_addr (p2_wr ? p2_waddr : p2_raddr),
      .i_wdata(p2_wdata),
      .i_wmask(p2_wmask),
      .o_rdata(p2_rdata)
  );

  // RATE MATCHING
  logic chunk_valid;
  logic chunk_parity;
  logic [CHUNK_POS-1:0] chunk_keep;

  assign walk_start = trellis_done;
  assign pack_drain = (state_r == ENC_DRAIN);

  stn_enc_walk u_walk (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(walk_start),
      .i_run(state_r == ENC_RATE && !i_wr_done),
      .i_geom(geom_r),
      .i_ncb(job_r.ncb),
      .i_e(job_r.e),
      .i_start_parity(start_col_r >= START_COL_W'(SUBBLOCK_COLS)),
      .i_start_col   (start_col_r >= START_COL_W'(SUBBLOCK_COLS) ?
                          COL_W'((start_col_r - START_COL_W'(SUBBLOCK_COLS)) >> 1) :
                          COL_W'(start_col_r)),
      .i_start_pos(start_pos_r),
      .i_perm(perm_r),
      .i_room(pack_room),
      .o_busy(walk_busy),
      .o_sp_rd(sp_rd),
      .o_sp_addr(sp_raddr),
      .o_p2_rd(p2_rd),
      .o_p2_addr(p2_raddr),
      .o_chunk_valid(chunk_valid),
      .o_chunk_parity(chunk_parity),
      .o_chunk_keep(chunk_keep)
  );

  stn_enc_pack u_pack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (walk_start),
      .i_e           (job_r.e),
      .i_drain       (pack_drain),
      .i_chunk_valid (chunk_valid),
      .i_chunk_parity(chunk_parity),
      .i_chunk_keep  (chunk_keep),
      .i_sp_rdata    (sp_rdata),
      .i_p2_rdata    (p2_rdata),
      .o_room        (pack_room),
      .o_idle        (pack_idle),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  (beat_ready),
      .o_beat_data   (o_wr_data)
  );

  // Nothing is offered from the done pulse on, because the stream may end early on an error
  assign o_wr_valid = beat_valid && (state_r == ENC_RATE) && !i_wr_done;
  assign beat_ready = i_wr_ready && (state_r == ENC_RATE) && !i_wr_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ENC_IDLE);

  a_read_beats_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> state_r inside {ENC_GEOM, ENC_READ});

  a_write_done_in_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |-> state_r == ENC_RATE);

  a_read_done_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_done |-> state_r inside {ENC_GEOM, ENC_READ});

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !qpp_collision);

  a_one_access_per_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(info_wr && info_rd) && !(sp_wr && sp_rd) && !(p2_wr && p2_rd));

  a_walk_only_in_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_valid |-> state_r == ENC_RATE);

  a_walk_stopped_after_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENC_END |-> !walk_busy && pack_idle);

  a_stream_commands_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENC_IDLE |-> !o_rd_cmd_valid && !o_wr_cmd_valid);

  a_rd_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_cmd_valid && !i_rd_cmd_ready |=> o_rd_cmd_valid && $stable(
      o_rd_cmd_addr
  ) && $stable(
      o_rd_cmd_bytes
  ));

  a_wr_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_cmd_valid && !i_wr_cmd_ready |=> o_wr_cmd_valid && $stable(
      o_wr_cmd_addr
  ) && $stable(
      o_wr_cmd_bytes
  ));

  // A beat is held until taken, unless the command ends in the next cycle
  a_wr_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready && !i_wr_done |=> i_wr_done || (o_wr_valid && $stable(
      o_wr_data
  )));
`endif

endmodule
