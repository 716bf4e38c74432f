// 64-bit AXI4 manager serving three read and three write client streams.
module stn_dma
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter int unsigned RD_BUFFER_DEPTH[RD_STREAMS] = RD_BUFFER_BEATS,
    parameter int unsigned WR_BUFFER_DEPTH[WR_STREAMS] = WR_BUFFER_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // READ STREAMS
    input  logic [RD_STREAMS-1:0]                  i_rd_cmd_valid,
    output logic [RD_STREAMS-1:0]                  o_rd_cmd_ready,
    input  logic [RD_STREAMS-1:0][ AXI_ADDR_W-1:0] i_rd_cmd_addr,
    input  logic [RD_STREAMS-1:0][DMA_BYTES_W-1:0] i_rd_cmd_bytes,
    output logic [RD_STREAMS-1:0]                  o_rd_valid,
    input  logic [RD_STREAMS-1:0]                  i_rd_ready,
    output logic [RD_STREAMS-1:0][ AXI_DATA_W-1:0] o_rd_data,
    output logic [RD_STREAMS-1:0]                  o_rd_last,
    output logic [RD_STREAMS-1:0]                  o_rd_done,
    output logic [RD_STREAMS-1:0]                  o_rd_err,
    input  logic [RD_STREAMS-1:0]                  i_rd_abort,
    output logic [RD_STREAMS-1:0]                  o_rd_ar_start,   // a burst first on ARVALID

    // WRITE STREAMS
    input  logic [WR_STREAMS-1:0]                  i_wr_cmd_valid,
    output logic [WR_STREAMS-1:0]                  o_wr_cmd_ready,
    input  logic [WR_STREAMS-1:0][ AXI_ADDR_W-1:0] i_wr_cmd_addr,
    input  logic [WR_STREAMS-1:0][DMA_BYTES_W-1:0] i_wr_cmd_bytes,
    input  logic [WR_STREAMS-1:0]                  i_wr_valid,
    output logic [WR_STREAMS-1:0]                  o_wr_ready,
    input  logic [WR_STREAMS-1:0][ AXI_DATA_W-1:0] i_wr_data,
    output logic [WR_STREAMS-1:0]                  o_wr_done,
    output logic [WR_STREAMS-1:0]                  o_wr_err,
    input  logic [WR_STREAMS-1:0]                  i_wr_abort,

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
    input  logic                  i_axi_rlast
);

  localparam int unsigned ORDER_W = STREAM_INDEX_W + BURST_W;

  // READ REQUESTS
  logic [RD_STREAMS-1:0] rd_req_valid;
  logic [RD_STREAMS-1:0][WORD_ADDR_W-1:0] rd_req_addr;
  logic [RD_STREAMS-1:0][BURST_W-1:0] rd_req_beats;
  logic [RD_STREAMS-1:0] rd_grant;
  logic ar_free;
  logic ar_enable;
  logic [AXI_ID_W-1:0] ar_id;
  logic [WORD_ADDR_W-1:0] ar_word_addr;
  logic [BURST_W-1:0] ar_beats;
  logic ar_valid_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;
  logic [READS_OUTSTANDING_W-1:0] reads_outstanding_r;
  logic [READS_OUTSTANDING_W-1:0] reads_outstanding_nxt;
  logic [RD_STREAMS-1:0] ar_start_r;

  // READ DATA
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic r_err_r;  // SLVERR or DECERR
  logic r_last_r;
  logic [RD_STREAMS-1:0] rd_beat_valid;

  // WRITE REQUESTS
  logic [WR_STREAMS-1:0] wr_req_valid;
  logic [WR_STREAMS-1:0][WORD_ADDR_W-1:0] wr_req_addr;
  logic [WR_STREAMS-1:0][BURST_W-1:0] wr_req_beats;
  logic [WR_STREAMS-1:0] wr_grant;
  logic aw_free;
  logic aw_enable;
  logic [AXI_ID_W-1:0] aw_id;
  logic [STREAM_INDEX_W-1:0] aw_stream;
  logic [WORD_ADDR_W-1:0] aw_word_addr;
  logic [BURST_W-1:0] aw_beats;
  logic aw_valid_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [AXI_LEN_W-1:0] aw_len_r;

  // WRITE DATA
  logic order_push_ready;
  logic order_valid;
  logic [ORDER_W-1:0] order_head;
  logic [$clog2(W_ORDER_DEPTH+1)-1:0] order_count;
  logic [STREAM_INDEX_W-1:0] w_stream;
  logic [BURST_W-1:0] w_beats;
  logic [BURST_W-1:0] w_count_r;  // beats of the head burst already sent
  logic [BURST_W-1:0] w_count_nxt;
  logic [WR_STREAMS-1:0] wr_beat_valid;
  logic [WR_STREAMS-1:0][AXI_DATA_W-1:0] wr_beat_data;
  logic [WR_STREAMS-1:0][AXI_STRB_W-1:0] wr_beat_strb;
  logic [WR_STREAMS-1:0] wr_beat_pop;
  logic [WR_STREAMS-1:0] wr_burst_sent;
  logic w_free;
  logic w_load;
  logic w_load_last;
  logic w_valid_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic w_last_r;

  // WRITE RESPONSES
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic b_err_r;
  logic [WR_STREAMS-1:0] wr_resp_valid;

  // READ STREAMS
  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd_stream
    assign rd_beat_valid[r] = r_valid_r && (r_id_r == RD_STREAM_ID[r]);

    stn_dma_rd_stream #(
        .BUFFER_BEATS(RD_BUFFER_DEPTH[r])
    ) u_rd_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_rd_cmd_valid[r]),
        .o_cmd_ready (o_rd_cmd_ready[r]),
        .i_cmd_addr  (i_rd_cmd_addr[r]),
        .i_cmd_bytes (i_rd_cmd_bytes[r]),
        .o_valid     (o_rd_valid[r]),
        .i_ready     (i_rd_ready[r]),
        .o_data      (o_rd_data[r]),
        .o_last      (o_rd_last[r]),
        .o_done      (o_rd_done[r]),
        .o_err       (o_rd_err[r]),
        .i_abort     (i_rd_abort[r]),
        .o_req_valid (rd_req_valid[r]),
        .o_req_addr  (rd_req_addr[r]),
        .o_req_beats (rd_req_beats[r]),
        .i_req_grant (rd_grant[r]),
        .i_beat_valid(rd_beat_valid[r]),
        .i_beat_data (r_data_r),
        .i_beat_err  (r_err_r)
    );
  end

  // AR ARBITRATION
  // The outstanding count includes the burst held in the AR register
  assign ar_free   = !ar_valid_r || i_axi_arready;
  assign ar_enable = ar_free && (reads_outstanding_r != READS_OUTSTANDING_W'(READS_OUTSTANDING));

  stn_dma_arbiter #(
      .REQUESTERS(RD_STREAMS)
  ) u_ar_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(rd_req_valid),
      .i_enable (ar_enable),
      .o_grant  (rd_grant)
  );

  always_comb begin
    ar_id        = '0;
    ar_word_addr = '0;
    ar_beats     = '0;
    for (int unsigned r = 0; r < RD_STREAMS; r++) begin
      if (rd_grant[r]) begin
        ar_id        = RD_STREAM_ID[r];
        ar_word_addr = rd_req_addr[r];
        ar_beats     = rd_req_beats[r];
      end
    end
  end

  assign reads_outstanding_nxt = reads_outstanding_r + READS_OUTSTANDING_W'(rd_grant != '0) -
      READS_OUTSTANDING_W'(r_valid_r && r_last_r);

  // AR REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r          <= 1'b0;
      ar_start_r          <= '0;
      reads_outstanding_r <= '0;
    end else begin
      reads_outstanding_r <= reads_outstanding_nxt;
      ar_start_r          <= rd_grant;
      if (rd_grant != '0) begin
        ar_valid_r <= 1'b1;
      end else if (i_axi_arready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_grant != '0) begin
      ar_id_r   <= ar_id;
      ar_addr_r <= {ar_word_addr, WORD_OFFSET_W'(0)};
      ar_len_r  <= AXI_LEN_W'(ar_beats - 1'b1);
    end
  end

  assign o_rd_ar_start = ar_start_r;

  // R REGISTER
  // RREADY is high whenever the block is out of reset, because every burst reserved its
  // buffer room before its address went out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_err_r  <= i_axi_rresp[1];
      r_last_r <= i_axi_rlast;
    end
  end

  // WRITE STREAMS
  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_wr_stream
    assign wr_resp_valid[w] = b_valid_r && (b_id_r == WR_STREAM_ID[w]);
    assign wr_beat_pop[w]   = w_load && (w_stream == STREAM_INDEX_W'(w));
    assign wr_burst_sent[w] = w_load_last && (w_stream == STREAM_INDEX_W'(w));

    stn_dma_wr_stream #(
        .BUFFER_BEATS(WR_BUFFER_DEPTH[w])
    ) u_wr_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_wr_cmd_valid[w]),
        .o_cmd_ready (o_wr_cmd_ready[w]),
        .i_cmd_addr  (i_wr_cmd_addr[w]),
        .i_cmd_bytes (i_wr_cmd_bytes[w]),
        .i_valid     (i_wr_valid[w]),
        .o_ready     (o_wr_ready[w]),
        .i_data      (i_wr_data[w]),
        .o_done      (o_wr_done[w]),
        .o_err       (o_wr_err[w]),
        .i_abort     (i_wr_abort[w]),
        .o_req_valid (wr_req_valid[w]),
        .o_req_addr  (wr_req_addr[w]),
        .o_req_beats (wr_req_beats[w]),
        .i_req_grant (wr_grant[w]),
        .o_beat_valid(wr_beat_valid[w]),
        .o_beat_data (wr_beat_data[w]),
        .o_beat_strb (wr_beat_strb[w]),
        .i_beat_pop  (wr_beat_pop[w]),
        .i_burst_sent(wr_burst_sent[w]),
        .i_resp_valid(wr_resp_valid[w]),
        .i_resp_err  (b_err_r)
    );
  end

  // AW ARBITRATION
  assign aw_free   = !aw_valid_r || i_axi_awready;
  assign aw_enable = aw_free && order_push_ready;

  stn_dma_arbiter #(
      .REQUESTERS(WR_STREAMS)
  ) u_aw_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(wr_req_valid),
      .i_enable (aw_enable),
      .o_grant  (wr_grant)
  );

  always_comb begin
    aw_id        = '0;
    aw_stream    = '0;
    aw_word_addr = '0;
    aw_beats     = '0;
    for (int unsigned w = 0; w < WR_STREAMS; w++) begin
      if (wr_grant[w]) begin
        aw_id        = WR_STREAM_ID[w];
        aw_stream    = STREAM_INDEX_W'(w);
        aw_word_addr = wr_req_addr[w];
        aw_beats     = wr_req_beats[w];
      end
    end
  end

  // AW REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else begin
      if (wr_grant != '0) begin
        aw_valid_r <= 1'b1;
      end else if (i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_grant != '0) begin
      aw_id_r   <= aw_id;
      aw_addr_r <= {aw_word_addr, WORD_OFFSET_W'(0)};
      aw_len_r  <= AXI_LEN_W'(aw_beats - 1'b1);
    end
  end

  // W ORDER
  // Each granted burst queues its stream and length so W beats leave in AW order
  stn_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wr_grant != '0),
      .o_push_ready(order_push_ready),
      .i_push_data ({aw_stream, aw_beats}),
      .o_pop_valid (order_valid),
      .i_pop_ready (w_load_last),
      .o_pop_data  (order_head),
      .o_count     (order_count)
  );

  assign w_stream = order_head[BURST_W+:STREAM_INDEX_W];
  assign w_beats = order_head[BURST_W-1:0];

  // W REGISTER
  assign w_free = !w_valid_r || i_axi_wready;
  assign w_load = order_valid && wr_beat_valid[w_stream] && w_free;
  assign w_load_last = w_load && (w_count_r == w_beats - 1'b1);
  assign w_count_nxt = w_load_last ? '0 : w_count_r + BURST_W'(w_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_count_r <= '0;
    end else begin
      w_count_r <= w_count_nxt;
      if (w_load) begin
        w_valid_r <= 1'b1;
      end else if (i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r <= wr_beat_data[w_stream];
      w_strb_r <= wr_beat_strb[w_stream];
      w_last_r <= w_load_last;
    end
  end

  // B REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) begin
      b_id_r  <= i_axi_bid;
      b_err_r <= i_axi_bresp[1];
    end
  end

  // AXI OUTPUTS
  // Handshake outputs are held low while the reset is asserted
  assign o_axi_awvalid = i_rst_n && aw_valid_r;
  assign o_axi_awid = aw_id_r;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = AXI_SIZE_WORD;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = AXI_PROT_DATA;
  assign o_axi_wvalid = i_rst_n && w_valid_r;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = w_strb_r;
  assign o_axi_wlast = w_last_r;
  assign o_axi_bready = i_rst_n;
  assign o_axi_arvalid = i_rst_n && ar_valid_r;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = AXI_SIZE_WORD;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot = AXI_PROT_DATA;
  assign o_axi_rready = i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [READS_OUTSTANDING_W:0] axi_reads_r;  // AR accepted, RLAST not yet seen
  logic [31:0] aw_beats_r;  // beats of granted write bursts not yet sent on W
  logic [RD_STREAMS-1:0] r_id_known;
  logic [WR_STREAMS-1:0] b_id_known;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axi_reads_r <= '0;
      aw_beats_r  <= '0;
    end else begin
      axi_reads_r <= axi_reads_r + (READS_OUTSTANDING_W + 1)'(o_axi_arvalid && i_axi_arready) -
          (READS_OUTSTANDING_W + 1)'(i_axi_rvalid && o_axi_rready && i_axi_rlast);
      aw_beats_r <= aw_beats_r + ((wr_grant != '0) ? 32'(aw_beats) : 32'd0) -
          32'(o_axi_wvalid && i_axi_wready);
    end
  end

  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_r_id
    assign r_id_known[r] = i_axi_rid == RD_STREAM_ID[r];
  end

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_b_id
    assign b_id_known[w] = i_axi_bid == WR_STREAM_ID[w];
  end

  // Reset holds every handshake output low
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid &&
      !o_axi_bready && !o_axi_arvalid && !o_axi_rready && (o_rd_cmd_ready == '0) &&
      (o_rd_valid == '0) && (o_wr_cmd_ready == '0) && (o_wr_ready == '0));

  a_rready_high :
  assert property (@(posedge i_clk) i_rst_n |-> o_axi_rready && o_axi_bready);

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  // Burst shape
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_axi_arvalid || (o_axi_arlen < AXI_LEN_W'(BURST_BEATS_MAX)));

  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_axi_awvalid || (o_axi_awlen < AXI_LEN_W'(BURST_BEATS_MAX)));

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_axi_arvalid || (32'(o_axi_araddr[11:WORD_OFFSET_W]) + 32'(o_axi_arlen) < PAGE_WORDS));

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_axi_awvalid || (32'(o_axi_awaddr[11:WORD_OFFSET_W]) + 32'(o_axi_awlen) < PAGE_WORDS));

  // Outstanding reads
  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reads_outstanding_r <= READS_OUTSTANDING_W'(READS_OUTSTANDING)) &&
      (32'(axi_reads_r) <= READS_OUTSTANDING));

  // Response IDs and beat counts
  a_r_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_axi_rvalid || (r_id_known != '0));

  a_b_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_axi_bvalid || (b_id_known != '0));

  // EXOKAY is never a legal answer because the manager issues no exclusive access
  a_r_resp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_axi_rvalid || (i_axi_rresp != 2'b01));

  a_b_resp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_axi_bvalid || (i_axi_bresp != 2'b01));

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_axi_rvalid && i_axi_rlast) || (axi_reads_r != '0));

  a_w_beats_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_axi_wvalid && i_axi_wready) || (aw_beats_r != '0));

  a_w_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !order_valid || (32'(w_beats) >= 1 && 32'(w_beats) <= BURST_BEATS_MAX &&
      32'(w_stream) < WR_STREAMS));

  a_w_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= W_ORDER_DEPTH);
`endif

endmodule
