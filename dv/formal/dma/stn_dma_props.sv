// Stream ownership, beat order, outstanding reads and error isolation of stn_dma at its ports.
module stn_dma_props
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter bit [RD_STREAMS-1:0] CHECK_READS = '1,  // read streams whose properties are on
    parameter bit [WR_STREAMS-1:0] CHECK_WRITES = '1,  // write streams whose properties are on
    parameter bit CHECK_DATA = 1'b1,  // compare the data of the watched read beat
    parameter int unsigned DATA_BITS = AXI_DATA_W  // lanes compared
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    // Read streams
    input logic [RD_STREAMS-1:0]                  i_rd_cmd_valid,
    input logic [RD_STREAMS-1:0]                  o_rd_cmd_ready,
    input logic [RD_STREAMS-1:0][ AXI_ADDR_W-1:0] i_rd_cmd_addr,
    input logic [RD_STREAMS-1:0][DMA_BYTES_W-1:0] i_rd_cmd_bytes,
    input logic [RD_STREAMS-1:0]                  o_rd_valid,
    input logic [RD_STREAMS-1:0]                  i_rd_ready,
    input logic [RD_STREAMS-1:0][ AXI_DATA_W-1:0] o_rd_data,
    input logic [RD_STREAMS-1:0]                  o_rd_last,
    input logic [RD_STREAMS-1:0]                  o_rd_done,
    input logic [RD_STREAMS-1:0]                  o_rd_err,
    input logic [RD_STREAMS-1:0]                  i_rd_abort,
    input logic [RD_STREAMS-1:0]                  rd_grant,
    // Write streams
    input logic [WR_STREAMS-1:0]                  i_wr_cmd_valid,
    input logic [WR_STREAMS-1:0]                  o_wr_cmd_ready,
    input logic [WR_STREAMS-1:0][ AXI_ADDR_W-1:0] i_wr_cmd_addr,
    input logic [WR_STREAMS-1:0][DMA_BYTES_W-1:0] i_wr_cmd_bytes,
    input logic [WR_STREAMS-1:0]                  i_wr_valid,
    input logic [WR_STREAMS-1:0]                  o_wr_ready,
    input logic [WR_STREAMS-1:0]                  o_wr_done,
    input logic [WR_STREAMS-1:0]                  o_wr_err,
    input logic [WR_STREAMS-1:0]                  i_wr_abort,
    input logic [WR_STREAMS-1:0]                  wr_grant,
    // AXI4 manager
    input logic                                   o_axi_awvalid,
    input logic                                   i_axi_awready,
    input logic [  AXI_ID_W-1:0]                  o_axi_awid,
    input logic [ AXI_LEN_W-1:0]                  o_axi_awlen,
    input logic                                   i_axi_bvalid,
    input logic                                   o_axi_bready,
    input logic [  AXI_ID_W-1:0]                  i_axi_bid,
    input logic [           1:0]                  i_axi_bresp,
    input logic                                   o_axi_arvalid,
    input logic                                   i_axi_arready,
    input logic [  AXI_ID_W-1:0]                  o_axi_arid,
    input logic [ AXI_LEN_W-1:0]                  o_axi_arlen,
    input logic                                   i_axi_rvalid,
    input logic                                   o_axi_rready,
    input logic [  AXI_ID_W-1:0]                  i_axi_rid,
    input logic [AXI_DATA_W-1:0]                  i_axi_rdata,
    input logic [           1:0]                  i_axi_rresp,
    input logic                                   i_axi_rlast
);

  localparam int unsigned READS_W = READS_OUTSTANDING_W + 1;
  localparam int unsigned OWED_W = 6;

  logic ar_handshake;
  logic aw_handshake;
  logic r_handshake;
  logic b_handshake;
  logic [CMD_BEATS_W-1:0] ar_beats;
  logic [CMD_BEATS_W-1:0] aw_beats;
  logic [READS_W-1:0] reads_r;  // AR accepted, RLAST not yet seen

  assign ar_handshake = o_axi_arvalid && i_axi_arready;
  assign aw_handshake = o_axi_awvalid && i_axi_awready;
  assign r_handshake = i_axi_rvalid && o_axi_rready;
  assign b_handshake = i_axi_bvalid && o_axi_bready;
  assign ar_beats = CMD_BEATS_W'(o_axi_arlen) + 1'b1;
  assign aw_beats = CMD_BEATS_W'(o_axi_awlen) + 1'b1;

  // WATCH PICK
  logic [15:0] pick_r;  // LFSR for the watched beats of simulation

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= 16'hACE1;
    end else begin
      pick_r <= {pick_r[14:0], pick_r[15] ^ pick_r[13] ^ pick_r[12] ^ pick_r[10]};
    end
  end

  // OUTSTANDING READS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(ar_handshake) - READS_W'(r_handshake && i_axi_rlast);
    end
  end

  // A burst in the AR register counts, because nothing can stop it going out
  p_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(reads_r) + 32'(o_axi_arvalid) <= READS_OUTSTANDING);

  // READ STREAMS
  for (genvar r = 0; r < RD_STREAMS; r++) begin : g_rd
    logic                   accept;
    logic                   take;
    logic                   own_ar;
    logic                   own_r;
    logic                   busy_r;
    logic [CMD_BEATS_W-1:0] beats_r;  // beats of the command
    logic [CMD_BEATS_W-1:0] requested_r;  // beats asked for on AR
    logic [CMD_BEATS_W-1:0] received_r;  // R beats of this ID
    logic [CMD_BEATS_W-1:0] taken_r;  // beats handed to the client
    logic [            3:0] bursts_r;  // bursts of this ID on the bus
    logic                   error_r;
    logic                   error_late_r;
    logic                   abort_r;
    logic [CMD_BEATS_W-1:0] watch_r;
    logic                   watch_seen_r;
    logic [  DATA_BITS-1:0] watch_data_r;

    assign accept = i_rd_cmd_valid[r] && o_rd_cmd_ready[r];
    assign take   = o_rd_valid[r] && i_rd_ready[r];
    assign own_ar = ar_handshake && (o_axi_arid == RD_STREAM_ID[r]);
    assign own_r  = r_handshake && (i_axi_rid == RD_STREAM_ID[r]);

    // Watched beat of the command, any index in a proof and a pseudo-random one in simulation.
    // The simulation pick avoids $urandom so the testbench keeps its random sequence.
`ifdef FORMAL
    logic [CMD_BEATS_W-1:0] watch_pick;  // undriven, so the solver chooses it
`else
    logic [CMD_BEATS_W-1:0] watch_pick;

    assign watch_pick = CMD_BEATS_W'(32'(pick_r) % 32'(command_beats(
        i_rd_cmd_addr[r][WORD_OFFSET_W-1:0], i_rd_cmd_bytes[r]
    )));
`endif

    always_ff @(posedge i_clk) begin
      if (accept) begin
        watch_r <= watch_pick;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r       <= 1'b0;
        beats_r      <= '0;
        requested_r  <= '0;
        received_r   <= '0;
        taken_r      <= '0;
        bursts_r     <= '0;
        error_r      <= 1'b0;
        error_late_r <= 1'b0;
        abort_r      <= 1'b0;
        watch_seen_r <= 1'b0;
      end else begin
        bursts_r <= bursts_r + 4'(own_ar) - 4'(own_r && i_axi_rlast);
        error_late_r <= error_r;
        if (accept) begin
          busy_r       <= 1'b1;
          beats_r      <= command_beats(i_rd_cmd_addr[r][WORD_OFFSET_W-1:0], i_rd_cmd_bytes[r]);
          requested_r  <= '0;
          received_r   <= '0;
          taken_r      <= '0;
          error_r      <= 1'b0;
          error_late_r <= 1'b0;
          abort_r      <= 1'b0;
          watch_seen_r <= 1'b0;
        end else begin
          if (o_rd_done[r]) begin
            busy_r <= 1'b0;
          end
          if (own_ar) begin
            requested_r <= requested_r + ar_beats;
          end
          if (own_r) begin
            received_r <= received_r + 1'b1;
          end
          if (take) begin
            taken_r <= taken_r + 1'b1;
          end
          if (own_r && i_axi_rresp[1]) begin
            error_r <= 1'b1;
          end
          if (busy_r && i_rd_abort[r]) begin
            abort_r <= 1'b1;
          end
          if (own_r && (received_r == watch_r)) begin
            watch_seen_r <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (own_r && (received_r == watch_r)) begin
        watch_data_r <= i_axi_rdata[DATA_BITS-1:0];
      end
    end

    if (CHECK_READS[r]) begin : g_check
      // A command starts with no burst of its ID in the AR register or on the bus
      p_rd_start_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !accept || ((bursts_r == '0) && !(o_axi_arvalid && (o_axi_arid == RD_STREAM_ID[r]))));

      p_rd_request_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_ar || (busy_r && (32'(requested_r) + 32'(ar_beats) <= 32'(beats_r))));

      // Each beat handed over was received for this ID in this command, and is its next one
      p_rd_take_received :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || (busy_r && (taken_r < received_r) && (taken_r < beats_r)));

      if (CHECK_DATA) begin : g_data
        p_rd_watched_beat :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !(take && (taken_r == watch_r)) ||
            (watch_seen_r && (o_rd_data[r][DATA_BITS-1:0] == watch_data_r)));
      end

      p_rd_last :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || (o_rd_last[r] == (32'(taken_r) + 1 == 32'(beats_r))));

      // Done leaves nothing of the command on the bus, and a clean done delivered every beat
      p_rd_done_drained :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_rd_done[r] || (busy_r && (bursts_r == '0) &&
          !(o_axi_arvalid && (o_axi_arid == RD_STREAM_ID[r]))));

      p_rd_done_complete :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_rd_done[r] && !error_r && !abort_r) || (taken_r == beats_r));

      // The error flag reports this stream's own error responses and nothing else
      p_rd_error_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_rd_done[r] || (o_rd_err[r] == error_r));

      // Two cycles after an error response the stream neither delivers nor asks for more
      p_rd_error_stops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !error_late_r || (!take && !rd_grant[r]));
    end
  end

  // WRITE STREAMS
  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_wr
    logic                   accept;
    logic                   take;
    logic                   own_aw;
    logic                   own_b;
    logic                   busy_r;
    logic [CMD_BEATS_W-1:0] beats_r;
    logic [CMD_BEATS_W-1:0] taken_r;  // beats taken from the client
    logic [CMD_BEATS_W-1:0] addressed_r;  // beats of bursts accepted on AW
    logic [     OWED_W-1:0] owed_r;  // bursts of this ID waiting for B
    logic                   error_r;
    logic                   error_late_r;
    logic                   abort_r;

    assign accept = i_wr_cmd_valid[w] && o_wr_cmd_ready[w];
    assign take   = i_wr_valid[w] && o_wr_ready[w];
    assign own_aw = aw_handshake && (o_axi_awid == WR_STREAM_ID[w]);
    assign own_b  = b_handshake && (i_axi_bid == WR_STREAM_ID[w]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r       <= 1'b0;
        beats_r      <= '0;
        taken_r      <= '0;
        addressed_r  <= '0;
        owed_r       <= '0;
        error_r      <= 1'b0;
        error_late_r <= 1'b0;
        abort_r      <= 1'b0;
      end else begin
        owed_r <= owed_r + OWED_W'(own_aw) - OWED_W'(own_b);
        error_late_r <= error_r;
        if (accept) begin
          busy_r       <= 1'b1;
          beats_r      <= command_beats(i_wr_cmd_addr[w][WORD_OFFSET_W-1:0], i_wr_cmd_bytes[w]);
          taken_r      <= '0;
          addressed_r  <= '0;
          error_r      <= 1'b0;
          error_late_r <= 1'b0;
          abort_r      <= 1'b0;
        end else begin
          if (o_wr_done[w]) begin
            busy_r <= 1'b0;
          end
          if (take) begin
            taken_r <= taken_r + 1'b1;
          end
          if (own_aw) begin
            addressed_r <= addressed_r + aw_beats;
          end
          if (own_b && i_axi_bresp[1]) begin
            error_r <= 1'b1;
          end
          if (busy_r && i_wr_abort[w]) begin
            abort_r <= 1'b1;
          end
        end
      end
    end

    if (CHECK_WRITES[w]) begin : g_check
      p_wr_start_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !accept || ((owed_r == '0) && !(o_axi_awvalid && (o_axi_awid == WR_STREAM_ID[w]))));

      p_wr_take_in_command :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !take || (busy_r && (taken_r < beats_r)));

      // A write address goes out only for beats the client has already handed over
      p_wr_address_buffered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !own_aw || (busy_r && (32'(addressed_r) + 32'(aw_beats) <= 32'(taken_r))));

      // Done waits for the response of every burst of the command
      p_wr_done_answered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_wr_done[w] || (busy_r && (owed_r == '0) &&
          !(o_axi_awvalid && (o_axi_awid == WR_STREAM_ID[w]))));

      p_wr_done_complete :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_wr_done[w] && !error_r && !abort_r) || (addressed_r == beats_r));

      p_wr_error_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !o_wr_done[w] || (o_wr_err[w] == error_r));

      p_wr_error_stops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !error_late_r || !wr_grant[w]);
    end
  end

endmodule

`ifndef FORMAL
bind stn_dma stn_dma_props u_dma_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_cmd_valid(i_rd_cmd_valid),
    .o_rd_cmd_ready(o_rd_cmd_ready),
    .i_rd_cmd_addr (i_rd_cmd_addr),
    .i_rd_cmd_bytes(i_rd_cmd_bytes),
    .o_rd_valid    (o_rd_valid),
    .i_rd_ready    (i_rd_ready),
    .o_rd_data     (o_rd_data),
    .o_rd_last     (o_rd_last),
    .o_rd_done     (o_rd_done),
    .o_rd_err      (o_rd_err),
    .i_rd_abort    (i_rd_abort),
    .rd_grant      (rd_grant),
    .i_wr_cmd_valid(i_wr_cmd_valid),
    .o_wr_cmd_ready(o_wr_cmd_ready),
    .i_wr_cmd_addr (i_wr_cmd_addr),
    .i_wr_cmd_bytes(i_wr_cmd_bytes),
    .i_wr_valid    (i_wr_valid),
    .o_wr_ready    (o_wr_ready),
    .o_wr_done     (o_wr_done),
    .o_wr_err      (o_wr_err),
    .i_wr_abort    (i_wr_abort),
    .wr_grant      (wr_grant),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .o_axi_awid    (o_axi_awid),
    .o_axi_awlen   (o_axi_awlen),
    .i_axi_bvalid  (i_axi_bvalid),
    .o_axi_bready  (o_axi_bready),
    .i_axi_bid     (i_axi_bid),
    .i_axi_bresp   (i_axi_bresp),
    .o_axi_arvalid (o_axi_arvalid),
    .i_axi_arready (i_axi_arready),
    .o_axi_arid    (o_axi_arid),
    .o_axi_arlen   (o_axi_arlen),
    .i_axi_rvalid  (i_axi_rvalid),
    .o_axi_rready  (o_axi_rready),
    .i_axi_rid     (i_axi_rid),
    .i_axi_rdata   (i_axi_rdata),
    .i_axi_rresp   (i_axi_rresp),
    .i_axi_rlast   (i_axi_rlast)
);
`endif
