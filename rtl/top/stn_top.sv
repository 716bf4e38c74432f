// Top level of the Satun-TDEC turbo decoder block.
module stn_top
  import stn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode, // every clock gate open for scan

    // AXI4-LITE SUBORDINATE
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 MANAGER
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    output logic o_irq
);

  // CLOCK GATES
  logic ratedm_clk_en;
  logic ratedm_clk;
  logic [LANES-1:0] siso_clk_en;
  logic [LANES-1:0] siso_clk;

  stn_clkgate u_ratedm_gate (
      .i_clk    (i_clk),
      .i_en     (ratedm_clk_en),
      .i_test_en(i_test_mode),
      .o_clk    (ratedm_clk)
  );

  for (genvar t = 0; t < LANES; t++) begin : g_siso_gate
    stn_clkgate u_gate (
        .i_clk    (i_clk),
        .i_en     (siso_clk_en[t]),
        .i_test_en(i_test_mode),
        .o_clk    (siso_clk[t])
    );
  end

  logic enc_clk_en;
  logic enc_clk;

  stn_clkgate u_enc_gate (
      .i_clk    (i_clk),
      .i_en     (enc_clk_en),
      .i_test_en(i_test_mode),
      .o_clk    (enc_clk)
  );

  // RING AND REPORTS
  logic desc_valid;
  logic desc_ready;
  desc_t desc;
  logic [SLOT_W-1:0] desc_slot;
  logic cmpl_valid;
  logic cmpl_ready;
  cmpl_t cmpl;
  logic [SLOT_W-1:0] cmpl_slot;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm;

  stn_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq),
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

  // DMA STREAMS
  // Streams that never abort have their abort tied low
  logic [RD_STREAMS-1:0] rd_cmd_valid;
  logic [RD_STREAMS-1:0] rd_cmd_ready;
  logic [RD_STREAMS-1:0][AXI_ADDR_W-1:0] rd_cmd_addr;
  logic [RD_STREAMS-1:0][DMA_BYTES_W-1:0] rd_cmd_bytes;
  logic [RD_STREAMS-1:0] rd_ready;
  logic [RD_STREAMS-1:0] rd_abort;
  // Some clients leave part of what their stream returns unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RD_STREAMS-1:0] rd_ar_start;
  logic [RD_STREAMS-1:0] rd_valid;
  logic [RD_STREAMS-1:0][AXI_DATA_W-1:0] rd_data;
  logic [RD_STREAMS-1:0] rd_last;
  logic [RD_STREAMS-1:0] rd_done;
  logic [RD_STREAMS-1:0] rd_err;
  logic [WR_STREAMS-1:0] wr_cmd_ready;
  logic [WR_STREAMS-1:0] wr_ready;
  logic [WR_STREAMS-1:0] wr_done;
  logic [WR_STREAMS-1:0] wr_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WR_STREAMS-1:0] wr_cmd_valid;
  logic [WR_STREAMS-1:0][AXI_ADDR_W-1:0] wr_cmd_addr;
  logic [WR_STREAMS-1:0][DMA_BYTES_W-1:0] wr_cmd_bytes;
  logic [WR_STREAMS-1:0] wr_valid;
  logic [WR_STREAMS-1:0][AXI_DATA_W-1:0] wr_data;
  logic [WR_STREAMS-1:0] wr_abort;

  localparam int unsigned RD_LLR = 0;
  localparam int unsigned RD_SB = 1;
  localparam int unsigned RD_ENC = 2;
  localparam int unsigned WR_SB = 0;
  localparam int unsigned WR_DEC = 1;
  localparam int unsigned WR_ENC = 2;

  assign rd_abort[RD_ENC] = 1'b0;
  assign wr_abort[WR_DEC] = 1'b0;
  assign wr_abort[WR_ENC] = 1'b0;

  stn_dma u_dma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_cmd_valid(rd_cmd_valid),
      .o_rd_cmd_ready(rd_cmd_ready),
      .i_rd_cmd_addr (rd_cmd_addr),
      .i_rd_cmd_bytes(rd_cmd_bytes),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    (rd_ready),
      .o_rd_data     (rd_data),
      .o_rd_last     (rd_last),
      .o_rd_done     (rd_done),
      .o_rd_err      (rd_err),
      .i_rd_abort    (rd_abort),
      .o_rd_ar_start (rd_ar_start),
      .i_wr_cmd_valid(wr_cmd_valid),
      .o_wr_cmd_ready(wr_cmd_ready),
      .i_wr_cmd_addr (wr_cmd_addr),
      .i_wr_cmd_bytes(wr_cmd_bytes),
      .i_wr_valid    (wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr_data     (wr_data),
      .o_wr_done     (wr_done),
      .o_wr_err      (wr_err),
      .i_wr_abort    (wr_abort),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arcache (o_axi_arcache),
      .o_axi_arprot  (o_axi_arprot),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast)
  );

  // ENCODER
  logic enc_start;
  desc_t enc_desc;
  logic enc_busy;
  logic enc_done;
  status_e enc_status;

  stn_enc u_enc (
      .i_clk         (enc_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (enc_start),
      .i_desc        (enc_desc),
      .i_perm        (perm),
      .o_busy        (enc_busy),
      .o_done        (enc_done),
      .o_status      (enc_status),
      .o_rd_cmd_valid(rd_cmd_valid[RD_ENC]),
      .i_rd_cmd_ready(rd_cmd_ready[RD_ENC]),
      .o_rd_cmd_addr (rd_cmd_addr[RD_ENC]),
      .o_rd_cmd_bytes(rd_cmd_bytes[RD_ENC]),
      .i_rd_valid    (rd_valid[RD_ENC]),
      .o_rd_ready    (rd_ready[RD_ENC]),
      .i_rd_data     (rd_data[RD_ENC]),
      .i_rd_last     (rd_last[RD_ENC]),
      .i_rd_done     (rd_done[RD_ENC]),
      .i_rd_err      (rd_err[RD_ENC]),
      .o_wr_cmd_valid(wr_cmd_valid[WR_ENC]),
      .i_wr_cmd_ready(wr_cmd_ready[WR_ENC]),
      .o_wr_cmd_addr (wr_cmd_addr[WR_ENC]),
      .o_wr_cmd_bytes(wr_cmd_bytes[WR_ENC]),
      .o_wr_valid    (wr_valid[WR_ENC]),
      .i_wr_ready    (wr_ready[WR_ENC]),
      .o_wr_data     (wr_data[WR_ENC]),
      .i_wr_done     (wr_done[WR_ENC]),
      .i_wr_err      (wr_err[WR_ENC])
  );

  // RATE RECOVERY
  logic load_start;
  desc_t load_desc;
  logic load_busy;
  logic load_done;
  status_e load_status;
  /* verilator lint_off UNUSEDSIGNAL */
  // The halt rule follows the descriptor and the status, not the issued writes
  logic load_sb_write_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] ld1_valid;
  llr_field_e [LANES-1:0] ld1_field;
  logic [LANES-1:0][ROW_W-1:0] ld1_row;
  logic [LANES-1:0][CH_W-1:0] ld1_value;
  logic [LANES-1:0] ld2_valid;
  logic [LANES-1:0][ROW_W-1:0] ld2_row;
  logic [LANES-1:0][CH_W-1:0] ld2_value;
  logic tail_valid;
  logic [TAIL_IDX_W-1:0] tail_index;
  logic [CH_W-1:0] tail_value;

  stn_ratedm u_ratedm (
      .i_clk            (ratedm_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (load_start),
      .i_desc           (load_desc),
      .i_perm           (perm),
      .o_busy           (load_busy),
      .o_done           (load_done),
      .o_status         (load_status),
      .o_sb_write_issued(load_sb_write_issued),
      .o_llr_cmd_valid  (rd_cmd_valid[RD_LLR]),
      .i_llr_cmd_ready  (rd_cmd_ready[RD_LLR]),
      .o_llr_cmd_addr   (rd_cmd_addr[RD_LLR]),
      .o_llr_cmd_bytes  (rd_cmd_bytes[RD_LLR]),
      .i_llr_valid      (rd_valid[RD_LLR]),
      .o_llr_ready      (rd_ready[RD_LLR]),
      .i_llr_data       (rd_data[RD_LLR]),
      .i_llr_last       (rd_last[RD_LLR]),
      .i_llr_done       (rd_done[RD_LLR]),
      .i_llr_err        (rd_err[RD_LLR]),
      .o_llr_abort      (rd_abort[RD_LLR]),
      .o_sb_rd_cmd_valid(rd_cmd_valid[RD_SB]),
      .i_sb_rd_cmd_ready(rd_cmd_ready[RD_SB]),
      .o_sb_rd_cmd_addr (rd_cmd_addr[RD_SB]),
      .o_sb_rd_cmd_bytes(rd_cmd_bytes[RD_SB]),
      .i_sb_rd_valid    (rd_valid[RD_SB]),
      .o_sb_rd_ready    (rd_ready[RD_SB]),
      .i_sb_rd_data     (rd_data[RD_SB]),
      .i_sb_rd_done     (rd_done[RD_SB]),
      .i_sb_rd_err      (rd_err[RD_SB]),
      .o_sb_rd_abort    (rd_abort[RD_SB]),
      .o_sb_cmd_valid   (wr_cmd_valid[WR_SB]),
      .i_sb_cmd_ready   (wr_cmd_ready[WR_SB]),
      .o_sb_cmd_addr    (wr_cmd_addr[WR_SB]),
      .o_sb_cmd_bytes   (wr_cmd_bytes[WR_SB]),
      .o_sb_valid       (wr_valid[WR_SB]),
      .i_sb_ready       (wr_ready[WR_SB]),
      .o_sb_data        (wr_data[WR_SB]),
      .i_sb_done        (wr_done[WR_SB]),
      .i_sb_err         (wr_err[WR_SB]),
      .o_sb_abort       (wr_abort[WR_SB]),
      .o_ld1_valid      (ld1_valid),
      .o_ld1_field      (ld1_field),
      .o_ld1_row        (ld1_row),
      .o_ld1_value      (ld1_value),
      .o_ld2_valid      (ld2_valid),
      .o_ld2_row        (ld2_row),
      .o_ld2_value      (ld2_value),
      .o_tail_valid     (tail_valid),
      .o_tail_index     (tail_index),
      .o_tail_value     (tail_value)
  );

  // LLR AND EXTRINSIC MEMORY
  logic llr_load_set;
  logic llr_dec_set;
  logic llr_rd_valid;
  logic llr_rd_interleave;
  logic [ROW_W-1:0] llr_rd_row;
  logic [ROW_W-1:0] llr_rd_row_nat;
  logic [LANES-1:0][BANK_W-1:0] llr_rd_bank;
  // RAM WRAPPER STROBES FOR THE ACCESS COUNTERS
  stn_sched_pkg::acc_events_t acc;

  logic llr_rd_extrinsic;
  logic llr_rd_data_valid;
  siso_in_t [LANES-1:0] llr_rd_data;
  logic llr_wr_valid;
  logic [ROW_W-1:0] llr_wr_row;
  logic [LANES-1:0][BANK_W-1:0] llr_wr_bank;
  extr_word_t [LANES-1:0] llr_wr_data;
  logic llr_wr_idle;
  logic llr_hold_overflow;
  logic [TAIL_VALUES-1:0][CH_W-1:0] tail;

  stn_llrmem u_llrmem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load_set     (llr_load_set),
      .i_ld1_valid    (ld1_valid),
      .i_ld1_field    (ld1_field),
      .i_ld1_row      (ld1_row),
      .i_ld1_value    (ld1_value),
      .i_ld2_valid    (ld2_valid),
      .i_ld2_row      (ld2_row),
      .i_ld2_value    (ld2_value),
      .i_tail_valid   (tail_valid),
      .i_tail_index   (tail_index),
      .i_tail_value   (tail_value),
      .i_dec_set      (llr_dec_set),
      .i_rd_valid     (llr_rd_valid),
      .i_rd_interleave(llr_rd_interleave),
      .i_rd_row       (llr_rd_row),
      .i_rd_row_nat   (llr_rd_row_nat),
      .i_rd_bank      (llr_rd_bank),
      .i_rd_extrinsic (llr_rd_extrinsic),
      .o_rd_valid     (llr_rd_data_valid),
      .o_rd_data      (llr_rd_data),
      .i_wr_valid     (llr_wr_valid),
      .i_wr_row       (llr_wr_row),
      .i_wr_bank      (llr_wr_bank),
      .i_wr_data      (llr_wr_data),
      .o_wr_idle      (llr_wr_idle),
      .o_hold_overflow(llr_hold_overflow),
      .o_tail         (tail),
      .o_acc_llr_rd   (acc.llr_rd),
      .o_acc_llr_wr   (acc.llr_wr),
      .o_acc_extr_rd  (acc.extr_rd),
      .o_acc_extr_wr  (acc.extr_wr)
  );

  // QPP GENERATOR
  logic qpp_setup;
  logic [K_W-1:0] qpp_k;
  logic [QPP_F_W-1:0] qpp_f1;
  logic [QPP_F_W-1:0] qpp_f2;
  logic qpp_setup_done;
  logic qpp_interleave;
  logic qpp_fwd_start;
  logic qpp_fwd_step;
  logic [ROW_W-1:0] qpp_fwd_row;
  logic [ROW_W-1:0] qpp_fwd_row_nat;
  logic [LANES-1:0][BANK_W-1:0] qpp_fwd_bank;
  logic qpp_bwd_start;
  logic qpp_bwd_step;
  logic [ROW_W-1:0] qpp_bwd_row;
  logic [LANES-1:0][BANK_W-1:0] qpp_bwd_bank;
  logic qpp_collision;

  stn_qpp #(
      .LANES(LANES)
  ) u_qpp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (qpp_setup),
      .i_k          (qpp_k),
      .i_f1         (qpp_f1),
      .i_f2         (qpp_f2),
      .o_setup_done (qpp_setup_done),
      .i_interleave (qpp_interleave),
      .i_fwd_start  (qpp_fwd_start),
      .i_fwd_step   (qpp_fwd_step),
      .o_fwd_row    (qpp_fwd_row),
      .o_fwd_row_nat(qpp_fwd_row_nat),
      .o_fwd_bank   (qpp_fwd_bank),
      .i_bwd_start  (qpp_bwd_start),
      .i_bwd_step   (qpp_bwd_step),
      .o_bwd_row    (qpp_bwd_row),
      .o_bwd_bank   (qpp_bwd_bank),
      .o_collision  (qpp_collision)
  );

  // SISO ENGINES
  logic [LANES-1:0] siso_acc_metric_rd;
  logic [LANES-1:0] siso_acc_metric_wr;
  logic [LANES-1:0] siso_acc_decided_rd;
  logic [LANES-1:0] siso_acc_decided_wr;
  logic [LANES-1:0] siso_acc_boundary_rd;
  logic [LANES-1:0] siso_acc_boundary_wr;

  // Segment metrics pass from engine t to t + 1 (alpha) and t - 1 (beta). The outer ends have
  // no partner.
  dec_mode_e siso_mode;
  logic [SCALE_W-1:0] siso_scale;
  logic [SEG_W-1:0] siso_seg_len;
  logic siso_start;
  logic siso_dec;
  logic siso_first_job;
  logic siso_first_dec;
  logic [ESD_THRESH_W-1:0] siso_esd_thresh;
  logic siso_esd_decide;
  logic siso_esd_read;
  logic siso_abort;
  logic siso_in_valid;
  logic [LANES-1:0] siso_out_valid;
  siso_out_t [LANES-1:0] siso_out;
  logic [LANES-1:0] siso_done;
  // Engine 0 receives no alpha and engine 3 no beta from a neighbour
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES:0] seg_alpha_valid;
  metric_vec_t [LANES:0] seg_alpha;
  logic [LANES:0] seg_beta_valid;
  metric_vec_t [LANES:0] seg_beta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seg_alpha_valid[0] = 1'b0;
  assign seg_alpha[0] = '0;
  assign seg_beta_valid[LANES] = 1'b0;
  assign seg_beta[LANES] = '0;

  for (genvar t = 0; t < LANES; t++) begin : g_siso
    stn_siso #(
        .FIRST(t == 0),
        .LAST (t == LANES - 1)
    ) u_siso (
        .i_clk            (siso_clk[t]),
        .i_rst_n          (i_rst_n),
        .i_mode           (siso_mode),
        .i_scale          (siso_scale),
        .i_seg_len        (siso_seg_len),
        .i_tail           (tail),
        .i_start          (siso_start),
        .i_dec            (siso_dec),
        .i_first_job      (siso_first_job),
        .i_first_dec      (siso_first_dec),
        .i_esd_thresh     (siso_esd_thresh),
        .i_esd_decide     (siso_esd_decide),
        .i_esd_read       (siso_esd_read),
        .i_abort          (siso_abort),
        .i_in_valid       (siso_in_valid),
        .i_in             (llr_rd_data[t]),
        .o_out_valid      (siso_out_valid[t]),
        .o_out            (siso_out[t]),
        .o_done           (siso_done[t]),
        .o_seg_alpha_valid(seg_alpha_valid[t+1]),
        .o_seg_alpha      (seg_alpha[t+1]),
        .o_seg_beta_valid (seg_beta_valid[t]),
        .o_seg_beta       (seg_beta[t]),
        .i_seg_alpha_valid(seg_alpha_valid[t]),
        .i_seg_alpha      (seg_alpha[t]),
        .i_seg_beta_valid (seg_beta_valid[t+1]),
        .i_seg_beta       (seg_beta[t+1]),
        .o_acc_metric_rd  (siso_acc_metric_rd[t]),
        .o_acc_metric_wr  (siso_acc_metric_wr[t]),
        .o_acc_decided_rd (siso_acc_decided_rd[t]),
        .o_acc_decided_wr (siso_acc_decided_wr[t]),
        .o_acc_boundary_rd(siso_acc_boundary_rd[t]),
        .o_acc_boundary_wr(siso_acc_boundary_wr[t])
    );
  end

  assign llr_rd_extrinsic = !siso_first_job;

  // An engine's RAMs see a clock edge only while its gate is open. The engine registers its
  // strobes on that edge, so a strobe is new in the cycle after an open gate and is held, not
  // repeated, while the gate is closed.
  for (genvar t = 0; t < LANES; t++) begin : g_siso_acc
    logic engine_clocked_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        engine_clocked_r <= 1'b0;
      end else begin
        engine_clocked_r <= siso_clk_en[t] || i_test_mode;
      end
    end

    assign acc.metric_rd[t]   = engine_clocked_r && siso_acc_metric_rd[t];
    assign acc.metric_wr[t]   = engine_clocked_r && siso_acc_metric_wr[t];
    assign acc.decided_rd[t]  = engine_clocked_r && siso_acc_decided_rd[t];
    assign acc.decided_wr[t]  = engine_clocked_r && siso_acc_decided_wr[t];
    assign acc.boundary_rd[t] = engine_clocked_r && siso_acc_boundary_rd[t];
    assign acc.boundary_wr[t] = engine_clocked_r && siso_acc_boundary_wr[t];
  end

  // STOPPING UNIT
  logic stop_hd_valid;
  logic stop_hd_buf;
  logic [ROW_W-1:0] stop_hd_row;
  logic [LANES-1:0][BANK_W-1:0] stop_hd_bank;
  logic [LANES-1:0] stop_hd_bit;
  logic [LANES-1:0] stop_hd_changed;
  logic [stn_sched_pkg::HARD_BUFFERS-1:0] stop_buf_free;
  logic stop_alloc;
  logic stop_alloc_buf;
  logic stop_abort_done;
  logic stop_abort_buf;
  logic stop_hi_done;
  logic stop_hi_buf;
  logic [HALF_W-1:0] stop_hi_h;
  logic [K_W-1:0] stop_k;
  logic [K_W-1:0] stop_f;
  logic [CRC_LEN_W-1:0] stop_crc_len;
  logic [CRC_MAX-1:0] stop_crc_poly;
  logic stop_crc_stop;
  logic [SIGN_W-1:0] stop_sign_count;
  logic [ITER_W-1:0] stop_iter_limit;
  logic stop_verdict_valid;
  logic [HALF_W-1:0] stop_verdict_h;
  logic stop_verdict_buf;
  stop_reason_e stop_verdict_stop;
  crc_result_e stop_verdict_crc;
  logic stop_out_start;
  logic stop_out_buf;
  logic [K_W-1:0] stop_out_k;
  logic [K_W-1:0] stop_out_f;
  logic stop_out_valid;
  logic stop_out_ready;
  logic [AXI_DATA_W-1:0] stop_out_data;
  logic stop_out_last;
  logic stop_out_done;
  logic stop_sign_due;

  stn_stop u_stop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hd_valid     (stop_hd_valid),
      .i_hd_buf       (stop_hd_buf),
      .i_hd_row       (stop_hd_row),
      .i_hd_bank      (stop_hd_bank),
      .i_hd_bit       (stop_hd_bit),
      .i_hd_changed   (stop_hd_changed),
      .o_buf_free     (stop_buf_free),
      .i_alloc        (stop_alloc),
      .i_alloc_buf    (stop_alloc_buf),
      .i_abort_done   (stop_abort_done),
      .i_abort_buf    (stop_abort_buf),
      .i_hi_done      (stop_hi_done),
      .i_hi_buf       (stop_hi_buf),
      .i_hi_h         (stop_hi_h),
      .i_k            (stop_k),
      .i_f            (stop_f),
      .i_crc_len      (stop_crc_len),
      .i_crc_poly     (stop_crc_poly),
      .i_crc_stop     (stop_crc_stop),
      .i_sign_count   (stop_sign_count),
      .i_iter_limit   (stop_iter_limit),
      .o_verdict_valid(stop_verdict_valid),
      .o_verdict_h    (stop_verdict_h),
      .o_verdict_buf  (stop_verdict_buf),
      .o_verdict_stop (stop_verdict_stop),
      .o_verdict_crc  (stop_verdict_crc),
      .o_sign_due     (stop_sign_due),
      .i_out_start    (stop_out_start),
      .i_out_buf      (stop_out_buf),
      .i_out_k        (stop_out_k),
      .i_out_f        (stop_out_f),
      .o_out_valid    (stop_out_valid),
      .i_out_ready    (stop_out_ready),
      .o_out_data     (stop_out_data),
      .o_out_last     (stop_out_last),
      .o_out_done     (stop_out_done),
      .o_acc_hard_wr  (acc.hard_wr),
      .o_acc_sweep_rd (acc.sweep_rd),
      .o_acc_out_rd   (acc.out_rd)
  );

  // SCHEDULER
  stn_sched u_sched (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc_valid        (desc_valid),
      .o_desc_ready        (desc_ready),
      .i_desc              (desc),
      .i_desc_slot         (desc_slot),
      .o_cmpl_valid        (cmpl_valid),
      .i_cmpl_ready        (cmpl_ready),
      .o_cmpl              (cmpl),
      .o_cmpl_slot         (cmpl_slot),
      .o_ratedm_clk_en     (ratedm_clk_en),
      .o_load_start        (load_start),
      .o_load_desc         (load_desc),
      .i_load_done         (load_done),
      .i_load_status       (load_status),
      .i_load_ar_start     (rd_ar_start[RD_LLR]),
      .i_load_busy         (load_busy),
      .i_perm              (perm),
      .o_enc_clk_en        (enc_clk_en),
      .o_enc_start         (enc_start),
      .o_enc_desc          (enc_desc),
      .i_enc_done          (enc_done),
      .i_enc_status        (enc_status),
      .i_enc_ar_start      (rd_ar_start[RD_ENC]),
      .i_enc_busy          (enc_busy),
      .o_qpp_setup         (qpp_setup),
      .o_qpp_k             (qpp_k),
      .o_qpp_f1            (qpp_f1),
      .o_qpp_f2            (qpp_f2),
      .i_qpp_setup_done    (qpp_setup_done),
      .o_qpp_interleave    (qpp_interleave),
      .o_qpp_fwd_start     (qpp_fwd_start),
      .o_qpp_fwd_step      (qpp_fwd_step),
      .i_qpp_fwd_row       (qpp_fwd_row),
      .i_qpp_fwd_row_nat   (qpp_fwd_row_nat),
      .i_qpp_fwd_bank      (qpp_fwd_bank),
      .o_qpp_bwd_start     (qpp_bwd_start),
      .o_qpp_bwd_step      (qpp_bwd_step),
      .i_qpp_bwd_row       (qpp_bwd_row),
      .i_qpp_bwd_bank      (qpp_bwd_bank),
      .i_qpp_collision     (qpp_collision),
      .o_llr_load_set      (llr_load_set),
      .o_llr_dec_set       (llr_dec_set),
      .o_llr_rd_valid      (llr_rd_valid),
      .o_llr_rd_interleave (llr_rd_interleave),
      .o_llr_rd_row        (llr_rd_row),
      .o_llr_rd_row_nat    (llr_rd_row_nat),
      .o_llr_rd_bank       (llr_rd_bank),
      .i_llr_rd_valid      (llr_rd_data_valid),
      .o_llr_wr_valid      (llr_wr_valid),
      .o_llr_wr_row        (llr_wr_row),
      .o_llr_wr_bank       (llr_wr_bank),
      .o_llr_wr_data       (llr_wr_data),
      .i_llr_wr_idle       (llr_wr_idle),
      .i_llr_hold_overflow (llr_hold_overflow),
      .o_siso_clk_en       (siso_clk_en),
      .o_siso_mode         (siso_mode),
      .o_siso_scale        (siso_scale),
      .o_siso_seg_len      (siso_seg_len),
      .o_siso_start        (siso_start),
      .o_siso_dec          (siso_dec),
      .o_siso_first_job    (siso_first_job),
      .o_siso_first_dec    (siso_first_dec),
      .o_siso_esd_thresh   (siso_esd_thresh),
      .o_siso_esd_decide   (siso_esd_decide),
      .o_siso_esd_read     (siso_esd_read),
      .o_siso_abort        (siso_abort),
      .o_siso_in_valid     (siso_in_valid),
      .i_siso_out_valid    (siso_out_valid),
      .i_siso_out          (siso_out),
      .i_siso_done         (siso_done),
      .o_stop_hd_valid     (stop_hd_valid),
      .o_stop_hd_buf       (stop_hd_buf),
      .o_stop_hd_row       (stop_hd_row),
      .o_stop_hd_bank      (stop_hd_bank),
      .o_stop_hd_bit       (stop_hd_bit),
      .o_stop_hd_changed   (stop_hd_changed),
      .i_stop_buf_free     (stop_buf_free),
      .o_stop_alloc        (stop_alloc),
      .o_stop_alloc_buf    (stop_alloc_buf),
      .o_stop_abort_done   (stop_abort_done),
      .o_stop_abort_buf    (stop_abort_buf),
      .o_stop_hi_done      (stop_hi_done),
      .o_stop_hi_buf       (stop_hi_buf),
      .o_stop_hi_h         (stop_hi_h),
      .o_stop_k            (stop_k),
      .o_stop_f            (stop_f),
      .o_stop_crc_len      (stop_crc_len),
      .o_stop_crc_poly     (stop_crc_poly),
      .o_stop_crc_stop     (stop_crc_stop),
      .o_stop_sign_count   (stop_sign_count),
      .o_stop_iter_limit   (stop_iter_limit),
      .i_stop_verdict_valid(stop_verdict_valid),
      .i_stop_verdict_h    (stop_verdict_h),
      .i_stop_verdict_buf  (stop_verdict_buf),
      .i_stop_verdict_stop (stop_verdict_stop),
      .i_stop_verdict_crc  (stop_verdict_crc),
      .i_stop_sign_due     (stop_sign_due),
      .o_stop_out_start    (stop_out_start),
      .o_stop_out_buf      (stop_out_buf),
      .o_stop_out_k        (stop_out_k),
      .o_stop_out_f        (stop_out_f),
      .i_stop_out_valid    (stop_out_valid),
      .o_stop_out_ready    (stop_out_ready),
      .i_stop_out_data     (stop_out_data),
      .i_stop_out_last     (stop_out_last),
      .i_stop_out_done     (stop_out_done),
      .o_dec_cmd_valid     (wr_cmd_valid[WR_DEC]),
      .i_dec_cmd_ready     (wr_cmd_ready[WR_DEC]),
      .o_dec_cmd_addr      (wr_cmd_addr[WR_DEC]),
      .o_dec_cmd_bytes     (wr_cmd_bytes[WR_DEC]),
      .o_dec_valid         (wr_valid[WR_DEC]),
      .i_dec_ready         (wr_ready[WR_DEC]),
      .o_dec_data          (wr_data[WR_DEC]),
      .i_dec_done          (wr_done[WR_DEC]),
      .i_dec_err           (wr_err[WR_DEC]),
      .i_acc               (acc)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset holds every handshake output of both ports low, and the interrupt
  a_ports_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      !(o_axil_awready || o_axil_wready || o_axil_arready || o_axil_bvalid || o_axil_rvalid) &&
      !(o_axi_awvalid || o_axi_wvalid || o_axi_arvalid || o_axi_bready || o_axi_rready) &&
      !o_irq);

  // Every gated unit sees the clock edges of its reset
  a_gates_open_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      ratedm_clk_en && enc_clk_en && (siso_clk_en == '1));

  a_engines_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (siso_clk_en == '0) || (siso_clk_en == '1));

  a_engines_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      siso_start || siso_abort || siso_in_valid |-> siso_clk_en == '1);

  a_load_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_start || load_busy || load_done |-> ratedm_clk_en);

  a_encode_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enc_start || enc_busy || enc_done |-> enc_clk_en);
`endif

endmodule
